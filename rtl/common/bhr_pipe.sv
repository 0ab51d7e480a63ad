// Valid and data delay line
module bhr_pipe #(
    parameter type T = logic,
    parameter int STAGES = 1
) (
    input  logic clk,
    input  logic rst_n,
    input  logic in_valid,
    input  T     in_data,
    output logic out_valid,
    output T     out_data
);

  if (STAGES == 0) begin : g_wire
    assign out_valid = in_valid;
    assign out_data  = in_data;
  end else begin : g_stages
    logic [STAGES-1:0] stage_valid;
    T stage_data[STAGES];

    // Shift the valids
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stage_valid <= '0;
      end else begin
        stage_valid <= STAGES'({stage_valid, in_valid});
      end
    end

    // Move data only with its valid
    always_ff @(posedge clk) begin
      if (in_valid) begin
        stage_data[0] <= in_data;
      end
      for (int stage = 1; stage < STAGES; stage++) begin
        if (stage_valid[stage-1]) begin
          stage_data[stage] <= stage_data[stage-1];
        end
      end
    end

    assign out_valid = stage_valid[STAGES-1];
    assign out_data  = stage_data[STAGES-1];
  end

endmodule
