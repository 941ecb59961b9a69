// Sample ring, frame tags and ring port slots

module plk_chz_ring (
    clk,
    rst_n,
    chz_frame_newest,
    chz_frame_any,
    chz_wr_start,
    chz_wr_slot,
    chz_wr_tag,
    chz_wr_last,
    chz_fft_rd_ch,
    chz_fft_rd_data,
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
    ctx_tag_rd_slot,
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

  localparam TAG_W = TS_W + SWAPC_W + OVRC_W;
  localparam RING_ADDR_W = RING_AW + CH_W;
  localparam [CH_W-1:0] LAST_CH = {CH_W{1'b1}};
  localparam [FRAME_W-1:0] RING_SPAN = RING_DEPTH - 2;

  // Slots of the four-cycle round
  localparam [1:0] SLOT_WRITE = 2'd0;
  localparam [1:0] SLOT_ACQ_A = 2'd1;
  localparam [1:0] SLOT_CHAIN = 2'd2;
  localparam [1:0] SLOT_ACQ_B = 2'd3;

  input clk;
  input rst_n;

  input [FRAME_W-1:0] chz_frame_newest;
  input chz_frame_any;

  input chz_wr_start;
  input [RING_AW-1:0] chz_wr_slot;
  input [TAG_W-1:0] chz_wr_tag;
  output chz_wr_last;
  output [CH_W-1:0] chz_fft_rd_ch;
  input [CPLX_W-1:0] chz_fft_rd_data;

  input acq_ring_req;
  /* verilator lint_off UNUSEDSIGNAL */
  // The channel field is sized for the largest build
  input [CHN_W-1:0] acq_ring_ch;
  /* verilator lint_on UNUSEDSIGNAL */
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
  input [RING_AW-1:0] ctx_tag_rd_slot;
  output chz_tag_rvalid;
  output [TS_W-1:0] chz_tag_ts;
  output [SWAPC_W-1:0] chz_tag_swap_cnt;
  output [OVRC_W-1:0] chz_tag_ovr_cnt;

  reg chz_ring_run_q;
  reg [1:0] chz_ring_slot_q;
  reg chz_ring_full_q;

  // Frame writer
  reg chz_wr_active_q;
  reg chz_wr_full_q;
  reg [CH_W-1:0] chz_wr_ch_q;
  reg [RING_AW-1:0] chz_wr_slot_q;
  reg [TAG_W-1:0] chz_wr_tag_q;
  reg [CPLX_W-1:0] chz_wr_data_q;

  // Acquisition read pipe
  reg chz_acq_valid_s1;
  reg [FRAME_W-1:0] chz_acq_age_s1;
  reg [FRAME_W-1:0] chz_acq_limit_s1;
  reg chz_acq_any_s1;
  reg chz_acq_valid_s2;
  reg chz_acq_lost_s2;
  reg [CPLX_W-1:0] chz_acq_data_s2;

  // Token holding register and read pipe
  reg chz_tok_hold_valid_q;
  reg [TOK_W-1:0] chz_tok_hold_q;
  reg chz_tok_valid_s1;
  reg chz_tok_data_s1;
  reg [TOK_W-1:0] chz_tok_s1;
  reg [FRAME_W-1:0] chz_tok_age_s1;
  reg [FRAME_W-1:0] chz_tok_limit_s1;
  reg chz_tok_any_s1;
  reg chz_tok_valid_s2;
  reg chz_lost_valid_s2;
  reg [TOK_W-1:0] chz_tok_s2;

  // Tag read pipe
  reg chz_tag_valid_s1;
  reg chz_tag_valid_s2;
  reg [TAG_W-1:0] chz_tag_s2;

  wire chz_slot_write;
  wire chz_slot_chain;
  wire chz_slot_acq;
  wire chz_wr_now;
  wire chz_acq_gnt;
  wire chz_tok_issue;
  wire chz_tok_read;
  wire chz_tok_accept;
  wire [FRAME_W-1:0] chz_tok_frame;
  wire [CH_W-1:0] chz_tok_ch;
  wire [TOK_TYPE_W-1:0] chz_tok_type;
  wire [FRAME_W-1:0] chz_ring_limit;
  wire chz_acq_in_ring;
  wire chz_tok_in_ring;
  wire chz_tok_lost;

  wire chz_ring_en;
  wire [RING_ADDR_W-1:0] chz_ring_addr;
  wire [CPLX_W-1:0] chz_ring_rdata;
  wire [TAG_W-1:0] chz_tag_rdata;
  reg [TOK_W-1:0] chz_tok_filled;

  // Run the slot round from reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chz_ring_run_q  <= 1'b0;
      chz_ring_slot_q <= SLOT_WRITE;
    end else begin
      chz_ring_run_q  <= 1'b1;
      chz_ring_slot_q <= chz_ring_slot_q + 1'b1;
    end
  end

  assign chz_slot_write = (chz_ring_slot_q == SLOT_WRITE);
  assign chz_slot_chain = (chz_ring_slot_q == SLOT_CHAIN);
  assign chz_slot_acq = (chz_ring_slot_q == SLOT_ACQ_A) || (chz_ring_slot_q == SLOT_ACQ_B);

  // Stage one FFT output per round, write it in the write slot
  assign chz_wr_now = chz_slot_write && chz_wr_full_q;
  assign chz_wr_last = chz_wr_now && (chz_wr_ch_q == LAST_CH);
  assign chz_fft_rd_ch = chz_wr_ch_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chz_wr_active_q <= 1'b0;
      chz_wr_full_q <= 1'b0;
      chz_wr_ch_q <= {CH_W{1'b0}};
      chz_wr_slot_q <= {RING_AW{1'b0}};
      chz_wr_tag_q <= {TAG_W{1'b0}};
    end else if (chz_wr_start) begin
      chz_wr_active_q <= 1'b1;
      chz_wr_full_q <= 1'b0;
      chz_wr_ch_q <= {CH_W{1'b0}};
      chz_wr_slot_q <= chz_wr_slot;
      chz_wr_tag_q <= chz_wr_tag;
    end else if (chz_wr_now) begin
      chz_wr_full_q <= 1'b0;
      chz_wr_ch_q   <= chz_wr_ch_q + 1'b1;
      if (chz_wr_last) chz_wr_active_q <= 1'b0;
    end else if (chz_wr_active_q && (chz_ring_slot_q == SLOT_ACQ_B)) begin
      chz_wr_full_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (chz_wr_active_q && (chz_ring_slot_q == SLOT_ACQ_B)) chz_wr_data_q <= chz_fft_rd_data;
  end

  // Grant a held acquisition request in its slot
  assign chz_acq_gnt = chz_ring_run_q && chz_slot_acq && acq_ring_req;

  // Take a token whenever the holding register is free or leaving
  assign chz_tok_ready = chz_ring_run_q && (!chz_tok_hold_valid_q || chz_slot_chain);
  assign chz_tok_accept = ctx_tok_valid && chz_tok_ready;
  assign chz_tok_issue = chz_slot_chain && chz_tok_hold_valid_q;
  assign chz_tok_type = chz_tok_hold_q[TOK_TYPE_LSB+:TOK_TYPE_W];
  assign chz_tok_frame = chz_tok_hold_q[TOK_FRAME_LSB+:FRAME_W];
  assign chz_tok_ch = chz_tok_hold_q[TOK_CH_LSB+:CH_W];
  assign chz_tok_read = chz_tok_issue && (chz_tok_type == TOK_DATA);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chz_tok_hold_valid_q <= 1'b0;
    else if (chz_tok_accept) chz_tok_hold_valid_q <= 1'b1;
    else if (chz_tok_issue) chz_tok_hold_valid_q <= 1'b0;
  end

  always @(posedge clk) begin
    if (chz_tok_accept) chz_tok_hold_q <= ctx_tok;
  end

  // Share the ring port by slot
  assign chz_ring_en = chz_wr_now || chz_acq_gnt || chz_tok_read;
  assign chz_ring_addr = chz_slot_write ? {chz_wr_slot_q, chz_wr_ch_q} :
      chz_slot_chain ? {chz_tok_frame[RING_AW-1:0], chz_tok_ch} :
      {acq_ring_frame[RING_AW-1:0], acq_ring_ch[CH_W-1:0]};

  plk_ram_sp #(
      .WIDTH(CPLX_W),
      .DEPTH(RING_DEPTH * NUM_CH)
  ) u_ring (
      .clk(clk),
      .en(chz_ring_en),
      .we(chz_wr_now),
      .addr(chz_ring_addr),
      .wdata(chz_wr_data_q),
      .rdata(chz_ring_rdata)
  );

  // Frame tags
  plk_ram_1r1w #(
      .WIDTH(TAG_W),
      .DEPTH(RING_DEPTH)
  ) u_tag (
      .clk  (clk),
      .wen  (chz_wr_last),
      .waddr(chz_wr_slot_q),
      .wdata(chz_wr_tag_q),
      .ren  (ctx_tag_rd_valid),
      .raddr(ctx_tag_rd_slot),
      .rdata(chz_tag_rdata)
  );

  // Until the ring has filled once, frames before frame 0 are not in it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chz_ring_full_q <= 1'b0;
    else if (chz_frame_any && (chz_frame_newest == RING_SPAN)) chz_ring_full_q <= 1'b1;
  end

  assign chz_ring_limit = chz_ring_full_q ? RING_SPAN : chz_frame_newest;

  // Keep the frame age seen at the access for the ring check
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chz_acq_valid_s1  <= 1'b0;
      chz_acq_valid_s2  <= 1'b0;
      chz_tok_valid_s1  <= 1'b0;
      chz_tok_valid_s2  <= 1'b0;
      chz_lost_valid_s2 <= 1'b0;
      chz_tag_valid_s1  <= 1'b0;
      chz_tag_valid_s2  <= 1'b0;
    end else begin
      chz_acq_valid_s1  <= chz_acq_gnt;
      chz_acq_valid_s2  <= chz_acq_valid_s1;
      chz_tok_valid_s1  <= chz_tok_issue;
      chz_tok_valid_s2  <= chz_tok_valid_s1 && !chz_tok_lost;
      chz_lost_valid_s2 <= chz_tok_valid_s1 && chz_tok_lost;
      chz_tag_valid_s1  <= ctx_tag_rd_valid;
      chz_tag_valid_s2  <= chz_tag_valid_s1;
    end
  end

  always @(posedge clk) begin
    chz_acq_age_s1 <= chz_frame_newest - acq_ring_frame;
    chz_acq_limit_s1 <= chz_ring_limit;
    chz_acq_any_s1 <= chz_frame_any;
    chz_tok_age_s1 <= chz_frame_newest - chz_tok_frame;
    chz_tok_limit_s1 <= chz_ring_limit;
    chz_tok_any_s1 <= chz_frame_any;
    chz_tok_data_s1 <= (chz_tok_type == TOK_DATA);
    chz_tok_s1 <= chz_tok_hold_q;
  end

  // Check the ring window and return the sample
  assign chz_acq_in_ring = chz_acq_any_s1 && (chz_acq_age_s1 <= chz_acq_limit_s1);
  assign chz_tok_in_ring = chz_tok_any_s1 && (chz_tok_age_s1 <= chz_tok_limit_s1);
  assign chz_tok_lost = chz_tok_data_s1 && !chz_tok_in_ring;

  always @(*) begin
    chz_tok_filled = chz_tok_s1;
    if (chz_tok_data_s1) chz_tok_filled[TOK_ARG_LSB+ARG_SMP_LSB+:CPLX_W] = chz_ring_rdata;
  end

  always @(posedge clk) begin
    chz_acq_lost_s2 <= !chz_acq_in_ring;
    chz_acq_data_s2 <= chz_acq_in_ring ? chz_ring_rdata : {CPLX_W{1'b0}};
    chz_tok_s2 <= chz_tok_filled;
    chz_tag_s2 <= chz_tag_rdata;
  end

  assign chz_acq_ring_gnt = chz_acq_gnt;
  assign chz_acq_ring_rvalid = chz_acq_valid_s2;
  assign chz_acq_ring_rdata = chz_acq_data_s2;
  assign chz_acq_ring_lost = chz_acq_valid_s2 && chz_acq_lost_s2;

  assign chz_tok_valid = chz_tok_valid_s2;
  assign chz_tok = chz_tok_s2;
  assign chz_lost_valid = chz_lost_valid_s2;
  assign chz_lost_id = chz_tok_s2[TOK_ID_LSB+:ID_W];
  assign chz_lost_frame = chz_tok_s2[TOK_FRAME_LSB+:FRAME_W];

  assign chz_tag_rvalid = chz_tag_valid_s2;
  assign chz_tag_ts = chz_tag_s2[TS_W-1:0];
  assign chz_tag_swap_cnt = chz_tag_s2[TS_W+:SWAPC_W];
  assign chz_tag_ovr_cnt = chz_tag_s2[TS_W+SWAPC_W+:OVRC_W];

endmodule
