`verilator_config

// The harness holds whole interfaces, of which the node cache reads the commits and drives two events
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/bhr_evt_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/bhr_cfg_if.sv"
