// Acquisition unit instance for the unit testbenches

  localparam RING_DEPTH = (4 * ACQ_N > 2048) ? 4 * ACQ_N : 2048;

  logic dut_rst_n = 1'b0;
  logic chz_frame_tick;
  logic [31:0] chz_frame_newest;
  wire acq_ring_req;
  wire [4:0] acq_ring_ch;
  wire [31:0] acq_ring_frame;
  logic chz_acq_ring_gnt;
  logic chz_acq_ring_rvalid;
  logic [31:0] chz_acq_ring_rdata;
  logic chz_acq_ring_lost;
  logic [NUM_CH-1:0] reg_ch_enable;
  logic [15:0] reg_acq_pre_thresh;
  logic [15:0] reg_acq_det_thresh;
  logic [15:0] reg_acq_conf_thresh;
  wire acq_conf_valid;
  logic ctx_conf_ready;
  wire [4:0] acq_conf_ch;
  wire [31:0] acq_conf_tsync_frame;
  wire [7:0] acq_conf_tsync_frac;
  wire [31:0] acq_conf_freq;
  wire [15:0] acq_conf_metric;
  wire acq_conf_disabled;
  wire acq_dup_evt;

  plk_acq #(
      .NUM_CH(NUM_CH),
      .NUM_CTX(NUM_CTX),
      .ACQ_N(ACQ_N),
      .CHIRP_N(CHIRP_N),
      .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) dut (
      .clk(clk),
      .rst_n(dut_rst_n),
      .chz_frame_tick(chz_frame_tick),
      .chz_frame_newest(chz_frame_newest),
      .acq_ring_req(acq_ring_req),
      .acq_ring_ch(acq_ring_ch),
      .acq_ring_frame(acq_ring_frame),
      .chz_acq_ring_gnt(chz_acq_ring_gnt),
      .chz_acq_ring_rvalid(chz_acq_ring_rvalid),
      .chz_acq_ring_rdata(chz_acq_ring_rdata),
      .chz_acq_ring_lost(chz_acq_ring_lost),
      .reg_ch_enable(reg_ch_enable),
      .reg_acq_pre_thresh(reg_acq_pre_thresh),
      .reg_acq_det_thresh(reg_acq_det_thresh),
      .reg_acq_conf_thresh(reg_acq_conf_thresh),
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
