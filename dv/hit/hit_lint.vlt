`verilator_config

// The harness holds whole interfaces, of which the hit unit drives the retire event and reads init_done
// and abort
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/bhr_evt_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/bhr_cfg_if.sv"
