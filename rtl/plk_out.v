// Record assembly and output stream

module plk_out (
    clk,
    rst_n,
    llr_tok_valid,
    llr_tok,
    m_axis_tdata,
    m_axis_tkeep,
    m_axis_tlast,
    m_axis_tvalid,
    m_axis_tready,
    out_free_valid,
    out_free_id,
    out_rec_evt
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

  localparam WORD_AW = (PAY_WORDS > 1) ? $clog2(PAY_WORDS) : 1;
  localparam PAY_DEPTH = NUM_CTX * PAY_WORDS;
  localparam PAY_AW = CTX_W + WORD_AW;
  localparam PART_W = 7 * LLR_W;
  localparam SROW_W = CHN_W + EPOCH_W + FRAME_W + TFRAC_W + METRIC_W;
  localparam CROW_W = STATUS_W + TS_W + FREQ_W + RATE_W + SNR_W + PAY_W;
  localparam BUF_DEPTH = 4;
  localparam BUF_AW = 2;
  localparam BUF_W = 64 + 8 + 1 + CTX_W;

  // Assembly states
  localparam ASM_IDLE = 2'd0;
  localparam ASM_HCAP = 2'd1;
  localparam ASM_HDR = 2'd2;
  localparam ASM_PAY = 2'd3;

  input clk;
  input rst_n;

  input llr_tok_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Records do not need the frame field of a token
  input [TOK_W-1:0] llr_tok;
  /* verilator lint_on UNUSEDSIGNAL */

  output [63:0] m_axis_tdata;
  output [7:0] m_axis_tkeep;
  output m_axis_tlast;
  output m_axis_tvalid;
  input m_axis_tready;

  output out_free_valid;
  output [ID_W-1:0] out_free_id;
  output out_rec_evt;

  integer i;

  // Token capture
  reg out_tok_valid_s1;
  reg [TOK_TYPE_W-1:0] out_tok_type_s1;
  reg [CTX_W-1:0] out_tok_id_s1;
  reg [CHN_W-1:0] out_tok_ch_s1;
  reg [TOK_ARG_W-1:0] out_tok_arg_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_tok_valid_s1 <= 1'b0;
    end else begin
      out_tok_valid_s1 <= llr_tok_valid;
    end
  end

  always @(posedge clk) begin
    out_tok_type_s1 <= llr_tok[TOK_TYPE_LSB+:TOK_TYPE_W];
    out_tok_id_s1   <= llr_tok[TOK_ID_LSB+:CTX_W];
    out_tok_ch_s1   <= llr_tok[TOK_CH_LSB+:CHN_W];
    out_tok_arg_s1  <= llr_tok[TOK_ARG_LSB+:TOK_ARG_W];
  end

  // Decode
  wire out_start_s1 = out_tok_valid_s1 & (out_tok_type_s1 == TOK_START);
  wire out_close_s1 = out_tok_valid_s1 & (out_tok_type_s1 == TOK_CLOSE);
  wire out_llr_s1 = out_tok_valid_s1 & (out_tok_type_s1 == TOK_DATA) &
      out_tok_arg_s1[ARG_PRESENT_BIT];
  wire [LLR_W-1:0] out_llr_byte_s1 = out_tok_arg_s1[ARG_LLR_LSB+:LLR_W];

  // Per-context LLR count and partial word
  reg [PAY_W-1:0] out_count_q[0:NUM_CTX-1];
  reg [PART_W-1:0] out_part_q[0:NUM_CTX-1];

  wire [PAY_W-1:0] out_count_s1 = out_count_q[out_tok_id_s1];
  wire [PART_W-1:0] out_part_s1 = out_part_q[out_tok_id_s1];
  wire [2:0] out_byte_idx_s1 = out_count_s1[2:0];
  wire out_room_s1 = (out_count_s1 < MAX_PAYLOAD[PAY_W-1:0]);
  wire out_append_s1 = out_llr_s1 & out_room_s1;
  wire out_word_full_s1 = out_append_s1 & (out_byte_idx_s1 == 3'd7);
  wire out_flush_s1 = out_close_s1 & (out_byte_idx_s1 != 3'd0);

  // Insert the byte, clearing the upper bytes when a word starts
  reg [PART_W-1:0] out_part_next_s1;
  always @(*) begin
    if (out_byte_idx_s1 == 3'd0) out_part_next_s1 = {PART_W{1'b0}};
    else out_part_next_s1 = out_part_s1;
    for (i = 0; i < 7; i = i + 1) begin
      if (out_byte_idx_s1 == i[2:0]) out_part_next_s1[i*LLR_W+:LLR_W] = out_llr_byte_s1;
    end
  end

  always @(posedge clk) begin
    if (out_start_s1) out_count_q[out_tok_id_s1] <= {PAY_W{1'b0}};
    else if (out_append_s1) out_count_q[out_tok_id_s1] <= out_count_s1 + 1'b1;
    if (out_append_s1 && !out_word_full_s1) out_part_q[out_tok_id_s1] <= out_part_next_s1;
  end

  // Payload write request
  reg out_pay_wr_s2;
  reg [PAY_AW-1:0] out_pay_waddr_s2;
  reg [63:0] out_pay_wdata_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_pay_wr_s2 <= 1'b0;
    else out_pay_wr_s2 <= out_word_full_s1 | out_flush_s1;
  end

  always @(posedge clk) begin
    out_pay_waddr_s2 <= {out_tok_id_s1, out_count_s1[3+:WORD_AW]};
    if (out_word_full_s1) out_pay_wdata_s2 <= {out_llr_byte_s1, out_part_s1};
    else out_pay_wdata_s2 <= {{LLR_W{1'b0}}, out_part_s1};
  end

  // Header row writes
  reg out_srow_wr_s2;
  reg out_crow_wr_s2;
  reg [CTX_W-1:0] out_row_waddr_s2;
  reg [SROW_W-1:0] out_srow_wdata_s2;
  reg [CROW_W-1:0] out_crow_wdata_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_srow_wr_s2 <= 1'b0;
      out_crow_wr_s2 <= 1'b0;
    end else begin
      out_srow_wr_s2 <= out_start_s1;
      out_crow_wr_s2 <= out_close_s1;
    end
  end

  always @(posedge clk) begin
    out_row_waddr_s2 <= out_tok_id_s1;
    out_srow_wdata_s2 <= {
      out_tok_ch_s1,
      out_tok_arg_s1[ARG_EPOCH_LSB+:EPOCH_W],
      out_tok_arg_s1[ARG_TSYNC_LSB+:FRAME_W],
      out_tok_arg_s1[ARG_TFRAC_LSB+:TFRAC_W],
      out_tok_arg_s1[ARG_METRIC_LSB+:METRIC_W]
    };
    out_crow_wdata_s2 <= {
      out_tok_arg_s1[ARG_STATUS_LSB+:STATUS_W],
      out_tok_arg_s1[ARG_TS_LSB+:TS_W],
      out_tok_arg_s1[ARG_FEST_LSB+:FREQ_W],
      out_tok_arg_s1[ARG_REST_LSB+:RATE_W],
      out_tok_arg_s1[ARG_SNR_LSB+:SNR_W],
      out_count_s1
    };
  end

  // Queue the record one cycle after its header write lands
  reg out_push_s3;
  reg [CTX_W-1:0] out_push_id_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_push_s3 <= 1'b0;
    else out_push_s3 <= out_crow_wr_s2;
  end

  always @(posedge clk) begin
    out_push_id_s3 <= out_row_waddr_s2;
  end

  // Record queue
  reg [CTX_W-1:0] out_queue_q[0:NUM_CTX-1];
  reg [CTX_W-1:0] out_queue_wr_q;
  reg [CTX_W-1:0] out_queue_rd_q;
  reg [CTX_W:0] out_queue_cnt_q;
  wire out_queue_pop;

  always @(posedge clk) begin
    if (out_push_s3) out_queue_q[out_queue_wr_q] <= out_push_id_s3;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_queue_wr_q  <= {CTX_W{1'b0}};
      out_queue_rd_q  <= {CTX_W{1'b0}};
      out_queue_cnt_q <= {(CTX_W + 1) {1'b0}};
    end else begin
      if (out_push_s3) out_queue_wr_q <= out_queue_wr_q + 1'b1;
      if (out_queue_pop) out_queue_rd_q <= out_queue_rd_q + 1'b1;
      out_queue_cnt_q <= out_queue_cnt_q + {{CTX_W{1'b0}}, out_push_s3} -
          {{CTX_W{1'b0}}, out_queue_pop};
    end
  end

  // Header rows
  wire out_row_rd;
  wire [SROW_W-1:0] out_srow_rdata;
  wire [CROW_W-1:0] out_crow_rdata;

  plk_ram_1r1w #(
      .WIDTH(SROW_W),
      .DEPTH(NUM_CTX)
  ) u_srow (
      .clk  (clk),
      .wen  (out_srow_wr_s2),
      .waddr(out_row_waddr_s2),
      .wdata(out_srow_wdata_s2),
      .ren  (out_row_rd),
      .raddr(out_queue_q[out_queue_rd_q]),
      .rdata(out_srow_rdata)
  );

  plk_ram_1r1w #(
      .WIDTH(CROW_W),
      .DEPTH(NUM_CTX)
  ) u_crow (
      .clk  (clk),
      .wen  (out_crow_wr_s2),
      .waddr(out_row_waddr_s2),
      .wdata(out_crow_wdata_s2),
      .ren  (out_row_rd),
      .raddr(out_queue_q[out_queue_rd_q]),
      .rdata(out_crow_rdata)
  );

  // Payload store, LLR writes first
  wire out_pay_rd;
  wire [PAY_AW-1:0] out_pay_raddr;
  wire [63:0] out_pay_rdata;

  plk_ram_sp #(
      .WIDTH(64),
      .DEPTH(PAY_DEPTH)
  ) u_payload (
      .clk(clk),
      .en(out_pay_wr_s2 | out_pay_rd),
      .we(out_pay_wr_s2),
      .addr(out_pay_wr_s2 ? out_pay_waddr_s2 : out_pay_raddr),
      .wdata(out_pay_wdata_s2),
      .rdata(out_pay_rdata)
  );

  // Assembly state
  reg [1:0] out_asm_state_q;
  reg [CTX_W-1:0] out_asm_id_q;
  reg [1:0] out_hdr_idx_q;
  reg [WORD_AW:0] out_word_idx_q;
  reg [WORD_AW:0] out_word_num_q;
  reg [7:0] out_last_keep_q;
  reg [63:0] out_hdr_word_q[0:HDR_WORDS-1];

  // Output buffer occupancy and reads in flight
  reg [BUF_W-1:0] out_buf_q[0:BUF_DEPTH-1];
  reg [BUF_AW-1:0] out_buf_wr_q;
  reg [BUF_AW-1:0] out_buf_rd_q;
  reg [BUF_AW:0] out_buf_cnt_q;
  reg out_rd_pend_q;
  reg out_rd_last_q;

  wire out_buf_room = ({1'b0, out_buf_cnt_q} + {{BUF_AW{1'b0}}, out_rd_pend_q}) <
      BUF_DEPTH[BUF_AW+1:0];

  // Header fields of the queued record
  wire [CHN_W-1:0] out_h_ch;
  wire [EPOCH_W-1:0] out_h_epoch;
  wire [FRAME_W-1:0] out_h_tsync;
  wire [TFRAC_W-1:0] out_h_tfrac;
  wire [METRIC_W-1:0] out_h_metric;
  wire [STATUS_W-1:0] out_h_status;
  wire [TS_W-1:0] out_h_ts;
  wire [FREQ_W-1:0] out_h_freq;
  wire [RATE_W-1:0] out_h_rate;
  wire [SNR_W-1:0] out_h_snr;
  wire [PAY_W-1:0] out_h_count;

  assign {out_h_ch, out_h_epoch, out_h_tsync, out_h_tfrac, out_h_metric} = out_srow_rdata;
  assign {out_h_status, out_h_ts, out_h_freq, out_h_rate, out_h_snr, out_h_count} = out_crow_rdata;

  wire [WORD_AW:0] out_h_words = out_h_count[PAY_W-1:3] + {{WORD_AW{1'b0}}, |out_h_count[2:0]};

  // Start a record and read its header rows
  assign out_queue_pop = (out_asm_state_q == ASM_IDLE) & (out_queue_cnt_q != 0);
  assign out_row_rd = out_queue_pop;

  // Push header words straight into the buffer
  wire out_hdr_push = (out_asm_state_q == ASM_HDR) & out_buf_room;
  wire out_hdr_last = (out_hdr_idx_q == 2'd3) & (out_word_num_q == 0);

  // Read payload words in cycles without an LLR write
  assign out_pay_rd = (out_asm_state_q == ASM_PAY) & out_buf_room & !out_pay_wr_s2;
  assign out_pay_raddr = {out_asm_id_q, out_word_idx_q[WORD_AW-1:0]};
  wire out_pay_rd_last = (out_word_idx_q + 1'b1) == out_word_num_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_asm_state_q <= ASM_IDLE;
      out_hdr_idx_q   <= 2'd0;
      out_word_idx_q  <= {(WORD_AW + 1) {1'b0}};
      out_rd_pend_q   <= 1'b0;
      out_rd_last_q   <= 1'b0;
    end else begin
      out_rd_pend_q <= out_pay_rd;
      out_rd_last_q <= out_pay_rd & out_pay_rd_last;
      case (out_asm_state_q)
        ASM_IDLE: begin
          if (out_queue_pop) out_asm_state_q <= ASM_HCAP;
        end
        ASM_HCAP: begin
          out_hdr_idx_q   <= 2'd0;
          out_word_idx_q  <= {(WORD_AW + 1) {1'b0}};
          out_asm_state_q <= ASM_HDR;
        end
        ASM_HDR: begin
          if (out_hdr_push) begin
            out_hdr_idx_q <= out_hdr_idx_q + 1'b1;
            if (out_hdr_idx_q == 2'd3) begin
              out_asm_state_q <= (out_word_num_q == 0) ? ASM_IDLE : ASM_PAY;
            end
          end
        end
        default: begin
          if (out_pay_rd) begin
            out_word_idx_q <= out_word_idx_q + 1'b1;
            if (out_pay_rd_last) out_asm_state_q <= ASM_IDLE;
          end
        end
      endcase
    end
  end

  // Capture the header words of the record
  always @(posedge clk) begin
    if (out_queue_pop) out_asm_id_q <= out_queue_q[out_queue_rd_q];
    if (out_asm_state_q == ASM_HCAP) begin
      out_word_num_q <= out_h_words;
      out_last_keep_q <= (out_h_count[2:0] == 3'd0) ? 8'hFF : ~(8'hFF << out_h_count[2:0]);
      out_hdr_word_q[0] <= {
        out_h_snr,
        {(16 - PAY_W) {1'b0}},
        out_h_count,
        out_h_epoch,
        out_h_status,
        {(8 - CTX_W) {1'b0}},
        out_asm_id_q,
        {(8 - CHN_W) {1'b0}},
        out_h_ch
      };
      out_hdr_word_q[1] <= out_h_ts;
      out_hdr_word_q[2] <= {out_h_rate, out_h_freq};
      out_hdr_word_q[3] <= {out_h_metric, 8'd0, out_h_tfrac, out_h_tsync};
    end
  end

  // Buffer write, header word or returning payload word
  wire out_buf_push = out_hdr_push | out_rd_pend_q;
  wire [63:0] out_push_data = out_rd_pend_q ? out_pay_rdata : out_hdr_word_q[out_hdr_idx_q];
  wire out_push_last = out_rd_pend_q ? out_rd_last_q : out_hdr_last;
  wire [7:0] out_push_keep = (out_rd_pend_q & out_rd_last_q) ? out_last_keep_q : 8'hFF;
  wire out_buf_pop = m_axis_tvalid & m_axis_tready;

  always @(posedge clk) begin
    if (out_buf_push) begin
      out_buf_q[out_buf_wr_q] <= {out_asm_id_q, out_push_last, out_push_keep, out_push_data};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_buf_wr_q  <= {BUF_AW{1'b0}};
      out_buf_rd_q  <= {BUF_AW{1'b0}};
      out_buf_cnt_q <= {(BUF_AW + 1) {1'b0}};
    end else begin
      if (out_buf_push) out_buf_wr_q <= out_buf_wr_q + 1'b1;
      if (out_buf_pop) out_buf_rd_q <= out_buf_rd_q + 1'b1;
      out_buf_cnt_q <= out_buf_cnt_q + {{BUF_AW{1'b0}}, out_buf_push} -
          {{BUF_AW{1'b0}}, out_buf_pop};
    end
  end

  // Stream port
  wire [BUF_W-1:0] out_buf_head = out_buf_q[out_buf_rd_q];

  assign m_axis_tvalid = (out_buf_cnt_q != 0);
  assign m_axis_tdata  = out_buf_head[63:0];
  assign m_axis_tkeep  = out_buf_head[64+:8];
  assign m_axis_tlast  = out_buf_head[72];

  // Free the context after its last word
  reg out_free_q;
  reg [CTX_W-1:0] out_free_id_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_free_q <= 1'b0;
    else out_free_q <= out_buf_pop & m_axis_tlast;
  end

  always @(posedge clk) begin
    out_free_id_q <= out_buf_head[73+:CTX_W];
  end

  assign out_free_valid = out_free_q;
  assign out_free_id = {{(ID_W - CTX_W) {1'b0}}, out_free_id_q};
  assign out_rec_evt = out_free_q;

endmodule
