// Credit stream; the sender holds credits for the receiver's input queue
interface bhr_credit_if #(
    parameter type T = logic
);
  logic valid;
  T     data;
  logic credit;

  modport src(output valid, output data, input credit);
  modport dst(input valid, input data, output credit);
endinterface
