// Context rows and CLOSE token builder

module plk_ctx_row (
    clk,
    rst_n,
    ctx_start_load,
    ctx_stg_id_q,
    ctx_stg_tsync_q,
    ctx_stg_ahead_q,
    ctx_stg_swap_frame_q,
    ctx_stg_swap_hit_q,
    ctx_stg_swap_cnt_q,
    ctx_stg_ovr_frame_q,
    ctx_stg_ovr_hit_q,
    ctx_stg_ovr_cnt_q,
    ctx_data_load,
    ctx_close_begin,
    ctx_close_load,
    ctx_iss_id_q,
    ctx_iss_ch_q,
    ctx_iss_next_q,
    ctx_iss_end_q,
    ctx_iss_lost_q,
    ctx_iss_reason_q,
    ctx_iss_cause_q,
    chz_swap_frame,
    chz_swap_frame_valid,
    chz_ovr_frame,
    chz_ovr_frame_valid,
    ctx_tag_rd_valid,
    ctx_tag_rd_frame,
    chz_tag_rvalid,
    chz_tag_ts,
    chz_tag_swap_cnt,
    chz_tag_ovr_cnt,
    ctx_cl_busy,
    ctx_cl_ready,
    ctx_cl_tok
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

  // Per-context row in RAM: t_sync, timestamp, swap and overrun tracking
  localparam TRACK_W = FRAME_W + 1 + 8 + 1 + FRAME_W + 1;
  localparam ROW_W = FRAME_W + TS_W + 1 + 2 * TRACK_W;

  input clk;
  input rst_n;

  input ctx_start_load;
  input [CTX_W-1:0] ctx_stg_id_q;
  input [FRAME_W-1:0] ctx_stg_tsync_q;
  input ctx_stg_ahead_q;
  input [FRAME_W-1:0] ctx_stg_swap_frame_q;
  input ctx_stg_swap_hit_q;
  input [SWAPC_W-1:0] ctx_stg_swap_cnt_q;
  input [FRAME_W-1:0] ctx_stg_ovr_frame_q;
  input ctx_stg_ovr_hit_q;
  input [OVRC_W-1:0] ctx_stg_ovr_cnt_q;

  input ctx_data_load;
  input ctx_close_begin;
  input ctx_close_load;
  input [CTX_W-1:0] ctx_iss_id_q;
  input [CHN_W-1:0] ctx_iss_ch_q;
  input [FRAME_W-1:0] ctx_iss_next_q;
  input [FRAME_W-1:0] ctx_iss_end_q;
  input ctx_iss_lost_q;
  input [1:0] ctx_iss_reason_q;
  input [1:0] ctx_iss_cause_q;

  input [FRAME_W-1:0] chz_swap_frame;
  input chz_swap_frame_valid;
  input [FRAME_W-1:0] chz_ovr_frame;
  input chz_ovr_frame_valid;

  output ctx_tag_rd_valid;
  output [FRAME_W-1:0] ctx_tag_rd_frame;
  input chz_tag_rvalid;
  input [TS_W-1:0] chz_tag_ts;
  input [SWAPC_W-1:0] chz_tag_swap_cnt;
  input [OVRC_W-1:0] chz_tag_ovr_cnt;

  output ctx_cl_busy;
  output ctx_cl_ready;
  output [TOK_W-1:0] ctx_cl_tok;

  integer i;

  reg ctx_cl_busy_q;
  reg ctx_cl_ready_q;

  // Wrap-safe frame compares
  function automatic after_frame;
    input [FRAME_W-1:0] a;
    input [FRAME_W-1:0] b;
    reg [FRAME_W-1:0] diff;
    begin
      diff = a - b;
      after_frame = !diff[FRAME_W-1] && (diff != 0);
    end
  endfunction

  function automatic not_after_frame;
    input [FRAME_W-1:0] a;
    input [FRAME_W-1:0] b;
    reg [FRAME_W-1:0] diff;
    begin
      diff = b - a;
      not_after_frame = !diff[FRAME_W-1];
    end
  endfunction

  reg ctx_row_rd_q;
  reg [CTX_W-1:0] ctx_row_raddr_q;
  wire [ROW_W-1:0] ctx_row_rdata;
  reg ctx_row_wr_q;
  reg [CTX_W-1:0] ctx_row_waddr_q;
  reg [ROW_W-1:0] ctx_row_wdata_q;

  plk_ram_1r1w #(
      .WIDTH(ROW_W),
      .DEPTH(NUM_CTX)
  ) u_rows (
      .clk  (clk),
      .wen  (ctx_row_wr_q),
      .waddr(ctx_row_waddr_q),
      .wdata(ctx_row_wdata_q),
      .ren  (ctx_row_rd_q),
      .raddr(ctx_row_raddr_q),
      .rdata(ctx_row_rdata)
  );

  // Row fields
  wire [FRAME_W-1:0] row_tsync;
  wire [TS_W-1:0] row_ts;
  wire row_ts_got;
  wire [TRACK_W-1:0] row_swap;
  wire [TRACK_W-1:0] row_ovr;

  assign {row_tsync, row_ts, row_ts_got, row_swap, row_ovr} = ctx_row_rdata;

  // Tracking field: hit at allocation, reference count, first differing frame
  function automatic [TRACK_W-1:0] track_init;
    input [FRAME_W-1:0] alloc_frame;
    input alloc_hit;
    input ref_known;
    input [7:0] ref_cnt;
    begin
      track_init = {alloc_frame, alloc_hit, ref_cnt, ref_known, {FRAME_W{1'b0}}, 1'b0};
    end
  endfunction

  function automatic [TRACK_W-1:0] track_update;
    input [TRACK_W-1:0] track;
    input [7:0] cnt;
    input [FRAME_W-1:0] frame;
    reg [FRAME_W-1:0] alloc_frame;
    reg alloc_hit;
    reg [7:0] ref_cnt;
    reg ref_known;
    reg [FRAME_W-1:0] diff_frame;
    reg diff_hit;
    begin
      {alloc_frame, alloc_hit, ref_cnt, ref_known, diff_frame, diff_hit} = track;
      if (!ref_known) begin
        ref_cnt   = cnt;
        ref_known = 1'b1;
      end else if (!diff_hit && (cnt != ref_cnt)) begin
        diff_frame = frame;
        diff_hit   = 1'b1;
      end
      track_update = {alloc_frame, alloc_hit, ref_cnt, ref_known, diff_frame, diff_hit};
    end
  endfunction

  // Tag reads follow each DATA token by TAG_RD_LAT cycles
  reg ctx_tag_rd_q;
  reg [FRAME_W-1:0] ctx_tag_frame_q;
  reg [CTX_W-1:0] ctx_tag_id_q;
  reg [FRAME_W-1:0] ctx_tag_frame_p[0:TAG_RD_LAT-1];
  reg [CTX_W-1:0] ctx_tag_id_p[0:TAG_RD_LAT-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ctx_tag_rd_q <= 1'b0;
    else ctx_tag_rd_q <= ctx_data_load;
  end

  always @(posedge clk) begin
    if (ctx_data_load) begin
      ctx_tag_frame_q <= ctx_iss_next_q;
      ctx_tag_id_q <= ctx_iss_id_q;
    end
    ctx_tag_frame_p[0] <= ctx_tag_frame_q;
    ctx_tag_id_p[0] <= ctx_tag_id_q;
    for (i = 1; i < TAG_RD_LAT; i = i + 1) begin
      ctx_tag_frame_p[i] <= ctx_tag_frame_p[i-1];
      ctx_tag_id_p[i] <= ctx_tag_id_p[i-1];
    end
  end

  assign ctx_tag_rd_valid = ctx_tag_rd_q;
  assign ctx_tag_rd_frame = ctx_tag_frame_q;

  wire [FRAME_W-1:0] ctx_tag_frame = ctx_tag_frame_p[TAG_RD_LAT-1];
  wire [CTX_W-1:0] ctx_tag_id = ctx_tag_id_p[TAG_RD_LAT-1];
  wire ctx_tag_is_tsync = (ctx_tag_frame == row_tsync);

  // Row reads for tag updates and closes, writes for starts and tag updates.
  // Tokens load only in round phase 0, so a START write (phase 1) never meets
  // a tag write-back (phase 0), and a context's row is never updated twice
  // within its 32-cycle revisit time.
  reg ctx_cl_prep_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_row_rd_q <= 1'b0;
      ctx_row_wr_q <= 1'b0;
    end else begin
      ctx_row_rd_q <= ctx_data_load | ctx_close_begin;
      ctx_row_wr_q <= ctx_start_load | chz_tag_rvalid;
    end
  end

  always @(posedge clk) begin
    if (ctx_data_load || ctx_close_begin) ctx_row_raddr_q <= ctx_iss_id_q;
    if (ctx_start_load) begin
      ctx_row_waddr_q <= ctx_stg_id_q;
      ctx_row_wdata_q <= {
        ctx_stg_tsync_q,
        {TS_W{1'b0}},
        1'b0,
        track_init(ctx_stg_swap_frame_q, ctx_stg_swap_hit_q, ctx_stg_ahead_q, ctx_stg_swap_cnt_q),
        track_init(ctx_stg_ovr_frame_q, ctx_stg_ovr_hit_q, ctx_stg_ahead_q, ctx_stg_ovr_cnt_q)
      };
    end else if (chz_tag_rvalid) begin
      ctx_row_waddr_q <= ctx_tag_id;
      ctx_row_wdata_q <= {
        row_tsync,
        ctx_tag_is_tsync ? chz_tag_ts : row_ts,
        row_ts_got | ctx_tag_is_tsync,
        track_update(row_swap, chz_tag_swap_cnt, ctx_tag_frame),
        track_update(row_ovr, chz_tag_ovr_cnt, ctx_tag_frame)
      };
    end
  end

  // Close engine
  reg [1:0] ctx_cl_step_q;
  reg [CTX_W-1:0] ctx_cl_id_q;
  reg [CHN_W-1:0] ctx_cl_ch_q;
  reg [FRAME_W-1:0] ctx_cl_end_q;
  reg [FRAME_W-1:0] ctx_cl_last_q;
  reg ctx_cl_lost_q;
  reg [1:0] ctx_cl_reason_q;
  reg [1:0] ctx_cl_cause_q;

  // Compare results
  reg ctx_cl_ts_ok_q;
  reg [TS_W-1:0] ctx_cl_ts_q;
  reg ctx_cl_swap_ok_q;
  reg ctx_cl_ovr_ok_q;
  reg [FRAME_W-1:0] ctx_cl_swap_rel_q;
  reg [FRAME_W-1:0] ctx_cl_ovr_rel_q;
  reg ctx_cl_swap_now_q;
  reg ctx_cl_ovr_now_q;
  reg ctx_cl_crossed_q;
  reg ctx_cl_overrun_q;
  reg ctx_cl_ts_valid_q;

  // Tracking field against the end frame. The tag slot of a lost frame already
  // holds a newer frame, so a count change seen there is ignored.
  function automatic track_hit;
    input [TRACK_W-1:0] track;
    input [FRAME_W-1:0] end_frame;
    input [FRAME_W-1:0] lost_frame;
    input lost;
    reg [FRAME_W-1:0] alloc_frame;
    reg alloc_hit;
    reg [FRAME_W-1:0] diff_frame;
    reg diff_hit;
    begin
      alloc_frame = track[TRACK_W-1-:FRAME_W];
      alloc_hit = track[TRACK_W-1-FRAME_W];
      diff_frame = track[FRAME_W:1];
      diff_hit = track[0];
      track_hit = (alloc_hit && not_after_frame(alloc_frame, end_frame)) ||
          (diff_hit && not_after_frame(diff_frame, end_frame) &&
           !(lost && (diff_frame == lost_frame)));
    end
  endfunction

  wire [FRAME_W-1:0] ctx_cl_swap_since = chz_swap_frame - row_tsync;
  wire [FRAME_W-1:0] ctx_cl_ovr_since = chz_ovr_frame - row_tsync;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_cl_busy_q  <= 1'b0;
      ctx_cl_prep_q  <= 1'b0;
      ctx_cl_step_q  <= 2'd0;
      ctx_cl_ready_q <= 1'b0;
    end else begin
      if (ctx_close_begin) begin
        ctx_cl_busy_q <= 1'b1;
        ctx_cl_prep_q <= 1'b1;
        ctx_cl_step_q <= 2'd0;
      end else if (ctx_cl_prep_q) begin
        ctx_cl_step_q <= ctx_cl_step_q + 1'b1;
        if (ctx_cl_step_q == 2'd2) begin
          ctx_cl_prep_q  <= 1'b0;
          ctx_cl_ready_q <= 1'b1;
        end
      end
      if (ctx_close_load) begin
        ctx_cl_ready_q <= 1'b0;
        ctx_cl_busy_q  <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (ctx_close_begin) begin
      ctx_cl_id_q <= ctx_iss_id_q;
      ctx_cl_ch_q <= ctx_iss_ch_q;
      ctx_cl_end_q <= ctx_iss_end_q;
      ctx_cl_last_q <= ctx_iss_next_q - 1'b1;
      ctx_cl_lost_q <= ctx_iss_lost_q;
      ctx_cl_reason_q <= ctx_iss_reason_q;
      ctx_cl_cause_q <= ctx_iss_cause_q;
    end

    // Row data arrives in step 1
    if (ctx_cl_prep_q && ctx_cl_step_q == 2'd1) begin
      ctx_cl_ts_ok_q <= row_ts_got && not_after_frame(
          row_tsync, ctx_cl_end_q
      ) && !(ctx_cl_lost_q && (row_tsync == ctx_cl_last_q));
      ctx_cl_ts_q <= row_ts;
      ctx_cl_swap_ok_q <= track_hit(row_swap, ctx_cl_end_q, ctx_cl_last_q, ctx_cl_lost_q);
      ctx_cl_ovr_ok_q <= track_hit(row_ovr, ctx_cl_end_q, ctx_cl_last_q, ctx_cl_lost_q);
      ctx_cl_swap_rel_q <= ctx_cl_swap_since;
      ctx_cl_ovr_rel_q <= ctx_cl_ovr_since;
      ctx_cl_swap_now_q <= chz_swap_frame_valid && not_after_frame(chz_swap_frame, ctx_cl_end_q);
      ctx_cl_ovr_now_q <= chz_ovr_frame_valid && not_after_frame(chz_ovr_frame, ctx_cl_end_q);
    end

    // Latest frames at close lie after the preamble start when since + preamble > 0
    if (ctx_cl_prep_q && ctx_cl_step_q == 2'd2) begin
      ctx_cl_crossed_q <= ctx_cl_swap_ok_q || (ctx_cl_swap_now_q && after_frame(
          ctx_cl_swap_rel_q + PREAMBLE_FRAMES[FRAME_W-1:0], {FRAME_W{1'b0}}
      ));
      ctx_cl_overrun_q <= ctx_cl_ovr_ok_q || (ctx_cl_ovr_now_q && after_frame(
          ctx_cl_ovr_rel_q + PREAMBLE_FRAMES[FRAME_W-1:0], {FRAME_W{1'b0}}
      ));
      ctx_cl_ts_valid_q <= ctx_cl_ts_ok_q;
    end
  end

  wire [STATUS_W-1:0] ctx_cl_status;

  assign ctx_cl_status[ST_REASON_LSB+:ST_REASON_W] = ctx_cl_reason_q;
  assign ctx_cl_status[ST_CAUSE_LSB+:ST_CAUSE_W] = ctx_cl_cause_q;
  assign ctx_cl_status[ST_CROSSED_BIT] = ctx_cl_crossed_q;
  assign ctx_cl_status[ST_OVERRUN_BIT] = ctx_cl_overrun_q;
  assign ctx_cl_status[ST_TS_VALID_BIT] = ctx_cl_ts_valid_q;
  assign ctx_cl_status[STATUS_W-1] = 1'b0;


  // CLOSE token
  assign ctx_cl_busy = ctx_cl_busy_q;
  assign ctx_cl_ready = ctx_cl_ready_q;
  assign ctx_cl_tok = {
    {(TOK_ARG_W - TS_W - STATUS_W) {1'b0}},
    ctx_cl_ts_valid_q ? ctx_cl_ts_q : {TS_W{1'b0}},
    ctx_cl_status,
    ctx_cl_end_q,
    ctx_cl_ch_q,
    {{(ID_W - CTX_W) {1'b0}}, ctx_cl_id_q},
    TOK_CLOSE
  };

endmodule
