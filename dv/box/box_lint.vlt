`verilator_config

// The harness holds the whole event interface, and the box tester drives one of its signals
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/bhr_evt_if.sv"

// The ray writes carry the triangle ray too, which only the triangle tester reads
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/bhr_pipe_if.sv" -match "*Bits of signal are not used: 'data'*"
