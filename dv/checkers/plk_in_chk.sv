// Ingest checks

module plk_in_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axis_tvalid,
    input logic        s_axis_tready,
    input logic        in_smp_valid,
    input logic [31:0] in_smp_data,
    input logic [63:0] in_smp_time,
    input logic [ 7:0] in_smp_ovr_cnt,
    input logic        chz_smp_ready,
    input logic        in_ovr_evt,
    input logic [ 5:0] count,
    input logic        write,
    input logic        write_zero,
    input logic [15:0] pending,
    input logic        frame_last,
    input logic [ 4:0] time_count,
    input logic        time_push,
    input logic [ 4:0] run_ends
);

  localparam int DEPTH = 32;

  // Start at the second edge of a reset. Random initial state can hold the
  // internal reset low from time zero, so the flops clear only at the first edge.
  bit reset_held = 1'b0;
  always @(posedge clk) reset_held <= !rst_n;

  // Closed in reset
  a_ready_reset :
  assert property (@(posedge clk) !rst_n && reset_held |-> !s_axis_tready && !in_smp_valid);
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_axis_tready, in_smp_valid, in_ovr_evt}
  ));
  a_known_head :
  assert property (@(posedge clk) disable iff (!rst_n) in_smp_valid |-> !$isunknown(
      {in_smp_data, in_smp_ovr_cnt}
  ));
  a_known_time :
  assert property (@(posedge clk) disable iff (!rst_n) in_smp_valid && frame_last |-> !$isunknown(
      in_smp_time
  ));

  // FIFO never overflows
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH);
  a_no_write_full :
  assert property (@(posedge clk) disable iff (!rst_n) write |-> count != DEPTH);
  a_valid_count :
  assert property (@(posedge clk) disable iff (!rst_n) in_smp_valid == (count != 0));

  // Pending zeros go ahead of newer samples
  a_pending_first :
  assert property (@(posedge clk) disable iff (!rst_n) write && pending != 0 |-> write_zero);

  // Head holds until taken, and so does the timestamp of a frame's last sample
  a_head_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_smp_valid && !chz_smp_ready |=> in_smp_valid && $stable(
      in_smp_data
  ) && $stable(
      in_smp_ovr_cnt
  ));
  a_time_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_smp_valid && frame_last && !chz_smp_ready |=> $stable(
      in_smp_time
  ));

  // Queued frame-end times belong to pending zeros
  a_time_bound :
  assert property (@(posedge clk) disable iff (!rst_n) time_count <= 5'd16);
  a_time_pending :
  assert property (@(posedge clk) disable iff (!rst_n) pending == 0 |-> time_count == 0);
  a_time_room :
  assert property (@(posedge clk) disable iff (!rst_n) time_push |-> time_count != 5'd16);
  a_run_bound :
  assert property (@(posedge clk) disable iff (!rst_n) run_ends <= 5'd16);

  // Cover overruns and both kinds of zero
  c_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) in_ovr_evt);
  c_reserve :
  cover property (@(posedge clk) disable iff (!rst_n) write && write_zero && pending == 0);
  c_pending :
  cover property (@(posedge clk) disable iff (!rst_n) pending > 1);
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) count == DEPTH);
  c_run_full :
  cover property (@(posedge clk) disable iff (!rst_n) run_ends == 5'd16 && pending > 1);
  c_stall :
  cover property (@(posedge clk) disable iff (!rst_n) in_smp_valid && !chz_smp_ready);

endmodule

bind plk_in plk_in_chk u_plk_in_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .in_smp_valid(in_smp_valid),
    .in_smp_data(in_smp_data),
    .in_smp_time(in_smp_time),
    .in_smp_ovr_cnt(in_smp_ovr_cnt),
    .chz_smp_ready(chz_smp_ready),
    .in_ovr_evt(in_ovr_evt),
    .count(in_count_q),
    .write(in_wr_en),
    .write_zero(in_wr_zero),
    .pending(in_pend_cnt_q),
    .frame_last(in_rd_last),
    .time_count(in_pt_count_q),
    .time_push(in_pt_push),
    .run_ends(in_run_ends_q)
);
