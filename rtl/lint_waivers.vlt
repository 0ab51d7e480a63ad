`verilator_config

// The package holds the constants of both builds and of every unit, so each build leaves some unused
lint_off -rule UNUSEDPARAM -file "*rtl/common/bhr_pkg.sv"

// A delay line of no stages is a wire and leaves its clock and reset unused
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/bhr_pipe.sv" -match "*Signal is not used: 'clk'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/bhr_pipe.sv" -match "*Signal is not used: 'rst_n'*"

// The floating-point helpers of the package take whole words even where they read only some bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/bhr_pkg.sv" -match "*Bits of function variable are not used*"

// The simulation shells of the ASAP7 macros carry the macro names and share one file
lint_off -rule DECLFILENAME -file "*dv/common/macros/asap7_macros.sv"

// The abort command of the configuration interface keeps its register name, which C++ also reserves
lint_off -rule SYMRSVDWORD -file "*rtl/common/bhr_cfg_if.sv" -match "*abort*"
