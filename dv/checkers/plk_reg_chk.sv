// Register file checks

module plk_reg_chk #(
    parameter int NUM_CH = 32
) (
    input logic              clk,
    input logic              rst_n,
    input logic              psel,
    input logic              penable,
    input logic              pwrite,
    input logic [      15:0] paddr,
    input logic [      31:0] pwdata,
    input logic [       3:0] pstrb,
    input logic              pready,
    input logic              pslverr,
    input logic              irq,
    input logic [       7:0] irq_status,
    input logic [       7:0] irq_enable,
    input logic [NUM_CH-1:0] ch_enable,
    input logic [NUM_CH-1:0] ch_disable,
    input logic [NUM_CH-1:0] held,
    input logic              coef_wr_valid,
    input logic              swap_req,
    input logic              swap_pending,
    input logic              snap_req
);

  // Start at the second edge of a reset. Random initial state can hold the
  // internal reset low from time zero, so the flops clear only at the first edge.
  bit reset_held = 1'b0;
  always @(posedge clk) reset_held <= !rst_n;

  // Reset closes the slave
  a_ready_reset :
  assert property (@(posedge clk) !rst_n && reset_held |-> !pready && !pslverr && !irq);

  // Host side of APB
  a_setup_first :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(penable) |-> $past(psel && !penable));
  a_setup_to_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);
  a_access_hold :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  // Slave side, no wait states and errors only in the access phase
  a_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && psel && penable |-> pready);
  a_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable);
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({pready, pslverr, irq}));

  // Interrupt follows the enabled status bits
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable));

  // A disable pulse comes with the enable already low
  a_disable_low :
  assert property (@(posedge clk) disable iff (!rst_n) (ch_disable & ch_enable) == '0);
  a_disable_fell :
  assert property (@(posedge clk) disable iff (!rst_n) ch_disable != '0 |-> ($past(
      ch_enable
  ) & ch_disable) == ch_disable);

  // Nothing touches the inactive bank while a swap is pending
  a_coef_idle :
  assert property (@(posedge clk) disable iff (!rst_n) coef_wr_valid |-> !swap_pending && !swap_req);
  a_swap_idle :
  assert property (@(posedge clk) disable iff (!rst_n) swap_req |-> !swap_pending);
  a_swap_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) swap_req |=> !swap_req);

  // Cover the interesting cases
  c_error :
  cover property (@(posedge clk) disable iff (!rst_n) psel && penable && pslverr);
  c_write_irq_event :
  cover property (@(posedge clk) disable iff (!rst_n)
      psel && penable && pwrite && paddr == 16'h0010 && (pwdata[7:0] & irq_status) != '0);
  c_disable :
  cover property (@(posedge clk) disable iff (!rst_n) ch_disable != '0);
  c_all_held :
  cover property (@(posedge clk) disable iff (!rst_n) &held);
  c_held_release :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(held[0]));
  c_snap_while_held :
  cover property (@(posedge clk) disable iff (!rst_n) snap_req && held != '0);
  c_coef :
  cover property (@(posedge clk) disable iff (!rst_n) coef_wr_valid);
  c_irq :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(irq));

endmodule

bind plk_reg plk_reg_chk #(
    .NUM_CH(NUM_CH)
) u_plk_reg_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .pready(pready),
    .pslverr(pslverr),
    .irq(irq),
    .irq_status(reg_irq_status_q),
    .irq_enable(reg_irq_enable_q),
    .ch_enable(reg_ch_enable),
    .ch_disable(reg_ch_disable),
    .held(reg_held),
    .coef_wr_valid(reg_coef_wr_valid),
    .swap_req(reg_swap_req),
    .swap_pending(chz_swap_pending),
    .snap_req(ctx_snap_req)
);
