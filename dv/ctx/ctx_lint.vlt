`verilator_config

// The configuration interface names its abort level after the command
lint_off -rule SYMRSVDWORD -file "*rtl/common/bhr_cfg_if.sv" -match "*'abort'*"
