// Carrier phase interpolation and readout

module plk_cpi (
    clk,
    rst_n,
    pil_tok_valid,
    pil_tok,
    cpi_tok_valid,
    cpi_tok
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

  // Buffer geometry
  localparam BUF_AW = $clog2(SYMBUF_DEPTH);
  localparam BANK_ROWS = SYMBUF_DEPTH / 2;
  localparam BANK_DEPTH = NUM_CTX * BANK_ROWS;
  localparam BANK_AW = $clog2(BANK_DEPTH);
  localparam PHS_W = 7;
  localparam ENTRY_W = CPLX_W + PHS_W;
  localparam LEN_W = 10;

  // Internal argument fields from plk_pil
  localparam A_KIND_LSB = 33;
  localparam A_PHS_LSB = 35;
  localparam A_NU_LSB = 51;
  localparam A_CURV_LSB = 75;
  localparam A_MSUM_LSB = 95;
  localparam A_ESUM_LSB = 119;
  localparam NU_W = 24;
  localparam CURV_W = 20;
  localparam MSUM_W = 24;
  localparam ESUM_W = 29;

  // Internal argument fields towards plk_llr
  localparam O_RC_W = 18;
  localparam O_MSUM_LSB = 33;
  localparam O_ESUM_LSB = 57;
  localparam O_PL16_BIT = 86;

  // Segment descriptor
  localparam DESC_W = 16 + NU_W + CURV_W + MSUM_W + ESUM_W + 1 + LEN_W + FRAME_W + CHN_W;

  // CORDIC stages
  localparam ROT_LAT = 17;

  input clk;
  input rst_n;

  input pil_tok_valid;
  input [TOK_W-1:0] pil_tok;

  output reg cpi_tok_valid;
  output reg [TOK_W-1:0] cpi_tok;

  // ---------------------------------------------------------------------
  // Input stage
  // ---------------------------------------------------------------------

  reg i1_valid;
  reg [TOK_W-1:0] i1_tok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) i1_valid <= 1'b0;
    else i1_valid <= pil_tok_valid;
  end

  always @(posedge clk) begin
    i1_tok <= pil_tok;
  end

  // Decode the context of a START ahead of the pilot-length flags
  wire [CTX_W-1:0] pil_ctx = pil_tok[TOK_ID_LSB+:CTX_W];
  wire pil_start = pil_tok_valid && (pil_tok[TOK_TYPE_LSB+:TOK_TYPE_W] == TOK_START);
  reg [NUM_CTX-1:0] i1_start_hot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) i1_start_hot <= {NUM_CTX{1'b0}};
    else i1_start_hot <= pil_start ? ({{(NUM_CTX - 1) {1'b0}}, 1'b1} << pil_ctx) : {NUM_CTX{1'b0}};
  end

  wire [TOK_TYPE_W-1:0] i1_type = i1_tok[TOK_TYPE_LSB+:TOK_TYPE_W];
  wire [CTX_W-1:0] i1_ctx = i1_tok[TOK_ID_LSB+:CTX_W];
  wire [TOK_ARG_W-1:0] i1_arg = i1_tok[TOK_ARG_LSB+:TOK_ARG_W];
  wire [1:0] i1_kind = i1_arg[A_KIND_LSB+:2];
  wire i1_start = i1_valid && (i1_type == TOK_START);
  wire i1_close = i1_valid && (i1_type == TOK_CLOSE);
  wire i1_data = i1_valid && (i1_type == TOK_DATA);
  wire i1_sym = i1_data && (i1_kind == 2'd1);
  wire i1_seg = i1_data && (i1_kind == 2'd2);

  // Per-context pointers and flags
  reg [BUF_AW-1:0] wr_ptr[0:NUM_CTX-1];
  reg [LEN_W-1:0] seg_len[0:NUM_CTX-1];
  reg [BUF_AW-1:0] rd_ptr[0:NUM_CTX-1];
  reg [LEN_W-1:0] rd_idx[0:NUM_CTX-1];
  reg [LEN_W-1:0] rd_rem[0:NUM_CTX-1];
  reg [NUM_CTX-1:0] pl16;
  reg [NUM_CTX-1:0] close_held;

  wire [BUF_AW-1:0] i1_wr_ptr = wr_ptr[i1_ctx];
  wire [LEN_W-1:0] i1_len = seg_len[i1_ctx];
  wire i1_busy = (rd_rem[i1_ctx] != {LEN_W{1'b0}});
  wire i1_hold = i1_close && i1_busy;
  wire i1_pass = i1_start || (i1_close && !i1_busy);

  // Start of the segment being closed, modulo the buffer depth
  /* verilator lint_off UNUSEDSIGNAL */
  // A segment is shorter than the buffer, so its length fits the pointer width
  wire [LEN_W+BUF_AW-1:0] i1_len_wide = {{BUF_AW{1'b0}}, i1_len};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BUF_AW:0] i1_back = {1'b0, i1_wr_ptr} - i1_len_wide[BUF_AW:0];
  wire [BUF_AW-1:0] i1_seg_start = i1_back[BUF_AW] ? i1_back[BUF_AW-1:0] + SYMBUF_DEPTH[BUF_AW-1:0] : i1_back[BUF_AW-1:0];
  wire [BUF_AW-1:0] i1_wr_next = (i1_wr_ptr == SYMBUF_DEPTH[BUF_AW-1:0] - 1'b1) ? {BUF_AW{1'b0}} : i1_wr_ptr + 1'b1;

  // Symbol buffer, even and odd pointers in separate banks
  wire [BANK_AW-1:0] i1_bank_addr = i1_ctx * BANK_ROWS[BANK_AW-1:0] + {{(BANK_AW - BUF_AW + 1) {1'b0}}, i1_wr_ptr[BUF_AW-1:1]};
  // Round the shadow phase to PHS_W bits, modulo one turn
  wire [PHS_W-1:0] i1_phs_keep = i1_arg[A_PHS_LSB+16-PHS_W+:PHS_W] + {{(PHS_W - 1) {1'b0}}, i1_arg[A_PHS_LSB+15-PHS_W]};
  wire [ENTRY_W-1:0] i1_entry = {i1_phs_keep, i1_arg[ARG_SMP_LSB+:CPLX_W]};
  wire buf_rd;
  wire buf_rd_bank;
  wire [BANK_AW-1:0] buf_raddr;
  wire [ENTRY_W-1:0] buf_rdata;
  wire buf_urgent;

  plk_cpi_buf #(
      .WIDTH(ENTRY_W),
      .DEPTH(BANK_DEPTH)
  ) u_buf (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_valid    (i1_sym),
      .wr_bank     (i1_wr_ptr[0]),
      .wr_addr     (i1_bank_addr),
      .wr_data     (i1_entry),
      .rd_valid    (buf_rd),
      .rd_bank     (buf_rd_bank),
      .rd_addr     (buf_raddr),
      .rd_data     (buf_rdata),
      .queue_urgent(buf_urgent)
  );

  // Segment descriptors
  wire [DESC_W-1:0] i1_desc = {
    i1_tok[TOK_CH_LSB+:CHN_W],
    i1_tok[TOK_FRAME_LSB+:FRAME_W],
    i1_len,
    pl16[i1_ctx],
    i1_arg[A_ESUM_LSB+:ESUM_W],
    i1_arg[A_MSUM_LSB+:MSUM_W],
    i1_arg[A_CURV_LSB+:CURV_W],
    i1_arg[A_NU_LSB+:NU_W],
    i1_arg[A_PHS_LSB+:16]
  };
  wire desc_rd;
  wire [CTX_W-1:0] desc_raddr;
  wire [DESC_W-1:0] desc_rdata;

  // Register the descriptor write, because the flag mux sits in front of it.
  // The first read of the segment comes two cycles after the close at the
  // earliest, so it still sees the new row.
  reg desc_wen_q;
  reg [CTX_W-1:0] desc_waddr_q;
  reg [DESC_W-1:0] desc_wdata_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) desc_wen_q <= 1'b0;
    else desc_wen_q <= i1_seg;
  end

  always @(posedge clk) begin
    desc_waddr_q <= i1_ctx;
    desc_wdata_q <= i1_desc;
  end

  plk_ram_1r1w #(
      .WIDTH(DESC_W),
      .DEPTH(NUM_CTX)
  ) u_desc (
      .clk  (clk),
      .wen  (desc_wen_q),
      .waddr(desc_waddr_q),
      .wdata(desc_wdata_q),
      .ren  (desc_rd),
      .raddr(desc_raddr),
      .rdata(desc_rdata)
  );

  // Held close tokens
  wire close_rd;
  wire [CTX_W-1:0] close_raddr;
  wire [TOK_W-1:0] close_rdata;

  plk_ram_1r1w #(
      .WIDTH(TOK_W),
      .DEPTH(NUM_CTX)
  ) u_close (
      .clk  (clk),
      .wen  (i1_hold),
      .waddr(i1_ctx),
      .wdata(i1_tok),
      .ren  (close_rd),
      .raddr(close_raddr),
      .rdata(close_rdata)
  );

  // ---------------------------------------------------------------------
  // Grant stage
  // ---------------------------------------------------------------------

  reg [CTX_W-1:0] rr_last;
  reg [NUM_CTX-1:0] req;
  reg [NUM_CTX-1:0] close_ready;
  integer c;

  always @(*) begin
    for (c = 0; c < NUM_CTX; c = c + 1) begin
      req[c] = (rd_rem[c] != {LEN_W{1'b0}});
      close_ready[c] = close_held[c] && (rd_rem[c] == {LEN_W{1'b0}});
    end
  end

  // Round-robin pick, starting after the context served last
  wire [CTX_W-1:0] rr_base = rr_last + 1'b1;
  wire [2*NUM_CTX-1:0] req_twice = {req, req};
  wire [NUM_CTX-1:0] req_rot = req_twice[{1'b0, rr_base}+:NUM_CTX];
  reg rr_found;
  reg [CTX_W-1:0] rr_index;
  always @(*) begin
    rr_found = 1'b0;
    rr_index = {CTX_W{1'b0}};
    for (c = NUM_CTX - 1; c >= 0; c = c - 1) begin
      if (req_rot[c]) begin
        rr_found = 1'b1;
        rr_index = c[CTX_W-1:0];
      end
    end
  end
  wire [CTX_W-1:0] rr_pick = rr_base + rr_index;

  // Lowest held close that is ready, as a one-hot vector and its index
  wire [NUM_CTX-1:0] close_hot = close_ready & (~close_ready + 1'b1);
  wire close_found = |close_ready;
  reg [CTX_W-1:0] close_pick;
  always @(*) begin
    close_pick = {CTX_W{1'b0}};
    for (c = 0; c < NUM_CTX; c = c + 1) begin
      close_pick = close_pick | (close_hot[c] ? c[CTX_W-1:0] : {CTX_W{1'b0}});
    end
  end

  // Grant a close first, and a symbol only while the write queue is short
  wire g_close = !i1_pass && close_found;
  wire g_sym = !i1_pass && !close_found && rr_found && !buf_urgent;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rr_last <= {CTX_W{1'b0}};
    else if (g_sym) rr_last <= rr_pick;
  end

  // Update the per-context state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_held <= {NUM_CTX{1'b0}};
      for (c = 0; c < NUM_CTX; c = c + 1) begin
        wr_ptr[c]  <= {BUF_AW{1'b0}};
        seg_len[c] <= {LEN_W{1'b0}};
        rd_ptr[c]  <= {BUF_AW{1'b0}};
        rd_idx[c]  <= {LEN_W{1'b0}};
        rd_rem[c]  <= {LEN_W{1'b0}};
      end
    end else begin
      if (g_sym) begin
        rd_rem[rr_pick] <= rd_rem[rr_pick] - 1'b1;
        rd_idx[rr_pick] <= rd_idx[rr_pick] + 1'b1;
        rd_ptr[rr_pick] <= (rd_ptr[rr_pick] == SYMBUF_DEPTH[BUF_AW-1:0] - 1'b1) ? {BUF_AW{1'b0}} : rd_ptr[rr_pick] + 1'b1;
      end
      if (g_close) close_held <= close_held & ~close_hot;
      if (i1_sym) begin
        wr_ptr[i1_ctx]  <= i1_wr_next;
        seg_len[i1_ctx] <= i1_len + 1'b1;
      end
      if (i1_seg) begin
        seg_len[i1_ctx] <= {LEN_W{1'b0}};
        rd_ptr[i1_ctx]  <= i1_seg_start;
        rd_idx[i1_ctx]  <= {LEN_W{1'b0}};
        rd_rem[i1_ctx]  <= i1_len;
      end
      if (i1_hold) close_held[i1_ctx] <= 1'b1;
      if (i1_start) begin
        wr_ptr[i1_ctx] <= {BUF_AW{1'b0}};
        seg_len[i1_ctx] <= {LEN_W{1'b0}};
        rd_rem[i1_ctx] <= {LEN_W{1'b0}};
        close_held[i1_ctx] <= 1'b0;
      end
    end
  end

  // Take the pilot length of a START
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pl16 <= {NUM_CTX{1'b0}};
    else begin
      for (c = 0; c < NUM_CTX; c = c + 1) begin
        if (i1_start_hot[c]) pl16[c] <= i1_arg[ARG_CFG_LSB+CFG_PLEN_BIT];
      end
    end
  end

  // ---------------------------------------------------------------------
  // Read stage
  // ---------------------------------------------------------------------

  localparam SLOT_NONE = 2'd0;
  localparam SLOT_PASS = 2'd1;
  localparam SLOT_CLOSE = 2'd2;
  localparam SLOT_SYM = 2'd3;

  reg [1:0] g1_slot;
  reg [CTX_W-1:0] g1_ctx;
  reg [LEN_W-1:0] g1_idx;
  reg [BUF_AW-1:0] g1_ptr;
  reg [TOK_W-1:0] g1_tok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) g1_slot <= SLOT_NONE;
    else if (i1_pass) g1_slot <= SLOT_PASS;
    else if (g_close) g1_slot <= SLOT_CLOSE;
    else if (g_sym) g1_slot <= SLOT_SYM;
    else g1_slot <= SLOT_NONE;
  end

  always @(posedge clk) begin
    g1_ctx <= g_close ? close_pick : rr_pick;
    g1_idx <= rd_idx[rr_pick];
    g1_ptr <= rd_ptr[rr_pick];
    g1_tok <= i1_tok;
  end

  // Bank and row of the symbol
  assign buf_rd = (g1_slot == SLOT_SYM);
  assign buf_rd_bank = g1_ptr[0];
  assign buf_raddr = g1_ctx * BANK_ROWS[BANK_AW-1:0] + {{(BANK_AW - BUF_AW + 1) {1'b0}}, g1_ptr[BUF_AW-1:1]};

  // Wait out the bank input registers
  reg [1:0] g2_slot;
  reg [CTX_W-1:0] g2_ctx;
  reg [LEN_W-1:0] g2_idx;
  reg [TOK_W-1:0] g2_tok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) g2_slot <= SLOT_NONE;
    else g2_slot <= g1_slot;
  end

  always @(posedge clk) begin
    g2_ctx <= g1_ctx;
    g2_idx <= g1_idx;
    g2_tok <= g1_tok;
  end

  assign desc_rd = (g2_slot == SLOT_SYM);
  assign desc_raddr = g2_ctx;
  assign close_rd = (g2_slot == SLOT_CLOSE);
  assign close_raddr = g2_ctx;

  reg [1:0] r0_slot;
  reg [CTX_W-1:0] r0_ctx;
  reg [LEN_W-1:0] r0_idx;
  reg [TOK_W-1:0] r0_pass_tok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) r0_slot <= SLOT_NONE;
    else r0_slot <= g2_slot;
  end

  always @(posedge clk) begin
    r0_ctx <= g2_ctx;
    r0_idx <= g2_idx;
    r0_pass_tok <= g2_tok;
  end

  // ---------------------------------------------------------------------
  // Phase of the symbol
  // ---------------------------------------------------------------------

  wire [15:0] d_psi;
  wire signed [NU_W-1:0] d_nu;
  wire signed [CURV_W-1:0] d_curv;
  wire [MSUM_W-1:0] d_msum;
  wire [ESUM_W-1:0] d_esum;
  wire d_pl16;
  wire [LEN_W-1:0] d_len;
  wire [FRAME_W-1:0] d_frame;
  wire [CHN_W-1:0] d_ch;

  assign {d_ch, d_frame, d_len, d_pl16, d_esum, d_msum, d_curv, d_nu, d_psi} = desc_rdata;

  wire [11:0] r0_pl = d_pl16 ? 12'd16 : 12'd8;
  wire signed [11:0] r0_x2 = r0_pl + 12'd1 + {1'b0, r0_idx, 1'b0};
  wire [12:0] r0_delta2 = {2'b00, d_len, 1'b0} + {r0_pl, 1'b0};
  wire signed [12:0] r0_x2m = {1'b0, r0_x2} - r0_delta2;

  wire signed [35:0] lin_p;
  wire signed [31:0] curv_p;
  wire signed [44:0] quad_p;

  plk_pil_mul #(
      .AW(NU_W),
      .BW(12)
  ) u_mul_lin (
      .clk(clk),
      .a  (d_nu),
      .b  (r0_x2),
      .p  (lin_p)
  );

  plk_pil_mul #(
      .AW(CURV_W),
      .BW(12)
  ) u_mul_curv (
      .clk(clk),
      .a  (d_curv),
      .b  (r0_x2),
      .p  (curv_p)
  );

  // Carry the second factor to the second product
  reg signed [12:0] r1_x2m;
  reg signed [12:0] r2_x2m;
  always @(posedge clk) begin
    r1_x2m <= r0_x2m;
    r2_x2m <= r1_x2m;
  end

  plk_pil_mul #(
      .AW(32),
      .BW(13)
  ) u_mul_quad (
      .clk(clk),
      .a  (curv_p),
      .b  (r2_x2m),
      .p  (quad_p)
  );

  // Side band from r0 to the CORDIC input at r5
  reg [1:0] r_slot[1:5];
  reg [TOK_W-1:0] r_tok[1:5];
  reg [ENTRY_W-1:0] r_entry[1:5];
  reg [15:0] r_psi[1:4];
  reg [15:0] r3_lin;
  reg [15:0] r4_lin;
  integer s;

  // Build the output token of a symbol
  reg [TOK_ARG_W-1:0] r0_sym_arg;
  reg [TOK_W-1:0] r0_tok;
  always @(*) begin
    r0_sym_arg = {TOK_ARG_W{1'b0}};
    r0_sym_arg[ARG_PRESENT_BIT] = 1'b1;
    r0_sym_arg[O_MSUM_LSB+:MSUM_W] = d_msum;
    r0_sym_arg[O_ESUM_LSB+:ESUM_W] = d_esum;
    r0_sym_arg[O_PL16_BIT] = d_pl16;
    r0_tok = {TOK_W{1'b0}};
    case (r0_slot)
      SLOT_PASS:  r0_tok = r0_pass_tok;
      SLOT_CLOSE: r0_tok = close_rdata;
      default: begin
        r0_tok[TOK_TYPE_LSB+:TOK_TYPE_W] = TOK_DATA;
        r0_tok[TOK_ID_LSB+:ID_W] = {{(ID_W - CTX_W) {1'b0}}, r0_ctx};
        r0_tok[TOK_CH_LSB+:CHN_W] = d_ch;
        r0_tok[TOK_FRAME_LSB+:FRAME_W] = d_frame;
        r0_tok[TOK_ARG_LSB+:TOK_ARG_W] = r0_sym_arg;
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 1; s <= 5; s = s + 1) r_slot[s] <= SLOT_NONE;
    end else begin
      r_slot[1] <= r0_slot;
      for (s = 2; s <= 5; s = s + 1) r_slot[s] <= r_slot[s-1];
    end
  end

  // Correction angle, phases taken modulo one turn
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [35:0] r2_lin_rnd = (lin_p + 36'sd256) >>> 9;
  wire signed [44:0] r4_quad_rnd = (quad_p + 45'sd131072) >>> 18;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    r_tok[1]   <= r0_tok;
    r_entry[1] <= buf_rdata;
    r_psi[1]   <= d_psi;
    for (s = 2; s <= 4; s = s + 1) r_psi[s] <= r_psi[s-1];
    for (s = 2; s <= 5; s = s + 1) begin
      r_tok[s]   <= r_tok[s-1];
      r_entry[s] <= r_entry[s-1];
    end
    r3_lin <= r2_lin_rnd[15:0];
    r4_lin <= r3_lin;
  end

  wire [15:0] r4_phs = {r_entry[4][CPLX_W+:PHS_W], {(16 - PHS_W) {1'b0}}};
  wire [15:0] r4_gamma = r_psi[4] + r4_lin + r4_quad_rnd[15:0] - r4_phs;

  reg  [15:0] r5_angle;
  always @(posedge clk) begin
    r5_angle <= 16'd0 - r4_gamma;
  end

  wire [O_RC_W-1:0] rot_x;

  plk_cpi_rot u_rot (
      .clk  (clk),
      .x_in (r_entry[5][0+:SMP_W]),
      .y_in (r_entry[5][SMP_W+:SMP_W]),
      .angle(r5_angle),
      .x_out(rot_x)
  );

  // Carry the token past the CORDIC
  reg [1:0] c_slot[1:ROT_LAT];
  reg [TOK_W-1:0] c_tok[1:ROT_LAT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 1; s <= ROT_LAT; s = s + 1) c_slot[s] <= SLOT_NONE;
    end else begin
      c_slot[1] <= r_slot[5];
      for (s = 2; s <= ROT_LAT; s = s + 1) c_slot[s] <= c_slot[s-1];
    end
  end

  always @(posedge clk) begin
    c_tok[1] <= r_tok[5];
    for (s = 2; s <= ROT_LAT; s = s + 1) c_tok[s] <= c_tok[s-1];
  end

  // Insert the corrected symbol and register the output
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cpi_tok_valid <= 1'b0;
    else cpi_tok_valid <= (c_slot[ROT_LAT] != SLOT_NONE);
  end

  always @(posedge clk) begin
    cpi_tok <= c_tok[ROT_LAT];
    if (c_slot[ROT_LAT] == SLOT_SYM) cpi_tok[TOK_ARG_LSB+:O_RC_W] <= rot_x;
  end

endmodule
