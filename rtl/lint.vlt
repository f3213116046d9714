`verilator_config
/* The package holds every shared constant; each build uses only some of them. */
lint_off -rule UNUSEDPARAM -file "*tg_pkg.sv"
/* Assertions read the asynchronous reset in their disable condition, which
   Verilator counts as a synchronous use of the reset net. */
lint_off -rule SYNCASYNCNET
