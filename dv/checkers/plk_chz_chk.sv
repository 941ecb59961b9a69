// Channelizer checks

module plk_chz_chk #(
    parameter int NUM_CH = 32,
    parameter int FRAME_BUDGET = 480
) (
    input logic        clk,
    input logic        rst_n,
    input logic        in_smp_valid,
    input logic        chz_smp_ready,
    input logic        reg_coef_wr_valid,
    input logic        reg_swap_req,
    input logic        chz_swap_pending,
    input logic [ 7:0] chz_swap_cnt,
    input logic        chz_frame_tick,
    input logic [31:0] chz_frame_newest,
    input logic        chz_frame_any,
    input logic        acq_ring_req,
    input logic [ 4:0] acq_ring_ch,
    input logic [31:0] acq_ring_frame,
    input logic        chz_acq_ring_gnt,
    input logic        chz_acq_ring_rvalid,
    input logic [31:0] chz_acq_ring_rdata,
    input logic        chz_acq_ring_lost,
    input logic        ctx_tok_valid,
    input logic [31:0] ctx_tok_frame,
    input logic        chz_tok_ready,
    input logic        chz_tok_valid,
    input logic        chz_lost_valid,
    input logic        ctx_tag_rd_valid,
    input logic        chz_tag_rvalid,
    input logic        chz_in_last,
    input logic        chz_wait_q,
    input logic        chz_mac_start,
    input logic        chz_mac_busy,
    input logic        chz_mac_done,
    input logic        chz_br_full_q,
    input logic        chz_fft_load,
    input logic        chz_fft_done,
    input logic        chz_fft_frame_busy_q,
    input logic        chz_wr_last,
    input logic        chz_ring_write
);

  // Frame index and status
  a_newest_moves_on_tick :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      chz_frame_newest
  ) |-> chz_frame_tick);
  a_newest_steps_by_one :
  assert property (@(posedge clk) disable iff (!rst_n) chz_frame_tick && $past(
      chz_frame_any
  ) |-> chz_frame_newest == $past(
      chz_frame_newest
  ) + 32'd1);
  a_first_frame_zero :
  assert property (@(posedge clk) disable iff (!rst_n) chz_frame_tick && !$past(
      chz_frame_any
  ) |-> chz_frame_newest == 32'd0);
  a_tick_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) chz_wr_last |=> chz_frame_tick);
  a_tick_sets_any :
  assert property (@(posedge clk) disable iff (!rst_n) chz_frame_tick |-> chz_frame_any);

  // Every tick follows exactly NUM_CH ring writes of its frame
  int writes_since_tick;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) writes_since_tick <= 0;
    else if (chz_frame_tick) writes_since_tick <= 0;
    else if (chz_ring_write) writes_since_tick <= writes_since_tick + 1;
  end

  a_tick_after_all_channels :
  assert property (@(posedge clk) disable iff (!rst_n)
      chz_frame_tick |-> writes_since_tick == NUM_CH);

  // Frame pipeline hand-offs
  a_one_frame_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) chz_in_last |-> !chz_wait_q);
  a_ready_low_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) chz_wait_q |-> !chz_smp_ready);
  a_mac_start_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      chz_mac_start |-> !chz_mac_busy && !chz_br_full_q);
  a_branch_not_overwritten :
  assert property (@(posedge clk) disable iff (!rst_n) chz_mac_done |-> !chz_br_full_q);
  a_fft_load_free :
  assert property (@(posedge clk) disable iff (!rst_n) chz_fft_load |-> !chz_fft_frame_busy_q);
  a_writer_idle_for_fft :
  assert property (@(posedge clk) disable iff (!rst_n) chz_fft_done |-> chz_fft_frame_busy_q);

  // MAC engine stays inside the frame budget
  int mac_cycles;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mac_cycles <= 0;
    else if (chz_mac_start) mac_cycles <= 1;
    else if (chz_mac_busy) mac_cycles <= mac_cycles + 1;
  end

  a_mac_budget :
  assert property (@(posedge clk) disable iff (!rst_n) chz_mac_done |-> mac_cycles <= FRAME_BUDGET);

  // Swap request handshake
  a_swap_pending_after_req :
  assert property (@(posedge clk) disable iff (!rst_n) reg_swap_req |=> chz_swap_pending);
  a_swap_clears_with_count :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      chz_swap_pending
  ) |-> chz_swap_cnt != $past(
      chz_swap_cnt
  ));
  a_no_coef_write_pending :
  assert property (@(posedge clk) disable iff (!rst_n) reg_coef_wr_valid |-> !chz_swap_pending);

  // Acquisition read port
  a_acq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_ring_req && !chz_acq_ring_gnt |=> acq_ring_req && $stable(
      acq_ring_ch
  ) && $stable(
      acq_ring_frame
  ));
  a_acq_gnt_needs_req :
  assert property (@(posedge clk) disable iff (!rst_n) chz_acq_ring_gnt |-> acq_ring_req);
  a_acq_latency :
  assert property (@(posedge clk) disable iff (!rst_n) chz_acq_ring_gnt |-> ##2 chz_acq_ring_rvalid);
  a_acq_no_stray :
  assert property (@(posedge clk) disable iff (!rst_n) chz_acq_ring_rvalid |-> $past(
      chz_acq_ring_gnt, 2
  ));
  a_acq_lost_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      chz_acq_ring_lost |-> chz_acq_ring_rvalid && chz_acq_ring_rdata == 32'd0);

  // Token port
  a_tok_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_tok_valid && !chz_tok_ready |=> ctx_tok_valid && $stable(
      ctx_tok_frame
  ));
  a_tok_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      chz_tok_valid || chz_lost_valid |=> !(chz_tok_valid || chz_lost_valid) [* 3]);
  a_tok_or_lost :
  assert property (@(posedge clk) disable iff (!rst_n) !(chz_tok_valid && chz_lost_valid));

  // Tag reads
  a_tag_latency :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_tag_rd_valid |-> ##2 chz_tag_rvalid);
  a_tag_no_stray :
  assert property (@(posedge clk) disable iff (!rst_n) chz_tag_rvalid |-> $past(
      ctx_tag_rd_valid, 2
  ));

  // Coverage
  c_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) in_smp_valid && !chz_smp_ready);
  c_swap :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(chz_swap_pending));
  c_acq_lost :
  cover property (@(posedge clk) disable iff (!rst_n) chz_acq_ring_lost);
  c_tok_lost :
  cover property (@(posedge clk) disable iff (!rst_n) chz_lost_valid);
  c_acq_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) chz_acq_ring_gnt ##2 chz_acq_ring_gnt);

endmodule

// Ring port slot checks

module plk_chz_ring_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] chz_ring_slot_q,
    input logic       chz_ring_run_q,
    input logic       chz_wr_now,
    input logic       chz_wr_full_q,
    input logic       chz_acq_gnt,
    input logic       acq_ring_req,
    input logic       chz_tok_issue,
    input logic       chz_tok_hold_valid_q,
    input logic       chz_tok_ready,
    input logic       chz_ring_en
);

  // Each client only in its own slot
  a_write_slot :
  assert property (@(posedge clk) disable iff (!rst_n) chz_wr_now |-> chz_ring_slot_q == 2'd0);
  a_acq_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      chz_acq_gnt |-> chz_ring_slot_q == 2'd1 || chz_ring_slot_q == 2'd3);
  a_chain_slot :
  assert property (@(posedge clk) disable iff (!rst_n) chz_tok_issue |-> chz_ring_slot_q == 2'd2);

  // No client misses its slot
  a_write_served :
  assert property (@(posedge clk) disable iff (!rst_n)
      chz_wr_full_q && chz_ring_slot_q == 2'd0 |-> chz_wr_now);
  a_acq_served :
  assert property (@(posedge clk) disable iff (!rst_n)
      chz_ring_run_q && acq_ring_req && (chz_ring_slot_q == 2'd1 || chz_ring_slot_q == 2'd3) |->
      chz_acq_gnt);
  a_chain_served :
  assert property (@(posedge clk) disable iff (!rst_n)
      chz_tok_hold_valid_q && chz_ring_slot_q == 2'd2 |-> chz_tok_issue);

  // Token port open in one of every four cycles, which the progress proofs of plk_ctx assume
  logic [1:0] tok_closed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tok_closed_q <= 2'd0;
    else if (chz_tok_ready) tok_closed_q <= 2'd0;
    else if (tok_closed_q != 2'd3) tok_closed_q <= tok_closed_q + 2'd1;
  end

  a_tok_ready_window :
  assert property (@(posedge clk) disable iff (!rst_n) chz_tok_ready || tok_closed_q != 2'd3);

  // The slot counter runs without a break
  a_slot_runs :
  assert property (@(posedge clk) disable iff (!rst_n) chz_ring_run_q |=> chz_ring_slot_q == $past(
      chz_ring_slot_q
  ) + 2'd1);

  c_port_write :
  cover property (@(posedge clk) disable iff (!rst_n) chz_wr_now && chz_ring_en);
  c_port_full_round :
  cover property (@(posedge clk) disable iff (!rst_n)
      chz_wr_now ##1 chz_acq_gnt ##1 chz_tok_issue ##1 chz_acq_gnt);

endmodule

bind plk_chz plk_chz_chk #(
    .NUM_CH(NUM_CH)
) u_plk_chz_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_smp_valid(in_smp_valid),
    .chz_smp_ready(chz_smp_ready),
    .reg_coef_wr_valid(reg_coef_wr_valid),
    .reg_swap_req(reg_swap_req),
    .chz_swap_pending(chz_swap_pending),
    .chz_swap_cnt(chz_swap_cnt),
    .chz_frame_tick(chz_frame_tick),
    .chz_frame_newest(chz_frame_newest),
    .chz_frame_any(chz_frame_any),
    .acq_ring_req(acq_ring_req),
    .acq_ring_ch(acq_ring_ch),
    .acq_ring_frame(acq_ring_frame),
    .chz_acq_ring_gnt(chz_acq_ring_gnt),
    .chz_acq_ring_rvalid(chz_acq_ring_rvalid),
    .chz_acq_ring_rdata(chz_acq_ring_rdata),
    .chz_acq_ring_lost(chz_acq_ring_lost),
    .ctx_tok_valid(ctx_tok_valid),
    .ctx_tok_frame(ctx_tok[13+:32]),
    .chz_tok_ready(chz_tok_ready),
    .chz_tok_valid(chz_tok_valid),
    .chz_lost_valid(chz_lost_valid),
    .ctx_tag_rd_valid(ctx_tag_rd_valid),
    .chz_tag_rvalid(chz_tag_rvalid),
    .chz_in_last(chz_in_last),
    .chz_wait_q(chz_wait_q),
    .chz_mac_start(chz_mac_start),
    .chz_mac_busy(chz_mac_busy),
    .chz_mac_done(chz_mac_done),
    .chz_br_full_q(chz_br_full_q),
    .chz_fft_load(chz_fft_load),
    .chz_fft_done(chz_fft_done),
    .chz_fft_frame_busy_q(chz_fft_frame_busy_q),
    .chz_wr_last(chz_wr_last),
    .chz_ring_write(u_ring.chz_wr_now)
);

bind plk_chz_ring plk_chz_ring_chk u_plk_chz_ring_chk (
    .clk(clk),
    .rst_n(rst_n),
    .chz_ring_slot_q(chz_ring_slot_q),
    .chz_ring_run_q(chz_ring_run_q),
    .chz_wr_now(chz_wr_now),
    .chz_wr_full_q(chz_wr_full_q),
    .chz_acq_gnt(chz_acq_gnt),
    .acq_ring_req(acq_ring_req),
    .chz_tok_issue(chz_tok_issue),
    .chz_tok_hold_valid_q(chz_tok_hold_valid_q),
    .chz_tok_ready(chz_tok_ready),
    .chz_ring_en(chz_ring_en)
);
