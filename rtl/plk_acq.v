// Preamble acquisition

module plk_acq (
    clk,
    rst_n,
    chz_frame_tick,
    chz_frame_newest,
    acq_ring_req,
    acq_ring_ch,
    acq_ring_frame,
    chz_acq_ring_gnt,
    chz_acq_ring_rvalid,
    chz_acq_ring_rdata,
    chz_acq_ring_lost,
    reg_ch_enable,
    reg_acq_pre_thresh,
    reg_acq_det_thresh,
    reg_acq_conf_thresh,
    acq_conf_valid,
    ctx_conf_ready,
    acq_conf_ch,
    acq_conf_tsync_frame,
    acq_conf_tsync_frac,
    acq_conf_freq,
    acq_conf_metric,
    acq_conf_disabled,
    acq_dup_evt
);

  parameter NUM_CH = 32;
  parameter NUM_CTX = 64;
  parameter ACQ_N = 512;
  parameter CHIRP_N = 512;
  parameter MAX_PILOT_SPACING = 512;
  parameter MAX_PAYLOAD = 2048;

  /* verilator lint_off UNUSEDPARAM */
  // The shared headers define more constants than one unit uses
  `include "plk_params.vh"
  `include "plk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DW = 18;
  localparam KW = ACQ_AW - 1;
  localparam PW = 36;
  localparam CW = 38;
  localparam ZW = 19;
  localparam POWER_W = 44;
  localparam HOLD_W = FRAME_W + TFRAC_W + FREQ_W + METRIC_W + POWER_W + 1;
  localparam [FRAME_W-1:0] FIRST_GRID = ACQ_N - 1;
  localparam [CH_W-1:0] LAST_CH = NUM_CH[CH_W-1:0] - 1'b1;

  input clk;
  input rst_n;
  input chz_frame_tick;
  input [FRAME_W-1:0] chz_frame_newest;
  output acq_ring_req;
  output [CHN_W-1:0] acq_ring_ch;
  output [FRAME_W-1:0] acq_ring_frame;
  input chz_acq_ring_gnt;
  input chz_acq_ring_rvalid;
  input [CPLX_W-1:0] chz_acq_ring_rdata;
  input chz_acq_ring_lost;
  input [NUM_CH-1:0] reg_ch_enable;
  input [THR_W-1:0] reg_acq_pre_thresh;
  input [THR_W-1:0] reg_acq_det_thresh;
  input [THR_W-1:0] reg_acq_conf_thresh;
  output acq_conf_valid;
  input ctx_conf_ready;
  output [CHN_W-1:0] acq_conf_ch;
  output [FRAME_W-1:0] acq_conf_tsync_frame;
  output [TFRAC_W-1:0] acq_conf_tsync_frac;
  output [FREQ_W-1:0] acq_conf_freq;
  output [METRIC_W-1:0] acq_conf_metric;
  output acq_conf_disabled;
  output acq_dup_evt;

  // Sweep control
  reg [FRAME_W-1:0] acq_next_grid;
  reg [FRAME_W-1:0] acq_sweep_grid;
  reg acq_busy;
  reg acq_sweep_start;
  reg acq_release_start;
  reg [CH_W-1:0] acq_done_count;
  reg [FRAME_W-1:0] acq_newest_s1;
  reg acq_tick_s1;
  reg acq_grid_due_s2;
  wire [FRAME_W-1:0] acq_grid_lag_s1 = acq_newest_s1 - acq_next_grid;
  wire acq_channel_done;
  wire acq_release_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_next_grid <= FIRST_GRID;
      acq_sweep_grid <= FIRST_GRID;
      acq_busy <= 1'b0;
      acq_sweep_start <= 1'b0;
      acq_release_start <= 1'b0;
      acq_done_count <= {CH_W{1'b0}};
      acq_newest_s1 <= {FRAME_W{1'b0}};
      acq_tick_s1 <= 1'b0;
      acq_grid_due_s2 <= 1'b0;
    end else begin
      acq_sweep_start <= 1'b0;
      acq_release_start <= 1'b0;

      // Compare the newest frame with the next grid point one stage ahead of the start
      acq_newest_s1 <= chz_frame_newest;
      acq_tick_s1 <= chz_frame_tick;
      acq_grid_due_s2 <= ~acq_grid_lag_s1[FRAME_W-1] &
          (acq_tick_s1 | (acq_grid_lag_s1 != {FRAME_W{1'b0}}));

      // Start a sweep once its grid frame is in the ring. The due flag lags the
      // next grid point by two cycles, which is harmless because a sweep keeps
      // acq_busy set for far longer.
      if (!acq_busy && acq_grid_due_s2 && !acq_sweep_start) begin
        acq_busy <= 1'b1;
        acq_sweep_start <= 1'b1;
        acq_sweep_grid <= acq_next_grid;
        acq_next_grid <= acq_next_grid + ACQ_HOP;
        acq_done_count <= {CH_W{1'b0}};
      end

      // Release once every channel is processed
      if (acq_channel_done) begin
        acq_done_count <= acq_done_count + 1'b1;
        if (acq_done_count == LAST_CH) acq_release_start <= 1'b1;
      end
      if (acq_release_done) acq_busy <= 1'b0;
    end
  end

  // Window reader and buffer
  wire [1:0] acq_half_full;
  wire [CH_W-1:0] acq_half_ch0;
  wire [CH_W-1:0] acq_half_ch1;
  wire [FRAME_W-1:0] acq_half_base0;
  wire [FRAME_W-1:0] acq_half_base1;
  wire [1:0] acq_half_release;
  wire [ACQ_AW:0] acq_buf_raddr;
  wire [CPLX_W-1:0] acq_buf_rdata;

  plk_acq_reader #(
      .NUM_CH(NUM_CH),
      .NUM_CTX(NUM_CTX),
      .ACQ_N(ACQ_N),
      .CHIRP_N(CHIRP_N),
      .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_reader (
      .clk(clk),
      .rst_n(rst_n),
      .sweep_start(acq_sweep_start),
      .sweep_grid(acq_sweep_grid),
      .acq_ring_req(acq_ring_req),
      .acq_ring_ch(acq_ring_ch),
      .acq_ring_frame(acq_ring_frame),
      .chz_acq_ring_gnt(chz_acq_ring_gnt),
      .chz_acq_ring_rvalid(chz_acq_ring_rvalid),
      .chz_acq_ring_rdata(chz_acq_ring_rdata),
      .chz_acq_ring_lost(chz_acq_ring_lost),
      .half_full(acq_half_full),
      .half_ch0(acq_half_ch0),
      .half_ch1(acq_half_ch1),
      .half_base0(acq_half_base0),
      .half_base1(acq_half_base1),
      .half_release(acq_half_release),
      .buf_raddr(acq_buf_raddr),
      .buf_rdata(acq_buf_rdata)
  );

  // Dechirp and FFT
  wire [1:0] acq_bank_busy;
  wire [1:0] acq_bank_claim;
  wire [1:0] acq_bank_ready;
  wire acq_last_written;
  wire acq_fft_en;
  wire [2*DW-1:0] acq_fft_in_data;
  wire [ACQ_AW-1:0] acq_fft_in_index;
  wire [2:0] acq_fft_in_tag;
  wire [2*DW-1:0] acq_fft_out_data;
  wire [ACQ_AW-1:0] acq_fft_out_index;
  wire [2:0] acq_fft_out_tag;

  plk_acq_dechirp #(
      .NUM_CH(NUM_CH),
      .NUM_CTX(NUM_CTX),
      .ACQ_N(ACQ_N),
      .CHIRP_N(CHIRP_N),
      .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_dechirp (
      .clk(clk),
      .rst_n(rst_n),
      .half_full(acq_half_full),
      .half_ch0(acq_half_ch0),
      .half_ch1(acq_half_ch1),
      .half_base0(acq_half_base0),
      .half_base1(acq_half_base1),
      .half_release(acq_half_release),
      .buf_raddr(acq_buf_raddr),
      .buf_rdata(acq_buf_rdata),
      .bank_busy(acq_bank_busy),
      .bank_claim(acq_bank_claim),
      .last_written(acq_last_written),
      .fft_en(acq_fft_en),
      .fft_data(acq_fft_in_data),
      .fft_index(acq_fft_in_index),
      .fft_tag(acq_fft_in_tag)
  );

  plk_acq_fft #(
      .NUM_CH(NUM_CH),
      .NUM_CTX(NUM_CTX),
      .ACQ_N(ACQ_N),
      .CHIRP_N(CHIRP_N),
      .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
      .MAX_PAYLOAD(MAX_PAYLOAD),
      .TAG_W(3)
  ) u_fft (
      .clk(clk),
      .rst_n(rst_n),
      .en(acq_fft_en),
      .in_data(acq_fft_in_data),
      .in_index(acq_fft_in_index),
      .in_tag(acq_fft_in_tag),
      .out_data(acq_fft_out_data),
      .out_index(acq_fft_out_index),
      .out_tag(acq_fft_out_tag)
  );

  // Spectrum buffer and scans
  wire acq_scan_start;
  wire acq_scan_bank;
  wire [2*KW-1:0] acq_scan_ku;
  wire [2*KW-1:0] acq_scan_kd;
  wire acq_scan_done;
  wire [PW-1:0] acq_scan_mu;
  wire [KW-1:0] acq_scan_kp;
  wire [CW-1:0] acq_scan_cu;
  wire [KW-1:0] acq_scan_kq;
  wire [CW-1:0] acq_scan_cd;
  wire [16*KW-1:0] acq_scan_group_k;
  wire [16*CW-1:0] acq_scan_group_cell;
  wire [8*PW-1:0] acq_scan_up_pow;
  wire [2*CW-1:0] acq_scan_up_cell;
  wire [8*ZW-1:0] acq_scan_up_z;
  wire [8*ZW-1:0] acq_scan_up_y;
  wire [8*PW-1:0] acq_scan_dn_pow;
  wire [4*(PW+1)-1:0] acq_scan_up_outer;
  wire [4*(PW+1)-1:0] acq_scan_dn_outer;

  plk_acq_spec #(
      .NUM_CH(NUM_CH),
      .NUM_CTX(NUM_CTX),
      .ACQ_N(ACQ_N),
      .CHIRP_N(CHIRP_N),
      .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_spec (
      .clk(clk),
      .rst_n(rst_n),
      .fft_en(acq_fft_en),
      .fft_data(acq_fft_out_data),
      .fft_index(acq_fft_out_index),
      .fft_tag(acq_fft_out_tag),
      .bank_claim(acq_bank_claim),
      .bank_busy(acq_bank_busy),
      .bank_ready(acq_bank_ready),
      .last_written(acq_last_written),
      .scan_start(acq_scan_start),
      .scan_bank(acq_scan_bank),
      .scan_ku(acq_scan_ku),
      .scan_kd(acq_scan_kd),
      .scan_done(acq_scan_done),
      .scan_mu(acq_scan_mu),
      .scan_kp(acq_scan_kp),
      .scan_cu(acq_scan_cu),
      .scan_kq(acq_scan_kq),
      .scan_cd(acq_scan_cd),
      .scan_group_k(acq_scan_group_k),
      .scan_group_cell(acq_scan_group_cell),
      .scan_up_pow(acq_scan_up_pow),
      .scan_up_cell(acq_scan_up_cell),
      .scan_up_z(acq_scan_up_z),
      .scan_up_y(acq_scan_up_y),
      .scan_dn_pow(acq_scan_dn_pow),
      .scan_up_outer(acq_scan_up_outer),
      .scan_dn_outer(acq_scan_dn_outer)
  );

  // Candidates
  wire acq_hold_wen;
  wire [CH_W:0] acq_hold_waddr;
  wire [HOLD_W-1:0] acq_hold_wdata;
  wire [2*NUM_CH-1:0] acq_held;
  wire [NUM_CH-1:0] acq_flush;
  wire acq_free_valid;
  wire [CH_W:0] acq_free_index;

  plk_acq_cand #(
      .NUM_CH(NUM_CH),
      .NUM_CTX(NUM_CTX),
      .ACQ_N(ACQ_N),
      .CHIRP_N(CHIRP_N),
      .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_cand (
      .clk(clk),
      .rst_n(rst_n),
      .reg_ch_enable(reg_ch_enable),
      .reg_acq_pre_thresh(reg_acq_pre_thresh),
      .reg_acq_det_thresh(reg_acq_det_thresh),
      .reg_acq_conf_thresh(reg_acq_conf_thresh),
      .sweep_grid(acq_sweep_grid),
      .bank_ready(acq_bank_ready),
      .scan_start(acq_scan_start),
      .scan_bank(acq_scan_bank),
      .scan_ku(acq_scan_ku),
      .scan_kd(acq_scan_kd),
      .scan_done(acq_scan_done),
      .scan_mu(acq_scan_mu),
      .scan_kp(acq_scan_kp),
      .scan_cu(acq_scan_cu),
      .scan_kq(acq_scan_kq),
      .scan_cd(acq_scan_cd),
      .scan_group_k(acq_scan_group_k),
      .scan_group_cell(acq_scan_group_cell),
      .scan_up_pow(acq_scan_up_pow),
      .scan_up_cell(acq_scan_up_cell),
      .scan_up_z(acq_scan_up_z),
      .scan_up_y(acq_scan_up_y),
      .scan_dn_pow(acq_scan_dn_pow),
      .scan_up_outer(acq_scan_up_outer),
      .scan_dn_outer(acq_scan_dn_outer),
      .channel_done(acq_channel_done),
      .hold_wen(acq_hold_wen),
      .hold_waddr(acq_hold_waddr),
      .hold_wdata(acq_hold_wdata),
      .held(acq_held),
      .flush(acq_flush),
      .free_valid(acq_free_valid),
      .free_index(acq_free_index)
  );

  // Duplicates and release
  plk_acq_release #(
      .NUM_CH(NUM_CH),
      .NUM_CTX(NUM_CTX),
      .ACQ_N(ACQ_N),
      .CHIRP_N(CHIRP_N),
      .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_release (
      .clk(clk),
      .rst_n(rst_n),
      .flush(acq_flush),
      .start(acq_release_start),
      .sweep_grid(acq_sweep_grid),
      .finished(acq_release_done),
      .hold_wen(acq_hold_wen),
      .hold_waddr(acq_hold_waddr),
      .hold_wdata(acq_hold_wdata),
      .held(acq_held),
      .free_valid(acq_free_valid),
      .free_index(acq_free_index),
      .acq_conf_valid(acq_conf_valid),
      .ctx_conf_ready(ctx_conf_ready),
      .acq_conf_ch(acq_conf_ch),
      .acq_conf_tsync_frame(acq_conf_tsync_frame),
      .acq_conf_tsync_frac(acq_conf_tsync_frac),
      .acq_conf_freq(acq_conf_freq),
      .acq_conf_metric(acq_conf_metric),
      .acq_conf_disabled(acq_conf_disabled),
      .acq_dup_evt(acq_dup_evt)
  );

endmodule
