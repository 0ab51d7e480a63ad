`verilator_config

// The harness holds the whole event and configuration interfaces, of which the bin manager uses a few signals
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/bhr_evt_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/bhr_cfg_if.sv"

// The configuration interface names its abort level after the command
lint_off -rule SYMRSVDWORD -file "*rtl/common/bhr_cfg_if.sv" -match "*'abort'*"
