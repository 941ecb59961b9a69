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
  logic        line_valid  [LATENCY];
  logic [ 5:0] line_id     [LATENCY];
  logic        line_strobe [LATENCY];
  logic [15:0] line_index  [LATENCY];
  logic [31:0] line_frame  [LATENCY];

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

  // Follow each context's grid from its START token
  int unsigned pilot_len[NUM_CTX];
  int unsigned spacing[NUM_CTX];
  int unsigned data_left[NUM_CTX];
  int unsigned expected_index[NUM_CTX];
  int unsigned blocks[NUM_CTX];
  longint unsigned blocks_on_grid;
  longint unsigned blocks_off_grid;

  logic completes;
  logic on_grid;
  assign completes = line_valid[LATENCY-1] && line_id[LATENCY-1] == pil_upd_id;
  assign on_grid = completes && line_strobe[LATENCY-1] &&
      32'(line_index[LATENCY-1]) == expected_index[pil_upd_id] &&
      line_frame[LATENCY-1] + LAMBDA == pil_upd_frame;

  always_ff @(posedge clk or negedge rst_n) begin
    int unsigned length;
    if (!rst_n) begin
      blocks_on_grid  <= 0;
      blocks_off_grid <= 0;
      for (int i = 0; i < NUM_CTX; i++) blocks[i] <= 0;
    end else begin
      if (tim_tok_valid && tim_tok[1:0] == 2'd1) begin
        pilot_len[tim_tok[7:2]] <= tim_tok[ARG+3] ? 16 : 8;
        spacing[tim_tok[7:2]] <= 32'(tim_tok[ARG+8+:10]);
        data_left[tim_tok[7:2]] <= 32'(tim_tok[ARG+20+:12]);
        expected_index[tim_tok[7:2]] <= SYNC_STROBE + 32 + (tim_tok[ARG+3] ? 16 : 8) - 1;
        blocks[tim_tok[7:2]] <= 0;
      end
      if (pil_upd_valid) begin
        length = data_left[pil_upd_id] < spacing[pil_upd_id] ? data_left[pil_upd_id] :
            spacing[pil_upd_id];
        data_left[pil_upd_id] <= data_left[pil_upd_id] - length;
        expected_index[pil_upd_id] <= expected_index[pil_upd_id] + length + pilot_len[pil_upd_id];
        blocks[pil_upd_id] <= blocks[pil_upd_id] + 1;
        if (on_grid) blocks_on_grid <= blocks_on_grid + 1;
        else blocks_off_grid <= blocks_off_grid + 1;
      end
    end
  end

  // Every pilot block is completed by the strobe of its last symbol, counted from sync-word symbol 0 on strobe 8
  a_block_on_grid :
  assert property (@(posedge clk) disable iff (!rst_n) pil_upd_valid |-> on_grid)
  else
    $error(
        "plk_pil: block %0d of context %0d completed by strobe %0d of frame %0h, expected strobe %0d",
        blocks[pil_upd_id],
        pil_upd_id,
        line_index[LATENCY-1],
        line_frame[LATENCY-1],
        expected_index[pil_upd_id]
    );

  // A segment leaves only with the update of its closing block
  a_segment_with_update :
  assert property (@(posedge clk) disable iff (!rst_n)
      pil_tok_valid && pil_tok[1:0] == 2'd2 && pil_tok[ARG+33+:2] == 2'd2 |->
      pil_upd_valid && pil_upd_id == pil_tok[7:2])
  else $error("plk_pil: segment of context %0d left without its block update", pil_tok[7:2]);

  c_block_on_grid :
  cover property (@(posedge clk) disable iff (!rst_n) pil_upd_valid && on_grid && blocks[pil_upd_id] > 1);

  final
    $display(
        "plk_grid_chk: %0d pilot blocks on the grid, %0d off the grid", blocks_on_grid, blocks_off_grid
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
