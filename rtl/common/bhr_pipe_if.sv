// Valid-only stream; the receiver takes every beat
interface bhr_pipe_if #(
    parameter type T = logic
);
  logic valid;
  T     data;

  modport src(output valid, output data);
  modport dst(input valid, input data);
endinterface
