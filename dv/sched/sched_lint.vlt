`verilator_config

// The harness holds whole configuration and event interfaces, of which the scheduler uses a part
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/bhr_cfg_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/bhr_evt_if.sv"
lint_off -rule SYMRSVDWORD -file "*rtl/common/bhr_cfg_if.sv" -match "*'abort'*"

// Packet beats carry their bin, which traversal does not need
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/bhr_pkt_if.sv" -match "*Bits of signal are not used: 'data'*"

// Instance results carry the instance flags, which reach the triangle tester through the ray setup
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/bhr_pipe_if.sv" -match "*Bits of signal are not used: 'data'*"
