`verilator_config

// The harness holds whole interfaces, of which the key generator drives four events and reads the banks,
// epochs and init_done
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/bhr_evt_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/bhr_cfg_if.sv"

// The configuration interface names its abort level after the command
lint_off -rule SYMRSVDWORD -file "*rtl/common/bhr_cfg_if.sv" -match "*'abort'*"
