// Channelizer and sample ring

module plk_chz (
    clk,
    rst_n,
    in_smp_valid,
    in_smp_data,
    in_smp_time,
    in_smp_ovr_cnt,
    chz_smp_ready,
    reg_coef_wr_valid,
    reg_coef_wr_addr,
    reg_coef_wr_data,
    reg_swap_req,
    chz_swap_pending,
    chz_swap_cnt,
    chz_swap_frame,
    chz_swap_frame_valid,
    chz_ovr_cnt,
    chz_ovr_frame,
    chz_ovr_frame_valid,
    chz_frame_tick,
    chz_frame_newest,
    chz_frame_any,
    acq_ring_req,
    acq_ring_ch,
    acq_ring_frame,
    chz_acq_ring_gnt,
    chz_acq_ring_rvalid,
    chz_acq_ring_rdata,
    chz_acq_ring_lost,
    ctx_tok_valid,
    ctx_tok,
    chz_tok_ready,
    chz_tok_valid,
    chz_tok,
    chz_lost_valid,
    chz_lost_id,
    chz_lost_frame,
    ctx_tag_rd_valid,
    ctx_tag_rd_frame,
    chz_tag_rvalid,
    chz_tag_ts,
    chz_tag_swap_cnt,
    chz_tag_ovr_cnt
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

  localparam HIST_AW = $clog2(COEF_NUM + FRAME_INPUTS);
  localparam COEF_AW = $clog2(COEF_NUM);
  localparam FILL_W = $clog2(COEF_NUM + 1);
  localparam integer LAST_INPUT_NUM = FRAME_INPUTS - 1;
  localparam integer AGE_LIMIT_NUM = HOLD_FRAMES - 1;
  localparam [FILL_W-1:0] FILL_FULL = COEF_NUM[FILL_W-1:0];
  localparam IN_CNT_W = (FRAME_INPUTS > 1) ? $clog2(FRAME_INPUTS) : 1;
  localparam [IN_CNT_W-1:0] LAST_INPUT = LAST_INPUT_NUM[IN_CNT_W-1:0];
  localparam TAG_W = TS_W + SWAPC_W + OVRC_W;
  localparam AGE_W = $clog2(HOLD_FRAMES + 1);
  localparam [AGE_W-1:0] AGE_LIMIT = AGE_LIMIT_NUM[AGE_W-1:0];

  input clk;
  input rst_n;

  input in_smp_valid;
  input [CPLX_W-1:0] in_smp_data;
  input [TS_W-1:0] in_smp_time;
  input [OVRC_W-1:0] in_smp_ovr_cnt;
  output chz_smp_ready;

  input reg_coef_wr_valid;
  input [COEF_ADDR_W-1:0] reg_coef_wr_addr;
  input [COEF_W-1:0] reg_coef_wr_data;
  input reg_swap_req;
  output chz_swap_pending;
  output [SWAPC_W-1:0] chz_swap_cnt;
  output [FRAME_W-1:0] chz_swap_frame;
  output chz_swap_frame_valid;
  output [OVRC_W-1:0] chz_ovr_cnt;
  output [FRAME_W-1:0] chz_ovr_frame;
  output chz_ovr_frame_valid;

  output chz_frame_tick;
  output [FRAME_W-1:0] chz_frame_newest;
  output chz_frame_any;

  input acq_ring_req;
  input [CHN_W-1:0] acq_ring_ch;
  input [FRAME_W-1:0] acq_ring_frame;
  output chz_acq_ring_gnt;
  output chz_acq_ring_rvalid;
  output [CPLX_W-1:0] chz_acq_ring_rdata;
  output chz_acq_ring_lost;

  input ctx_tok_valid;
  input [TOK_W-1:0] ctx_tok;
  output chz_tok_ready;
  output chz_tok_valid;
  output [TOK_W-1:0] chz_tok;
  output chz_lost_valid;
  output [ID_W-1:0] chz_lost_id;
  output [FRAME_W-1:0] chz_lost_frame;

  input ctx_tag_rd_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the ring slot bits of a tag read address the tag RAM
  input [FRAME_W-1:0] ctx_tag_rd_frame;
  /* verilator lint_on UNUSEDSIGNAL */
  output chz_tag_rvalid;
  output [TS_W-1:0] chz_tag_ts;
  output [SWAPC_W-1:0] chz_tag_swap_cnt;
  output [OVRC_W-1:0] chz_tag_ovr_cnt;

  reg chz_in_run_q;

  // Input side and history write
  reg [IN_CNT_W-1:0] chz_in_cnt_q;
  reg [HIST_AW-1:0] chz_in_ptr_q;
  reg [FILL_W-1:0] chz_in_fill_q;
  reg chz_hist_wr_valid_q;
  reg [HIST_AW-1:0] chz_hist_wr_addr_q;
  reg [CPLX_W-1:0] chz_hist_wr_data_q;

  // Complete frame waiting for the MAC engine
  reg chz_wait_q;
  reg [HIST_AW-1:0] chz_wait_base_q;
  reg [FILL_W-1:0] chz_wait_fill_q;
  reg chz_wait_swap_q;
  reg [TS_W-1:0] chz_wait_ts_q;
  reg [OVRC_W-1:0] chz_wait_ovr_q;

  // Coefficient banks
  reg chz_swap_req_q;
  reg chz_bank_q;
  reg chz_loaded_q;
  reg [SWAPC_W-1:0] chz_swap_total_q;

  // Frame in the MAC engine
  reg [FRAME_W-1:0] chz_mac_frame_q;
  reg chz_mac_zero_q;
  reg [TAG_W-1:0] chz_mac_tag_q;

  // Frame in the branch buffer
  reg chz_br_full_q;
  reg [FRAME_W-1:0] chz_br_frame_q;
  reg chz_br_zero_q;
  reg [TAG_W-1:0] chz_br_tag_q;

  // Frame in the FFT
  reg chz_fft_frame_busy_q;
  reg [FRAME_W-1:0] chz_fft_frame_q;
  reg [TAG_W-1:0] chz_fft_tag_q;

  // Frame status
  reg chz_tick_q;
  reg [FRAME_W-1:0] chz_newest_q;
  reg chz_any_q;
  reg [SWAPC_W-1:0] chz_swap_cnt_q;
  reg [OVRC_W-1:0] chz_ovr_cnt_q;
  reg [FRAME_W-1:0] chz_swap_frame_q;
  reg chz_swap_valid_q;
  reg [AGE_W-1:0] chz_swap_age_q;
  reg [FRAME_W-1:0] chz_ovr_frame_q;
  reg chz_ovr_valid_q;
  reg [AGE_W-1:0] chz_ovr_age_q;

  wire chz_in_accept;
  wire chz_in_last;
  wire chz_mac_start;
  wire chz_mac_busy;
  wire chz_mac_done;
  wire [NUM_CH*CPLX_W-1:0] chz_branch;
  wire chz_fft_load;
  wire chz_fft_done;
  wire [CH_W-1:0] chz_fft_rd_ch;
  wire [CPLX_W-1:0] chz_fft_rd_data;
  wire chz_wr_last;
  wire chz_coef_in_range;
  wire [SWAPC_W-1:0] chz_wr_swap;
  wire [OVRC_W-1:0] chz_wr_ovr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chz_in_run_q <= 1'b0;
    else chz_in_run_q <= 1'b1;
  end

  // Accept samples unless a whole frame is already waiting
  assign chz_smp_ready = chz_in_run_q && !chz_wait_q;
  assign chz_in_accept = in_smp_valid && chz_smp_ready;
  assign chz_in_last   = chz_in_accept && (chz_in_cnt_q == LAST_INPUT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chz_in_cnt_q <= {IN_CNT_W{1'b0}};
      chz_in_ptr_q <= {HIST_AW{1'b0}};
      chz_in_fill_q <= {FILL_W{1'b0}};
      chz_hist_wr_valid_q <= 1'b0;
    end else begin
      chz_hist_wr_valid_q <= chz_in_accept;
      if (chz_in_accept) begin
        chz_in_cnt_q <= chz_in_last ? {IN_CNT_W{1'b0}} : chz_in_cnt_q + 1'b1;
        chz_in_ptr_q <= chz_in_ptr_q + 1'b1;
        if (chz_in_fill_q != FILL_FULL) chz_in_fill_q <= chz_in_fill_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (chz_in_accept) begin
      chz_hist_wr_addr_q <= chz_in_ptr_q;
      chz_hist_wr_data_q <= in_smp_data;
    end
  end

  // Hold the completed frame until the MAC engine and branch buffer are free
  assign chz_mac_start = chz_wait_q && !chz_mac_busy && !chz_br_full_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chz_wait_q <= 1'b0;
      chz_wait_base_q <= {HIST_AW{1'b0}};
      chz_wait_fill_q <= {FILL_W{1'b0}};
      chz_wait_swap_q <= 1'b0;
      chz_wait_ts_q <= {TS_W{1'b0}};
      chz_wait_ovr_q <= {OVRC_W{1'b0}};
    end else if (chz_in_last) begin
      chz_wait_q <= 1'b1;
      chz_wait_base_q <= chz_in_ptr_q;
      chz_wait_fill_q <= (chz_in_fill_q == FILL_FULL) ? FILL_FULL : chz_in_fill_q + 1'b1;
      chz_wait_swap_q <= chz_swap_req_q;
      chz_wait_ts_q <= in_smp_time;
      chz_wait_ovr_q <= in_smp_ovr_cnt;
    end else if (chz_mac_start) begin
      chz_wait_q <= 1'b0;
    end
  end

  // Assign a swap request to the next frame to complete, apply it at its start
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chz_swap_req_q <= 1'b0;
      chz_bank_q <= 1'b0;
      chz_loaded_q <= 1'b0;
      chz_swap_total_q <= {SWAPC_W{1'b0}};
    end else begin
      if (reg_swap_req) chz_swap_req_q <= 1'b1;
      else if (chz_in_last) chz_swap_req_q <= 1'b0;
      if (chz_mac_start && chz_wait_swap_q) begin
        chz_bank_q <= !chz_bank_q;
        chz_loaded_q <= 1'b1;
        chz_swap_total_q <= chz_swap_total_q + 1'b1;
      end
    end
  end

  // Hold the swap pending until its first frame is in the ring, so that the
  // swap count has moved by the time software sees the swap done
  assign chz_swap_pending = chz_swap_req_q || (chz_wait_q && chz_wait_swap_q) ||
      (chz_swap_total_q != chz_swap_cnt_q);

  // Ignore coefficient addresses past the prototype
  assign chz_coef_in_range = ({20'd0, reg_coef_wr_addr} < COEF_NUM);

  plk_chz_pfb #(
      .NUM_CH(NUM_CH),
      .NUM_CTX(NUM_CTX),
      .ACQ_N(ACQ_N),
      .CHIRP_N(CHIRP_N),
      .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_pfb (
      .clk(clk),
      .rst_n(rst_n),
      .chz_hist_wr_valid(chz_hist_wr_valid_q),
      .chz_hist_wr_addr(chz_hist_wr_addr_q),
      .chz_hist_wr_data(chz_hist_wr_data_q),
      .chz_coef_wr_valid(reg_coef_wr_valid && chz_coef_in_range),
      .chz_coef_wr_bank(!chz_bank_q),
      .chz_coef_wr_addr(reg_coef_wr_addr[COEF_AW-1:0]),
      .chz_coef_wr_data(reg_coef_wr_data),
      .chz_mac_start(chz_mac_start),
      .chz_mac_start_base(chz_wait_base_q),
      .chz_mac_start_fill(chz_wait_fill_q),
      .chz_mac_start_bank(chz_bank_q ^ chz_wait_swap_q),
      .chz_mac_busy(chz_mac_busy),
      .chz_mac_done(chz_mac_done),
      .chz_branch(chz_branch)
  );

  // Carry the frame's number and tag beside the MAC engine
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chz_mac_frame_q <= {FRAME_W{1'b1}};
      chz_mac_zero_q  <= 1'b1;
      chz_mac_tag_q   <= {TAG_W{1'b0}};
    end else if (chz_mac_start) begin
      chz_mac_frame_q <= chz_mac_frame_q + 1'b1;
      chz_mac_zero_q <= !(chz_loaded_q || chz_wait_swap_q);
      chz_mac_tag_q <= {
        chz_wait_ovr_q, chz_swap_total_q + {{(SWAPC_W - 1) {1'b0}}, chz_wait_swap_q}, chz_wait_ts_q
      };
    end
  end

  // Hand the branch outputs to the FFT
  assign chz_fft_load = chz_br_full_q && !chz_fft_frame_busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chz_br_full_q  <= 1'b0;
      chz_br_frame_q <= {FRAME_W{1'b0}};
      chz_br_zero_q  <= 1'b1;
      chz_br_tag_q   <= {TAG_W{1'b0}};
    end else if (chz_mac_done) begin
      chz_br_full_q  <= 1'b1;
      chz_br_frame_q <= chz_mac_frame_q;
      chz_br_zero_q  <= chz_mac_zero_q;
      chz_br_tag_q   <= chz_mac_tag_q;
    end else if (chz_fft_load) begin
      chz_br_full_q <= 1'b0;
    end
  end

  plk_chz_fft #(
      .NUM_CH(NUM_CH),
      .NUM_CTX(NUM_CTX),
      .ACQ_N(ACQ_N),
      .CHIRP_N(CHIRP_N),
      .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_fft (
      .clk(clk),
      .rst_n(rst_n),
      .chz_fft_load(chz_fft_load),
      .chz_fft_load_odd(chz_br_frame_q[0]),
      .chz_fft_load_zero(chz_br_zero_q),
      .chz_branch(chz_branch),
      .chz_fft_done(chz_fft_done),
      .chz_fft_rd_ch(chz_fft_rd_ch),
      .chz_fft_rd_data(chz_fft_rd_data)
  );

  // Keep the FFT array until the writer has read it out
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chz_fft_frame_busy_q <= 1'b0;
      chz_fft_frame_q <= {FRAME_W{1'b0}};
      chz_fft_tag_q <= {TAG_W{1'b0}};
    end else if (chz_fft_load) begin
      chz_fft_frame_busy_q <= 1'b1;
      chz_fft_frame_q <= chz_br_frame_q;
      chz_fft_tag_q <= chz_br_tag_q;
    end else if (chz_wr_last) begin
      chz_fft_frame_busy_q <= 1'b0;
    end
  end

  plk_chz_ring #(
      .NUM_CH(NUM_CH),
      .NUM_CTX(NUM_CTX),
      .ACQ_N(ACQ_N),
      .CHIRP_N(CHIRP_N),
      .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_ring (
      .clk(clk),
      .rst_n(rst_n),
      .chz_frame_newest(chz_newest_q),
      .chz_frame_any(chz_any_q),
      .chz_wr_start(chz_fft_done),
      .chz_wr_slot(chz_fft_frame_q[RING_AW-1:0]),
      .chz_wr_tag(chz_fft_tag_q),
      .chz_wr_last(chz_wr_last),
      .chz_fft_rd_ch(chz_fft_rd_ch),
      .chz_fft_rd_data(chz_fft_rd_data),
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
      .ctx_tag_rd_slot(ctx_tag_rd_frame[RING_AW-1:0]),
      .chz_tag_rvalid(chz_tag_rvalid),
      .chz_tag_ts(chz_tag_ts),
      .chz_tag_swap_cnt(chz_tag_swap_cnt),
      .chz_tag_ovr_cnt(chz_tag_ovr_cnt)
  );

  // Publish the frame once its last sample and tag are written
  assign chz_wr_swap = chz_fft_tag_q[TS_W+:SWAPC_W];
  assign chz_wr_ovr  = chz_fft_tag_q[TS_W+SWAPC_W+:OVRC_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chz_tick_q <= 1'b0;
      chz_newest_q <= {FRAME_W{1'b1}};
      chz_any_q <= 1'b0;
      chz_swap_cnt_q <= {SWAPC_W{1'b0}};
      chz_ovr_cnt_q <= {OVRC_W{1'b0}};
    end else begin
      chz_tick_q <= chz_wr_last;
      if (chz_wr_last) begin
        chz_newest_q <= chz_fft_frame_q;
        chz_any_q <= 1'b1;
        chz_swap_cnt_q <= chz_wr_swap;
        chz_ovr_cnt_q <= chz_wr_ovr;
      end
    end
  end

  // Latest swap and overrun frames, aged out after HOLD_FRAMES ticks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chz_swap_frame_q <= {FRAME_W{1'b0}};
      chz_swap_valid_q <= 1'b0;
      chz_swap_age_q   <= {AGE_W{1'b0}};
    end else if (chz_wr_last) begin
      if (chz_wr_swap != chz_swap_cnt_q) begin
        chz_swap_frame_q <= chz_fft_frame_q;
        chz_swap_valid_q <= 1'b1;
        chz_swap_age_q   <= {AGE_W{1'b0}};
      end else if (chz_swap_valid_q) begin
        chz_swap_age_q <= chz_swap_age_q + 1'b1;
        if (chz_swap_age_q == AGE_LIMIT) chz_swap_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chz_ovr_frame_q <= {FRAME_W{1'b0}};
      chz_ovr_valid_q <= 1'b0;
      chz_ovr_age_q   <= {AGE_W{1'b0}};
    end else if (chz_wr_last) begin
      if (chz_wr_ovr != chz_ovr_cnt_q) begin
        chz_ovr_frame_q <= chz_fft_frame_q;
        chz_ovr_valid_q <= 1'b1;
        chz_ovr_age_q   <= {AGE_W{1'b0}};
      end else if (chz_ovr_valid_q) begin
        chz_ovr_age_q <= chz_ovr_age_q + 1'b1;
        if (chz_ovr_age_q == AGE_LIMIT) chz_ovr_valid_q <= 1'b0;
      end
    end
  end

  assign chz_frame_tick = chz_tick_q;
  assign chz_frame_newest = chz_newest_q;
  assign chz_frame_any = chz_any_q;
  assign chz_swap_cnt = chz_swap_cnt_q;
  assign chz_swap_frame = chz_swap_frame_q;
  assign chz_swap_frame_valid = chz_swap_valid_q;
  assign chz_ovr_cnt = chz_ovr_cnt_q;
  assign chz_ovr_frame = chz_ovr_frame_q;
  assign chz_ovr_frame_valid = chz_ovr_valid_q;

endmodule
