// Acquisition checker

module plk_acq_chk (
    clk,
    rst_n,
    acq_ring_req,
    acq_ring_ch,
    acq_ring_frame,
    chz_acq_ring_gnt,
    chz_acq_ring_rvalid,
    acq_conf_valid,
    ctx_conf_ready,
    acq_conf_ch,
    acq_conf_tsync_frame,
    acq_conf_tsync_frac,
    acq_conf_freq,
    acq_conf_metric,
    acq_conf_disabled,
    acq_dup_evt,
    half_full,
    half_release,
    fill_active,
    fill_half,
    feed_active,
    feed_half,
    fft_en,
    fft_in_index,
    fft_in_tag,
    fft_out_index,
    fft_out_tag,
    bank_busy,
    bank_claim,
    frame_newest,
    sweep_start,
    sweep_grid,
    resolve_done,
    divide_busy,
    take_back,
    group_search,
    down_cell_formed,
    down_moved,
    marking,
    shadow,
    held_snap,
    free_valid
);

  parameter NUM_CH = 32;
  parameter NUM_CTX = 64;
  parameter ACQ_N = 512;
  parameter CHIRP_N = 512;
  parameter MAX_PILOT_SPACING = 512;
  parameter MAX_PAYLOAD = 2048;

  /* verilator lint_off UNUSEDPARAM */
  `include "plk_params.vh"
  `include "plk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;
  input acq_ring_req;
  input [CHN_W-1:0] acq_ring_ch;
  input [FRAME_W-1:0] acq_ring_frame;
  input chz_acq_ring_gnt;
  input chz_acq_ring_rvalid;
  input acq_conf_valid;
  input ctx_conf_ready;
  input [CHN_W-1:0] acq_conf_ch;
  input [FRAME_W-1:0] acq_conf_tsync_frame;
  input [TFRAC_W-1:0] acq_conf_tsync_frac;
  input [FREQ_W-1:0] acq_conf_freq;
  input [METRIC_W-1:0] acq_conf_metric;
  input acq_conf_disabled;
  input acq_dup_evt;
  input [1:0] half_full;
  input [1:0] half_release;
  input fill_active;
  input fill_half;
  input feed_active;
  input feed_half;
  input fft_en;
  input [ACQ_AW-1:0] fft_in_index;
  input [2:0] fft_in_tag;
  input [ACQ_AW-1:0] fft_out_index;
  input [2:0] fft_out_tag;
  input [1:0] bank_busy;
  input [1:0] bank_claim;
  input [FRAME_W-1:0] frame_newest;
  input sweep_start;
  input [FRAME_W-1:0] sweep_grid;
  input resolve_done;
  input divide_busy;
  input take_back;
  input group_search;
  input down_cell_formed;
  input down_moved;
  input marking;
  input [2*NUM_CH-1:0] shadow;
  input [2*NUM_CH-1:0] held_snap;
  input free_valid;

  // Reads in flight between grant and data
  int outstanding;
  logic [ACQ_AW-1:0] last_in_index;
  logic [ACQ_AW-1:0] last_out_index;
  logic [2:0] last_in_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= 0;
      last_in_index <= '1;
      last_out_index <= '1;
      last_in_tag <= '0;
    end else begin
      outstanding <= outstanding + (chz_acq_ring_gnt ? 1 : 0) - (chz_acq_ring_rvalid ? 1 : 0);
      if (fft_en) last_in_index <= fft_in_index;
      if (fft_en) last_in_tag <= fft_in_tag;
      if (fft_en) last_out_index <= fft_out_index;
    end
  end

  // Ring read handshake
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    acq_ring_req && !chz_acq_ring_gnt |=> acq_ring_req && $stable(
      acq_ring_ch
  ) && $stable(
      acq_ring_frame
  ));
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) chz_acq_ring_gnt |-> acq_ring_req);
  a_data_granted :
  assert property (@(posedge clk) disable iff (!rst_n) chz_acq_ring_rvalid |-> outstanding > 0);
  a_channel_range :
  assert property (@(posedge clk) disable iff (!rst_n) acq_ring_req |-> acq_ring_ch < NUM_CH);

  // FFT input and output step through whole blocks
  a_fft_in_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
    fft_en |-> fft_in_index == last_in_index + 1'b1);
  a_fft_out_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
    fft_en && fft_out_tag[2] && fft_out_index != '0 |-> fft_out_index == last_out_index + 1'b1);
  a_fft_block_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    fft_en && fft_in_index != '0 |-> fft_in_tag == last_in_tag);

  // Window buffer halves
  a_fill_free_half :
  assert property (@(posedge clk) disable iff (!rst_n) fill_active |-> !half_full[fill_half]);
  a_feed_full_half :
  assert property (@(posedge clk) disable iff (!rst_n) feed_active |-> half_full[feed_half]);
  a_release_full :
  assert property (@(posedge clk) disable iff (!rst_n) (half_release & ~half_full) == 2'b00);

  // Spectrum banks
  a_claim_free_bank :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_claim & bank_busy) == 2'b00);
  a_write_claimed_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    fft_en && fft_out_tag[2] |-> bank_busy[fft_out_tag[0]]);

  // Confirmation handshake
  a_conf_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    acq_conf_valid && !ctx_conf_ready |=> acq_conf_valid && $stable(
      acq_conf_ch
  ) && $stable(
      acq_conf_tsync_frame
  ) && $stable(
      acq_conf_tsync_frac
  ) && $stable(
      acq_conf_freq
  ) && $stable(
      acq_conf_metric
  ) && $stable(
      acq_conf_disabled
  ));
  a_conf_channel :
  assert property (@(posedge clk) disable iff (!rst_n) acq_conf_valid |-> acq_conf_ch < NUM_CH);

  c_grant :
  cover property (@(posedge clk) disable iff (!rst_n) chz_acq_ring_gnt);
  c_conf_stall :
  cover property (@(posedge clk) disable iff (!rst_n) acq_conf_valid && !ctx_conf_ready);
  c_conf :
  cover property (@(posedge clk) disable iff (!rst_n) acq_conf_valid && ctx_conf_ready);
  c_conf_disabled :
  cover property (@(posedge clk) disable iff (!rst_n) acq_conf_valid && ctx_conf_ready && acq_conf_disabled);
  c_duplicate :
  cover property (@(posedge clk) disable iff (!rst_n) acq_dup_evt);
  c_both_halves_full :
  cover property (@(posedge clk) disable iff (!rst_n) half_full == 2'b11);

  // Sweep start and resolution
  wire [FRAME_W-1:0] sweep_lead = frame_newest - sweep_grid;

  a_sweep_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_start |-> !sweep_lead[FRAME_W-1]);
  a_divide_done :
  assert property (@(posedge clk) disable iff (!rst_n) resolve_done |-> !divide_busy);
  c_take_back :
  cover property (@(posedge clk) disable iff (!rst_n) take_back);

  // Down bin choice at a crossing
  a_group_stable :
  assert property (@(posedge clk) disable iff (!rst_n) group_search |-> !down_cell_formed);
  c_down_moved :
  cover property (@(posedge clk) disable iff (!rst_n) down_moved);

  // Shadow marks
  a_shadow_held :
  assert property (@(posedge clk) disable iff (!rst_n) (shadow & ~held_snap) == '0);
  a_marking_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    marking |-> !acq_conf_valid && !acq_dup_evt && !free_valid);
  c_shadow :
  cover property (@(posedge clk) disable iff (!rst_n) !marking && shadow != '0 && acq_conf_valid);

endmodule

bind plk_acq plk_acq_chk #(
    .NUM_CH(NUM_CH),
    .NUM_CTX(NUM_CTX),
    .ACQ_N(ACQ_N),
    .CHIRP_N(CHIRP_N),
    .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
    .MAX_PAYLOAD(MAX_PAYLOAD)
) u_acq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .acq_ring_req(acq_ring_req),
    .acq_ring_ch(acq_ring_ch),
    .acq_ring_frame(acq_ring_frame),
    .chz_acq_ring_gnt(chz_acq_ring_gnt),
    .chz_acq_ring_rvalid(chz_acq_ring_rvalid),
    .acq_conf_valid(acq_conf_valid),
    .ctx_conf_ready(ctx_conf_ready),
    .acq_conf_ch(acq_conf_ch),
    .acq_conf_tsync_frame(acq_conf_tsync_frame),
    .acq_conf_tsync_frac(acq_conf_tsync_frac),
    .acq_conf_freq(acq_conf_freq),
    .acq_conf_metric(acq_conf_metric),
    .acq_conf_disabled(acq_conf_disabled),
    .acq_dup_evt(acq_dup_evt),
    .half_full(acq_half_full),
    .half_release(acq_half_release),
    .fill_active(u_reader.filling),
    .fill_half(u_reader.fill_half),
    .feed_active(u_dechirp.state == 2'd1 || u_dechirp.state == 2'd2),
    .feed_half(u_dechirp.half),
    .fft_en(acq_fft_en),
    .fft_in_index(acq_fft_in_index),
    .fft_in_tag(acq_fft_in_tag),
    .fft_out_index(acq_fft_out_index),
    .fft_out_tag(acq_fft_out_tag),
    .bank_busy(acq_bank_busy),
    .bank_claim(acq_bank_claim),
    .frame_newest(chz_frame_newest),
    .sweep_start(acq_sweep_start),
    .sweep_grid(acq_sweep_grid),
    .resolve_done(u_cand.resolve_done),
    .divide_busy((u_cand.u_resolve.metric_step != 5'd0) || (u_cand.u_resolve.power_step != 6'd0)),
    .take_back((u_cand.state == 5'd24) && (u_cand.pu >= u_cand.down_cell)),
    .group_search((u_cand.state >= 5'd25) && (u_cand.state <= 5'd28)),
    .down_cell_formed(u_spec.cell_valid && u_spec.down),
    .down_moved((u_cand.state == 5'd26) && (u_cand.best_k != u_cand.scan_kq)),
    .marking(u_release.marking),
    .shadow(u_release.shadow),
    .held_snap(u_release.held_snap),
    .free_valid(acq_free_valid)
);
