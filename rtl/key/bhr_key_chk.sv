// Intake and key checker
`ifndef SYNTHESIS
module bhr_key_chk
  import bhr_pkg::*;
#(
    parameter int BINS = 64,
    parameter int INTAKE_DEPTH = 16,
    parameter int INVALID_DEPTH = 4,
    parameter int PIPE_STAGES = 9,
    localparam int INTAKE_COUNT_W = $clog2(INTAKE_DEPTH + 1),
    localparam int INVALID_COUNT_W = $clog2(INVALID_DEPTH + 1)
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             ray_valid,
    input logic                             ray_ready,
    input ray_t                             ray_data,
    input logic                             keyed_valid,
    input logic                             keyed_ready,
    input keyed_ray_t                       keyed_data,
    input logic                             invalid_valid,
    input logic                             invalid_ready,
    input hit_t                             invalid_data,
    input logic       [        NUM_CTX-1:0] init_done,
    input logic       [        NUM_CTX-1:0] epoch,
    input logic                             accept_valid,
    input logic       [          CTX_W-1:0] accept_ctx,
    input logic                             accept_epoch,
    input logic                             perf_intake_stall,
    input logic       [ INTAKE_COUNT_W-1:0] intake_used_q,
    input logic       [INVALID_COUNT_W-1:0] invalid_used_q,
    input logic                             s1_valid,
    input logic       [    PIPE_STAGES-1:0] pipe_valid,
    input logic       [ INTAKE_COUNT_W-1:0] intake_count,
    input logic       [INVALID_COUNT_W-1:0] invalid_count
);

  // Intake port
  a_closed_in_reset :
  assert property (@(posedge clk) !rst_n |-> !ray_ready)
  else $error("ray_ready high during reset");

  a_closed_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) init_done != '1 |-> !ray_ready)
  else $error("ray_ready high before init_done");

  a_source_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      ray_valid && !ray_ready |=> ray_valid && $stable(
      ray_data
  ))
  else $error("ray source dropped or changed a ray before it was taken");

  // Acceptance events
  a_accept :
  assert property (@(posedge clk) disable iff (!rst_n) accept_valid == (ray_valid && ray_ready))
  else $error("accept event does not match the handshake");

  a_accept_stamp :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept_valid |-> accept_ctx == ray_data.ctx && accept_epoch == epoch[ray_data.ctx])
  else $error("accept event carries the wrong context or epoch");

  a_stall :
  assert property (@(posedge clk) disable iff (!rst_n) perf_intake_stall == (ray_valid && !ray_ready))
  else $error("intake stall event does not match the port");

  // Credits account for every ray between acceptance and the queues
  a_intake_credits :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(intake_used_q) == int'(s1_valid) + $countones(
      pipe_valid
  ) + int'(intake_count))
  else $error("intake credits %0d do not match the rays held", intake_used_q);

  a_invalid_credits :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(invalid_used_q) == int'(s1_valid) + int'(invalid_count))
  else $error("invalid credits %0d do not match the rays held", invalid_used_q);

  a_intake_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(intake_used_q) <= INTAKE_DEPTH)
  else $error("intake credits above the queue depth");

  a_invalid_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(invalid_used_q) <= INVALID_DEPTH)
  else $error("invalid credits above the queue depth");

  // Outputs hold while stalled
  a_keyed_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      keyed_valid && !keyed_ready |=> keyed_valid && $stable(
      keyed_data
  ))
  else $error("keyed ray changed while stalled");

  a_invalid_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      invalid_valid && !invalid_ready |=> invalid_valid && $stable(
      invalid_data
  ))
  else $error("invalid result changed while stalled");

  // Output contents
  a_bin_range :
  assert property (@(posedge clk) disable iff (!rst_n) keyed_valid |-> int'(keyed_data.bin) < BINS)
  else $error("bin %0d outside the build's %0d bins", keyed_data.bin, BINS);

  a_invalid_format :
  assert property (@(posedge clk) disable iff (!rst_n)
      invalid_valid |-> invalid_data.status == ST_INVALID && invalid_data.inst_id == INST_NONE &&
      invalid_data.t == '0 && invalid_data.u == '0 && invalid_data.v == '0 &&
      invalid_data.prim_id == '0 && !invalid_data.front_face && invalid_data.rsvd == '0)
  else $error("invalid result badly formatted");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {ray_ready, keyed_valid, invalid_valid}
  ))
  else $error("unknown control output");

endmodule

bind bhr_key bhr_key_chk #(
    .BINS(BINS),
    .INTAKE_DEPTH(INTAKE_DEPTH),
    .INVALID_DEPTH(INVALID_DEPTH),
    .PIPE_STAGES(LAST_STAGE - CHECK_STAGE)
) u_key_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ray_valid(ray_in.valid),
    .ray_ready(ray_in.ready),
    .ray_data(ray_in.data),
    .keyed_valid(keyed_out.valid),
    .keyed_ready(keyed_out.ready),
    .keyed_data(keyed_out.data),
    .invalid_valid(invalid_out.valid),
    .invalid_ready(invalid_out.ready),
    .invalid_data(invalid_out.data),
    .init_done(cfg.init_done),
    .epoch(cfg.epoch),
    .accept_valid(evt.accept_valid),
    .accept_ctx(evt.accept_ctx),
    .accept_epoch(evt.accept_epoch),
    .perf_intake_stall(evt.perf_intake_stall),
    .intake_used_q(intake_used_q),
    .invalid_used_q(invalid_used_q),
    .s1_valid(s1_valid),
    .pipe_valid(u_ray_pipe.g_stages.stage_valid),
    .intake_count(u_intake_queue.count),
    .invalid_count(u_invalid_queue.count)
);
`endif
