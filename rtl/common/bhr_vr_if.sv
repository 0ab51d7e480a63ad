// Valid/ready stream
interface bhr_vr_if #(
    parameter type T = logic
);
  logic valid;
  logic ready;
  T     data;

  modport src(output valid, output data, input ready);
  modport dst(input valid, input data, output ready);
  modport mon(input valid, input data, input ready);
endinterface
