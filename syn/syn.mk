# Synthesis and layout through the OpenROAD flow (outside CI)
FLOW_HOME ?= /opt/orfs/flow
SYN_BUILD ?= $(abspath $(BUILD))/syn
SYN_CONFIG := $(abspath syn/config.mk)
NUM_CORES ?= 2
UNIT ?= tg_csr
PNR_UNIT ?= tg_top
PNR_PARAMS ?= $(if $(filter tg_top,$(PNR_UNIT)),NumCu=2 NumSlice=2)

# flow <target> <top> <params> <tag>
syn_flow = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(SYN_CONFIG) WORK_HOME=$(SYN_BUILD) \
  NUM_CORES=$(NUM_CORES) SYN_TOP=$(2) SYN_PARAMS="$(3)" SYN_TAG=$(4) $(1)

.PHONY: synth synth-unit pnr pnr-report pnr-reset-l1wr-track lint-macros

# The full block maps with the flow's area script, because the speed script
# needs hours on a netlist of several hundred thousand gates.
synth:
	$(call syn_flow,synth ABC_AREA=1,tg_top,,tg_top)
	$(call syn_flow,run RUN_SCRIPT=$(abspath syn/sta.tcl),tg_top,,tg_top)

# UNIT_PARAMS sets parameters, for example UNIT=tg_top UNIT_PARAMS="NumCu=2 NumSlice=2"
UNIT_PARAMS ?=
UNIT_TAG = $(UNIT)$(if $(UNIT_PARAMS),_reduced)

synth-unit:
	$(call syn_flow,synth,$(UNIT),$(UNIT_PARAMS),$(UNIT_TAG))
	$(call syn_flow,run RUN_SCRIPT=$(abspath syn/sta.tcl),$(UNIT),$(UNIT_PARAMS),$(UNIT_TAG))

# The reduced top by default, or one unit with PNR_UNIT=name
pnr:
	$(call syn_flow,finish,$(PNR_UNIT),$(PNR_PARAMS),$(PNR_UNIT)_pnr)

# Fails unless the layout is routed with no DRC, antenna, setup or hold violation
pnr-report:
	python3 syn/pnr_report.py $(SYN_BUILD)/logs/asap7/$(PNR_UNIT)_pnr/base \
	  $(SYN_BUILD)/reports/asap7/$(PNR_UNIT)_pnr/base

# The routed netlist of tg_l1wr_track leaves reset from unknown state in Icarus
ASAP7_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

pnr-reset-l1wr-track:
	@mkdir -p $(BUILD)/netsim
	iverilog -g2012 -o $(BUILD)/netsim/reset_l1wr_track -s tb_reset_l1wr_track rtl/pkg/tg_pkg.sv \
	  syn/tb_reset_l1wr_track.sv syn/asap7_macros.sv \
	  $(SYN_BUILD)/results/asap7/tg_l1wr_track_pnr/base/6_final.v $(ASAP7_MODELS)
	vvp -n $(BUILD)/netsim/reset_l1wr_track | tee $(BUILD)/netsim/reset_l1wr_track.log
	grep -q "TEST PASSED" $(BUILD)/netsim/reset_l1wr_track.log

# The macro build of the RAM wrappers, linted against the macro models. The
# wrapper files are in the file list already; only the models are added.
lint-macros:
	@mkdir -p $(BUILD)/lint-macros
	$(VERILATOR) --lint-only -Wall -DTG_ASAP7_MACROS --top-module tg_top rtl/lint.vlt -f $(RTL_F) \
	  syn/asap7_macros.sv -Mdir $(BUILD)/lint-macros
	@echo "lint macros: clean"
