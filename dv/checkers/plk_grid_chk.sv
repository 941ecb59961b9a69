// Pilot grid check at the pilot stage

module plk_grid_chk #(
    parameter int NUM_CTX = 64
) (
    input logic         clk,
    input logic         rst_n,
    input logic         tim_tok_valid,
    input logic [204:0] tim_tok,
    input logic         pil_tok_valid,
    input logic [204:0] pil_tok,
    input logic         pil_upd_valid,
    input logic [  5:0] pil_upd_id,
    input logic [ 31:0] pil_upd_frame
);

  localparam int LATENCY = 38;
  localparam int LAMBDA = 16;
  localparam int SYNC_STROBE = 8;
  localparam int ARG = 45;

  // Delay the input tokens to the cycle of the update they cause
  logic        line_valid [LATENCY];
  logic [ 5:0] line_id    [LATENCY];
  logic        line_strobe[LATENCY];
  logic [15:0] line_index [LATENCY];
  logic [31:0] line_frame [LATENCY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < LATENCY; i++) line_valid[i] <= 1'b0;
    end else begin
      line_valid[0]  <= tim_tok_valid && tim_tok[1:0] == 2'd2;
      line_id[0]     <= tim_tok[7:2];
      line_strobe[0] <= tim_tok[ARG+32];
      line_index[0]  <= tim_tok[ARG+33+:16];
      line_frame[0]  <= tim_tok[44:13];
      for (int i = 1; i < LATENCY; i++) begin
        line_valid[i]  <= line_valid[i-1];
        line_id[i]     <= line_id[i-1];
        line_strobe[i] <= line_strobe[i-1];
        line_index[i]  <= line_index[i-1];
        line_frame[i]  <= line_frame[i-1];
      end
    end
  end

  // Follow each context's grid from its START token, anchored on the sync word that plk_pil found
  localparam int SYNC_FIRST = 31;
  localparam int SYNC_LAST = 63;

  int unsigned pilot_len[NUM_CTX];
  int unsigned spacing[NUM_CTX];
  int unsigned data_left[NUM_CTX];
  int unsigned segment_len[NUM_CTX];
  int unsigned expected_index[NUM_CTX];
  int unsigned blocks[NUM_CTX];
  int unsigned data_seen[NUM_CTX];
  longint unsigned blocks_on_grid;
  longint unsigned blocks_off_grid;
  int sync_early;
  int sync_late;

  logic [5:0] out_id;
  logic [15:0] index_now;
  logic completes;
  logic sync_in_window;
  logic on_grid;
  logic is_data;
  logic data_on_grid;
  assign out_id = pil_tok[7:2];
  assign index_now = line_index[LATENCY-1];
  assign completes = line_valid[LATENCY-1] && line_id[LATENCY-1] == pil_upd_id &&
      line_strobe[LATENCY-1] && line_frame[LATENCY-1] + LAMBDA == pil_upd_frame;
  assign sync_in_window = 32'(index_now) >= SYNC_FIRST + pilot_len[pil_upd_id] &&
      32'(index_now) <= SYNC_LAST + pilot_len[pil_upd_id];
  assign on_grid = completes &&
      (blocks[pil_upd_id] == 0 ? sync_in_window : 32'(index_now) == expected_index[pil_upd_id]);
  assign is_data = pil_tok_valid && pil_tok[1:0] == 2'd2 && pil_tok[ARG+33+:2] == 2'd1;
  assign data_on_grid = line_valid[LATENCY-1] && line_id[LATENCY-1] == out_id && blocks[out_id] > 0 &&
      32'(index_now) + segment_len[out_id] + pilot_len[out_id] > expected_index[out_id] &&
      32'(index_now) + pilot_len[out_id] <= expected_index[out_id];

  always_ff @(posedge clk or negedge rst_n) begin
    int unsigned length, anchor;
    int offset;
    if (!rst_n) begin
      blocks_on_grid <= 0;
      blocks_off_grid <= 0;
      sync_early <= 0;
      sync_late <= 0;
      for (int i = 0; i < NUM_CTX; i++) blocks[i] <= 0;
    end else begin
      if (tim_tok_valid && tim_tok[1:0] == 2'd1) begin
        pilot_len[tim_tok[7:2]] <= tim_tok[ARG+3] ? 16 : 8;
        spacing[tim_tok[7:2]] <= 32'(tim_tok[ARG+8+:10]);
        data_left[tim_tok[7:2]] <= 32'(tim_tok[ARG+20+:12]);
        blocks[tim_tok[7:2]] <= 0;
        data_seen[tim_tok[7:2]] <= 0;
      end
      if (is_data) data_seen[out_id] <= data_seen[out_id] + 1;
      if (pil_upd_valid) begin
        length = data_left[pil_upd_id] < spacing[pil_upd_id] ? data_left[pil_upd_id] :
            spacing[pil_upd_id];
        anchor = blocks[pil_upd_id] == 0 ? 32'(index_now) : expected_index[pil_upd_id];
        offset = int'(index_now) - int'(pilot_len[pil_upd_id]) - SYNC_STROBE - 31;
        if (blocks[pil_upd_id] == 0 && offset < sync_early) sync_early <= offset;
        if (blocks[pil_upd_id] == 0 && offset > sync_late) sync_late <= offset;
        data_left[pil_upd_id] <= data_left[pil_upd_id] - length;
        segment_len[pil_upd_id] <= length;
        expected_index[pil_upd_id] <= anchor + length + pilot_len[pil_upd_id];
        blocks[pil_upd_id] <= blocks[pil_upd_id] + 1;
        data_seen[pil_upd_id] <= 0;
        if (on_grid) blocks_on_grid <= blocks_on_grid + 1;
        else blocks_off_grid <= blocks_off_grid + 1;
      end
    end
  end

  // Block 0 follows a sync hit inside the search window, and every later block is completed by the strobe of
  // its last symbol on the grid that the hit fixed
  a_block_on_grid :
  assert property (@(posedge clk) disable iff (!rst_n) pil_upd_valid |-> on_grid)
  else
    $error(
        "plk_pil: block %0d of context %0d completed by strobe %0d of frame %0h, expected strobe %0d",
        blocks[pil_upd_id],
        pil_upd_id,
        index_now,
        line_frame[LATENCY-1],
        blocks[pil_upd_id] == 0 ? SYNC_FIRST + pilot_len[pil_upd_id] : expected_index[pil_upd_id]
    );

  // Every data symbol sent to plk_cpi lies in the data of the segment being filled
  a_data_on_grid :
  assert property (@(posedge clk) disable iff (!rst_n) is_data |-> data_on_grid)
  else $error("plk_pil: data symbol of context %0d on strobe %0d off the grid", out_id, index_now);

  // A segment closes with exactly its data symbols
  a_segment_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      pil_tok_valid && pil_tok[1:0] == 2'd2 && pil_tok[ARG+33+:2] == 2'd2 |->
      data_seen[out_id] == segment_len[out_id])
  else
    $error(
        "plk_pil: segment of context %0d closed with %0d data symbols, expected %0d",
        out_id,
        data_seen[out_id],
        segment_len[out_id]
    );

  // A segment leaves only with the update of its closing block
  a_segment_with_update :
  assert property (@(posedge clk) disable iff (!rst_n)
      pil_tok_valid && pil_tok[1:0] == 2'd2 && pil_tok[ARG+33+:2] == 2'd2 |->
      pil_upd_valid && pil_upd_id == pil_tok[7:2])
  else $error("plk_pil: segment of context %0d left without its block update", pil_tok[7:2]);

  c_block_on_grid :
  cover property (@(posedge clk) disable iff (!rst_n) pil_upd_valid && on_grid && blocks[pil_upd_id] > 1);

  c_late_sync :
  cover property (@(posedge clk) disable iff (!rst_n)
      pil_upd_valid && blocks[pil_upd_id] == 0 && 32'(index_now) > SYNC_STROBE + 31 + pilot_len[pil_upd_id]);

  final
    $display(
        "plk_grid_chk: %0d pilot blocks on the grid, %0d off the grid, sync words found %0d to %0d symbols from t_sync",
        blocks_on_grid,
        blocks_off_grid,
        sync_early,
        sync_late
    );

endmodule

bind plk_pil plk_grid_chk #(
    .NUM_CTX(NUM_CTX)
) u_grid_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tim_tok_valid(tim_tok_valid),
    .tim_tok(tim_tok),
    .pil_tok_valid(pil_tok_valid),
    .pil_tok(pil_tok),
    .pil_upd_valid(pil_upd_valid),
    .pil_upd_id(pil_upd_id),
    .pil_upd_frame(pil_upd_frame)
);
