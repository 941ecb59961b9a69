// Top-level port checks

`timescale 1ns / 1ps

module plk_top_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] s_axis_tdata,
    input logic        s_axis_tvalid,
    input logic        s_axis_tready,
    input logic [63:0] time_base,
    input logic [63:0] m_axis_tdata,
    input logic [ 7:0] m_axis_tkeep,
    input logic        m_axis_tlast,
    input logic        m_axis_tvalid,
    input logic        m_axis_tready,
    input logic [15:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [ 2:0] pprot,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,
    input logic        irq
);

  // Count edges since rst_n rose
  logic [1:0] release_age;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) release_age <= 2'd0;
    else if (release_age != 2'd3) release_age <= release_age + 2'd1;
  end

  // The internal reset releases two edges after rst_n rises, so the ports
  // stay closed until release_age reaches 2.
  logic in_reset;
  assign in_reset = !rst_n || (release_age < 2'd2);

  // Check the ports just after reset asserts, before any clock edge. The
  // power-up reset is left out because random initial state can hold the
  // internal reset low already, so that it has no falling edge to act on.
  bit released = 1'b0;
  always @(posedge rst_n) released <= 1'b1;

  always @(negedge rst_n) begin
    #0.1;
    if (released && !rst_n) begin
      assert (!s_axis_tready)
      else $error("s_axis_tready high in reset");
      assert (!m_axis_tvalid)
      else $error("m_axis_tvalid high in reset");
      assert (!pready)
      else $error("pready high in reset");
      assert (!irq)
      else $error("irq high in reset");
    end
  end

  // Skip the first edge, whose sampled values predate any reset
  bit clocked = 1'b0;
  always @(posedge clk) clocked <= 1'b1;

  a_in_ready_reset :
  assert property (@(posedge clk) clocked && in_reset |-> !s_axis_tready);
  a_out_valid_reset :
  assert property (@(posedge clk) clocked && in_reset |-> !m_axis_tvalid);
  a_apb_ready_reset :
  assert property (@(posedge clk) clocked && in_reset |-> !pready);

  // Both slave ports open once the logic has left reset
  a_ports_open :
  assert property (@(posedge clk) rst_n && release_age == 2'd3 |-> s_axis_tready && pready);

  // Outputs known out of reset
  a_known_out :
  assert property (@(posedge clk) disable iff (in_reset) !$isunknown(
      {s_axis_tready, m_axis_tvalid, pready, irq}
  ));
  a_known_record :
  assert property (@(posedge clk) disable iff (in_reset) m_axis_tvalid |-> !$isunknown(
      {m_axis_tdata, m_axis_tkeep, m_axis_tlast}
  ));

  // Hold a stalled beat
  a_out_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid
      && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tkeep
  ) && $stable(
      m_axis_tlast
  ));

  // Keep bytes only on the last beat
  a_keep_full :
  assert property (@(posedge clk) disable iff (in_reset)
      m_axis_tvalid && !m_axis_tlast |-> m_axis_tkeep == 8'hFF);
  a_keep_packed :
  assert property (@(posedge clk) disable iff (in_reset)
      m_axis_tvalid && m_axis_tlast |->
      m_axis_tkeep != 8'h00 && ((m_axis_tkeep & (m_axis_tkeep + 8'h01)) == 8'h00));

  // Count beats of the record in flight
  int unsigned record_beats;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) record_beats <= 0;
    else if (m_axis_tvalid && m_axis_tready) record_beats <= m_axis_tlast ? 0 : record_beats + 1;
  end

  // A record is four header words and at least the header
  a_record_header :
  assert property (@(posedge clk) disable iff (in_reset)
      m_axis_tvalid && m_axis_tlast |-> record_beats >= 3);

  // Check the host side of APB
  a_apb_setup :
  assert property (@(posedge clk) disable iff (in_reset) $rose(psel) |-> !penable);
  a_apb_access :
  assert property (@(posedge clk) disable iff (in_reset) psel && !penable |=> psel && penable);
  a_apb_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      psel && penable && !pready |=> psel && penable
      && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));
  a_apb_end :
  assert property (@(posedge clk) disable iff (in_reset) psel && penable && pready |=> !penable);

  // Read data known on completion
  a_apb_rdata :
  assert property (@(posedge clk) disable iff (in_reset)
      psel && penable && pready && !pwrite && !pslverr |-> !$isunknown(
      prdata
  ));
  a_apb_err_known :
  assert property (@(posedge clk) disable iff (in_reset) psel && penable && pready |-> !$isunknown(
      pslverr
  ));

  // Cover handshakes
  c_out_stall :
  cover property (@(posedge clk) disable iff (in_reset) m_axis_tvalid && !m_axis_tready);
  c_out_last :
  cover property (@(posedge clk) disable iff (in_reset) m_axis_tvalid && m_axis_tready && m_axis_tlast);
  c_apb_error :
  cover property (@(posedge clk) disable iff (in_reset) psel && penable && pready && pslverr);
  c_apb_wait :
  cover property (@(posedge clk) disable iff (in_reset) psel && penable && !pready);
  c_in_stall :
  cover property (@(posedge clk) disable iff (in_reset) s_axis_tvalid && !s_axis_tready);
  c_irq :
  cover property (@(posedge clk) disable iff (in_reset) $rose(irq));

endmodule

bind plk_top plk_top_chk u_plk_top_chk (.*);
