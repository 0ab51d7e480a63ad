// APB port and interrupt checker of the context manager
`ifndef SYNTHESIS
module bhr_ctx_chk
  import bhr_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [          31:0] pwdata,
    input logic [           3:0] pstrb,
    input logic [          31:0] prdata,
    input logic                  pready,
    input logic                  pslverr,
    input logic                  irq,
    input logic                  ready_q,
    input logic [ 3*NUM_CTX-1:0] irq_status,
    input logic [ 3*NUM_CTX-1:0] irq_enable_q,
    input logic [   NUM_CTX-1:0] init_done,
    input logic [   NUM_CTX-1:0] commit,
    input logic [   NUM_CTX-1:0] flush
);

  logic access;

  assign access = psel && penable && pready;

  // Master side of the protocol
  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else $error("penable without psel");

  a_setup_first :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> $past(
      psel
  ) && ($past(
      !penable
  ) || $past(
      !pready
  )))
  else $error("access phase without a setup phase");

  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ))
  else $error("request changed during the access phase");

  // Slave side
  a_not_ready_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !ready_q |-> !pready)
  else $error("pready high before initialization ended");

  a_one_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && $past(
      psel && !penable
  ) |-> !pready)
  else $error("access completed without its wait state");

  a_ready_after_wait :
  assert property (@(posedge clk) disable iff (!rst_n) ready_q && psel && penable && $past(
      psel && penable
  ) |-> pready)
  else $error("access waited more than one cycle after initialization");

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable)
  else $error("pready outside an access phase");

  a_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(psel && penable) |-> !pslverr)
  else $error("pslverr outside an access phase");

  a_error_read_zero :
  assert property (@(posedge clk) disable iff (!rst_n) access && !pwrite && pslverr |-> prdata == '0)
  else $error("failed read returned nonzero data");

  a_init_done :
  assert property (@(posedge clk) disable iff (!rst_n) init_done == {NUM_CTX{ready_q}})
  else $error("init_done and the port's readiness differ");

  // Interrupt
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == $past(|(irq_status & irq_enable_q)))
  else $error("irq does not follow IRQ_STATUS and IRQ_ENABLE");

  a_irq_low_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !ready_q |-> !irq)
  else $error("irq high during initialization");

  // Commands stay quiet during initialization
  a_no_command_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !ready_q |-> (commit == '0) && (flush == '0))
  else $error("command before initialization ended");

  a_closed_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready && !irq)
  else $error("pready or irq high during reset");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({pready, pslverr, irq}))
  else $error("unknown APB control output");

endmodule

bind bhr_ctx bhr_ctx_chk u_ctx_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .irq(irq),
    .ready_q(ready_q),
    .irq_status(irq_status),
    .irq_enable_q(irq_enable_q),
    .init_done(cfg.init_done),
    .commit(cfg.commit),
    .flush(cfg.flush)
);
`endif
