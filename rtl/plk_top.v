// Polokwane-RX top level

module plk_top (
    clk,
    rst_n,
    s_axis_tdata,
    s_axis_tvalid,
    s_axis_tready,
    time_base,
    m_axis_tdata,
    m_axis_tkeep,
    m_axis_tlast,
    m_axis_tvalid,
    m_axis_tready,
    paddr,
    psel,
    penable,
    pwrite,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    irq
);

  parameter NUM_CH = 32;
  parameter NUM_CTX = 64;
  parameter ACQ_N = 512;
  parameter CHIRP_N = 512;
  parameter MAX_PILOT_SPACING = 512;
  parameter MAX_PAYLOAD = 2048;

  `include "plk_params.vh"
  `include "plk_defs.vh"
  `include "plk_regs.vh"

  input clk;
  input rst_n;

  input [CPLX_W-1:0] s_axis_tdata;
  input s_axis_tvalid;
  output s_axis_tready;
  input [TS_W-1:0] time_base;

  output [63:0] m_axis_tdata;
  output [7:0] m_axis_tkeep;
  output m_axis_tlast;
  output m_axis_tvalid;
  input m_axis_tready;

  input [APB_AW-1:0] paddr;
  input psel;
  input penable;
  input pwrite;
  input [31:0] pwdata;
  input [3:0] pstrb;
  input [2:0] pprot;
  output [31:0] prdata;
  output pready;
  output pslverr;

  output irq;

  // Reset release
  wire rst_n_sync;

  // Ingest to filter bank
  wire in_smp_valid;
  wire [CPLX_W-1:0] in_smp_data;
  wire [TS_W-1:0] in_smp_time;
  wire [OVRC_W-1:0] in_smp_ovr_cnt;
  wire chz_smp_ready;
  wire in_ovr_evt;

  // Frame status from the filter bank
  wire chz_frame_tick;
  wire [FRAME_W-1:0] chz_frame_newest;
  wire chz_frame_any;
  wire chz_swap_pending;
  wire [SWAPC_W-1:0] chz_swap_cnt;
  wire [FRAME_W-1:0] chz_swap_frame;
  wire chz_swap_frame_valid;
  wire [OVRC_W-1:0] chz_ovr_cnt;
  wire [FRAME_W-1:0] chz_ovr_frame;
  wire chz_ovr_frame_valid;

  // Acquisition ring reads
  wire acq_ring_req;
  wire [CHN_W-1:0] acq_ring_ch;
  wire [FRAME_W-1:0] acq_ring_frame;
  wire chz_acq_ring_gnt;
  wire chz_acq_ring_rvalid;
  wire [CPLX_W-1:0] chz_acq_ring_rdata;
  wire chz_acq_ring_lost;

  // Confirmations
  wire acq_conf_valid;
  wire ctx_conf_ready;
  wire [CHN_W-1:0] acq_conf_ch;
  wire [FRAME_W-1:0] acq_conf_tsync_frame;
  wire [TFRAC_W-1:0] acq_conf_tsync_frac;
  wire [FREQ_W-1:0] acq_conf_freq;
  wire [METRIC_W-1:0] acq_conf_metric;
  wire acq_conf_disabled;
  wire acq_dup_evt;

  // Snapshot lookup
  wire ctx_snap_req;
  wire [CHN_W-1:0] ctx_snap_ch;
  wire [FRAME_W-1:0] ctx_snap_frame;
  wire [CFG_W-1:0] reg_snap_cfg;
  wire [EPOCH_W-1:0] reg_snap_epoch;

  // Tokens and frame tags
  wire ctx_tok_valid;
  wire [TOK_W-1:0] ctx_tok;
  wire chz_tok_ready;
  wire chz_tok_valid;
  wire [TOK_W-1:0] chz_tok;
  wire chz_lost_valid;
  wire [ID_W-1:0] chz_lost_id;
  wire [FRAME_W-1:0] chz_lost_frame;
  wire ctx_tag_rd_valid;
  wire [FRAME_W-1:0] ctx_tag_rd_frame;
  wire chz_tag_rvalid;
  wire [TS_W-1:0] chz_tag_ts;
  wire [SWAPC_W-1:0] chz_tag_swap_cnt;
  wire [OVRC_W-1:0] chz_tag_ovr_cnt;

  // Demodulation chain
  wire rot_tok_valid;
  wire [TOK_W-1:0] rot_tok;
  wire mf_tok_valid;
  wire [TOK_W-1:0] mf_tok;
  wire tim_tok_valid;
  wire [TOK_W-1:0] tim_tok;
  wire pil_tok_valid;
  wire [TOK_W-1:0] pil_tok;
  wire cpi_tok_valid;
  wire [TOK_W-1:0] cpi_tok;
  wire llr_tok_valid;
  wire [TOK_W-1:0] llr_tok;

  // Chain feedback
  wire pil_upd_valid;
  wire [ID_W-1:0] pil_upd_id;
  wire [FRAME_W-1:0] pil_upd_frame;
  wire [FREQ_W-1:0] pil_upd_freq;
  wire [RATE_W-1:0] pil_upd_rate;
  wire pil_end_valid;
  wire [ID_W-1:0] pil_end_id;
  wire [FRAME_W-1:0] pil_end_frame;
  wire [END_CODE_W-1:0] pil_end_code;

  // Record release
  wire out_free_valid;
  wire [ID_W-1:0] out_free_id;
  wire out_rec_evt;

  // Configuration
  wire reg_dc_bypass;
  wire [DC_SHIFT_W-1:0] reg_dc_shift;
  wire [NUM_CH-1:0] reg_ch_enable;
  wire [NUM_CH-1:0] reg_ch_disable;
  wire [THR_W-1:0] reg_acq_pre_thresh;
  wire [THR_W-1:0] reg_acq_det_thresh;
  wire [THR_W-1:0] reg_acq_conf_thresh;
  wire reg_coef_wr_valid;
  wire [COEF_ADDR_W-1:0] reg_coef_wr_addr;
  wire [COEF_W-1:0] reg_coef_wr_data;
  wire reg_swap_req;

  // Context events
  wire ctx_drop_evt;
  wire ctx_ring_trunc_evt;
  wire ctx_abort_evt;
  wire [ID_W:0] ctx_active_cnt;
  wire acq_conf_evt;

  assign acq_conf_evt = acq_conf_valid & ctx_conf_ready;

  plk_rst_sync u_rst_sync (
      .clk(clk),
      .rst_n_in(rst_n),
      .rst_n_out(rst_n_sync)
  );

  plk_in #(
      .NUM_CH(NUM_CH),
      .NUM_CTX(NUM_CTX),
      .ACQ_N(ACQ_N),
      .CHIRP_N(CHIRP_N),
      .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_in (
      .clk(clk),
      .rst_n(rst_n_sync),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .time_base(time_base),
      .reg_dc_bypass(reg_dc_bypass),
      .reg_dc_shift(reg_dc_shift),
      .in_smp_valid(in_smp_valid),
      .in_smp_data(in_smp_data),
      .in_smp_time(in_smp_time),
      .in_smp_ovr_cnt(in_smp_ovr_cnt),
      .chz_smp_ready(chz_smp_ready),
      .in_ovr_evt(in_ovr_evt)
  );

  plk_chz #(
      .NUM_CH(NUM_CH),
      .NUM_CTX(NUM_CTX),
      .ACQ_N(ACQ_N),
      .CHIRP_N(CHIRP_N),
      .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_chz (
      .clk(clk),
      .rst_n(rst_n_sync),
      .in_smp_valid(in_smp_valid),
      .in_smp_data(in_smp_data),
      .in_smp_time(in_smp_time),
      .in_smp_ovr_cnt(in_smp_ovr_cnt),
      .chz_smp_ready(chz_smp_ready),
      .reg_coef_wr_valid(reg_coef_wr_valid),
      .reg_coef_wr_addr(reg_coef_wr_addr),
      .reg_coef_wr_data(reg_coef_wr_data),
      .reg_swap_req(reg_swap_req),
      .chz_swap_pending(chz_swap_pending),
      .chz_swap_cnt(chz_swap_cnt),
      .chz_swap_frame(chz_swap_frame),
      .chz_swap_frame_valid(chz_swap_frame_valid),
      .chz_ovr_cnt(chz_ovr_cnt),
      .chz_ovr_frame(chz_ovr_frame),
      .chz_ovr_frame_valid(chz_ovr_frame_valid),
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
      .ctx_tok(ctx_tok),
      .chz_tok_ready(chz_tok_ready),
      .chz_tok_valid(chz_tok_valid),
      .chz_tok(chz_tok),
      .chz_lost_valid(chz_lost_valid),
      .chz_lost_id(chz_lost_id),
      .chz_lost_frame(chz_lost_frame),
      .ctx_tag_rd_valid(ctx_tag_rd_valid),
      .ctx_tag_rd_frame(ctx_tag_rd_frame),
      .chz_tag_rvalid(chz_tag_rvalid),
      .chz_tag_ts(chz_tag_ts),
      .chz_tag_swap_cnt(chz_tag_swap_cnt),
      .chz_tag_ovr_cnt(chz_tag_ovr_cnt)
  );

  plk_acq #(
      .NUM_CH(NUM_CH),
      .NUM_CTX(NUM_CTX),
      .ACQ_N(ACQ_N),
      .CHIRP_N(CHIRP_N),
      .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_acq (
      .clk(clk),
      .rst_n(rst_n_sync),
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

  plk_ctx #(
      .NUM_CH(NUM_CH),
      .NUM_CTX(NUM_CTX),
      .ACQ_N(ACQ_N),
      .CHIRP_N(CHIRP_N),
      .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_ctx (
      .clk(clk),
      .rst_n(rst_n_sync),
      .acq_conf_valid(acq_conf_valid),
      .ctx_conf_ready(ctx_conf_ready),
      .acq_conf_ch(acq_conf_ch),
      .acq_conf_tsync_frame(acq_conf_tsync_frame),
      .acq_conf_tsync_frac(acq_conf_tsync_frac),
      .acq_conf_freq(acq_conf_freq),
      .acq_conf_metric(acq_conf_metric),
      .acq_conf_disabled(acq_conf_disabled),
      .ctx_snap_req(ctx_snap_req),
      .ctx_snap_ch(ctx_snap_ch),
      .ctx_snap_frame(ctx_snap_frame),
      .reg_snap_cfg(reg_snap_cfg),
      .reg_snap_epoch(reg_snap_epoch),
      .chz_frame_tick(chz_frame_tick),
      .chz_frame_newest(chz_frame_newest),
      .chz_frame_any(chz_frame_any),
      .chz_swap_cnt(chz_swap_cnt),
      .chz_swap_frame(chz_swap_frame),
      .chz_swap_frame_valid(chz_swap_frame_valid),
      .chz_ovr_cnt(chz_ovr_cnt),
      .chz_ovr_frame(chz_ovr_frame),
      .chz_ovr_frame_valid(chz_ovr_frame_valid),
      .ctx_tok_valid(ctx_tok_valid),
      .ctx_tok(ctx_tok),
      .chz_tok_ready(chz_tok_ready),
      .chz_lost_valid(chz_lost_valid),
      .chz_lost_id(chz_lost_id),
      .chz_lost_frame(chz_lost_frame),
      .ctx_tag_rd_valid(ctx_tag_rd_valid),
      .ctx_tag_rd_frame(ctx_tag_rd_frame),
      .chz_tag_rvalid(chz_tag_rvalid),
      .chz_tag_ts(chz_tag_ts),
      .chz_tag_swap_cnt(chz_tag_swap_cnt),
      .chz_tag_ovr_cnt(chz_tag_ovr_cnt),
      .pil_end_valid(pil_end_valid),
      .pil_end_id(pil_end_id),
      .pil_end_frame(pil_end_frame),
      .pil_end_code(pil_end_code),
      .reg_ch_enable(reg_ch_enable),
      .reg_ch_disable(reg_ch_disable),
      .out_free_valid(out_free_valid),
      .out_free_id(out_free_id),
      .ctx_drop_evt(ctx_drop_evt),
      .ctx_ring_trunc_evt(ctx_ring_trunc_evt),
      .ctx_abort_evt(ctx_abort_evt),
      .ctx_active_cnt(ctx_active_cnt)
  );

  plk_rot #(
      .NUM_CH(NUM_CH),
      .NUM_CTX(NUM_CTX),
      .ACQ_N(ACQ_N),
      .CHIRP_N(CHIRP_N),
      .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_rot (
      .clk(clk),
      .rst_n(rst_n_sync),
      .chz_tok_valid(chz_tok_valid),
      .chz_tok(chz_tok),
      .pil_upd_valid(pil_upd_valid),
      .pil_upd_id(pil_upd_id),
      .pil_upd_frame(pil_upd_frame),
      .pil_upd_freq(pil_upd_freq),
      .pil_upd_rate(pil_upd_rate),
      .rot_tok_valid(rot_tok_valid),
      .rot_tok(rot_tok)
  );

  plk_mf #(
      .NUM_CH(NUM_CH),
      .NUM_CTX(NUM_CTX),
      .ACQ_N(ACQ_N),
      .CHIRP_N(CHIRP_N),
      .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_mf (
      .clk(clk),
      .rst_n(rst_n_sync),
      .rot_tok_valid(rot_tok_valid),
      .rot_tok(rot_tok),
      .mf_tok_valid(mf_tok_valid),
      .mf_tok(mf_tok)
  );

  plk_tim #(
      .NUM_CH(NUM_CH),
      .NUM_CTX(NUM_CTX),
      .ACQ_N(ACQ_N),
      .CHIRP_N(CHIRP_N),
      .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_tim (
      .clk(clk),
      .rst_n(rst_n_sync),
      .mf_tok_valid(mf_tok_valid),
      .mf_tok(mf_tok),
      .tim_tok_valid(tim_tok_valid),
      .tim_tok(tim_tok)
  );

  plk_pil #(
      .NUM_CH(NUM_CH),
      .NUM_CTX(NUM_CTX),
      .ACQ_N(ACQ_N),
      .CHIRP_N(CHIRP_N),
      .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_pil (
      .clk(clk),
      .rst_n(rst_n_sync),
      .tim_tok_valid(tim_tok_valid),
      .tim_tok(tim_tok),
      .pil_tok_valid(pil_tok_valid),
      .pil_tok(pil_tok),
      .pil_upd_valid(pil_upd_valid),
      .pil_upd_id(pil_upd_id),
      .pil_upd_frame(pil_upd_frame),
      .pil_upd_freq(pil_upd_freq),
      .pil_upd_rate(pil_upd_rate),
      .pil_end_valid(pil_end_valid),
      .pil_end_id(pil_end_id),
      .pil_end_frame(pil_end_frame),
      .pil_end_code(pil_end_code)
  );

  plk_cpi #(
      .NUM_CH(NUM_CH),
      .NUM_CTX(NUM_CTX),
      .ACQ_N(ACQ_N),
      .CHIRP_N(CHIRP_N),
      .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_cpi (
      .clk(clk),
      .rst_n(rst_n_sync),
      .pil_tok_valid(pil_tok_valid),
      .pil_tok(pil_tok),
      .cpi_tok_valid(cpi_tok_valid),
      .cpi_tok(cpi_tok)
  );

  plk_llr #(
      .NUM_CH(NUM_CH),
      .NUM_CTX(NUM_CTX),
      .ACQ_N(ACQ_N),
      .CHIRP_N(CHIRP_N),
      .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_llr (
      .clk(clk),
      .rst_n(rst_n_sync),
      .cpi_tok_valid(cpi_tok_valid),
      .cpi_tok(cpi_tok),
      .llr_tok_valid(llr_tok_valid),
      .llr_tok(llr_tok)
  );

  plk_out #(
      .NUM_CH(NUM_CH),
      .NUM_CTX(NUM_CTX),
      .ACQ_N(ACQ_N),
      .CHIRP_N(CHIRP_N),
      .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n_sync),
      .llr_tok_valid(llr_tok_valid),
      .llr_tok(llr_tok),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tkeep(m_axis_tkeep),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .out_free_valid(out_free_valid),
      .out_free_id(out_free_id),
      .out_rec_evt(out_rec_evt)
  );

  plk_reg #(
      .NUM_CH(NUM_CH),
      .NUM_CTX(NUM_CTX),
      .ACQ_N(ACQ_N),
      .CHIRP_N(CHIRP_N),
      .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_reg (
      .clk(clk),
      .rst_n(rst_n_sync),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .reg_dc_bypass(reg_dc_bypass),
      .reg_dc_shift(reg_dc_shift),
      .reg_ch_enable(reg_ch_enable),
      .reg_ch_disable(reg_ch_disable),
      .reg_acq_pre_thresh(reg_acq_pre_thresh),
      .reg_acq_det_thresh(reg_acq_det_thresh),
      .reg_acq_conf_thresh(reg_acq_conf_thresh),
      .reg_coef_wr_valid(reg_coef_wr_valid),
      .reg_coef_wr_addr(reg_coef_wr_addr),
      .reg_coef_wr_data(reg_coef_wr_data),
      .reg_swap_req(reg_swap_req),
      .chz_swap_pending(chz_swap_pending),
      .chz_swap_cnt(chz_swap_cnt),
      .chz_frame_tick(chz_frame_tick),
      .chz_frame_newest(chz_frame_newest),
      .ctx_snap_req(ctx_snap_req),
      .ctx_snap_ch(ctx_snap_ch),
      .ctx_snap_frame(ctx_snap_frame),
      .reg_snap_cfg(reg_snap_cfg),
      .reg_snap_epoch(reg_snap_epoch),
      .in_ovr_evt(in_ovr_evt),
      .acq_conf_evt(acq_conf_evt),
      .acq_dup_evt(acq_dup_evt),
      .ctx_drop_evt(ctx_drop_evt),
      .ctx_ring_trunc_evt(ctx_ring_trunc_evt),
      .ctx_abort_evt(ctx_abort_evt),
      .ctx_active_cnt(ctx_active_cnt),
      .out_rec_evt(out_rec_evt)
  );

endmodule
