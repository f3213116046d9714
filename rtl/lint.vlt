`verilator_config
// The package holds every shared constant; each build uses only some of them.
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/tg_pkg.sv"
