// Record unit induction invariants

// Included inside the scope that holds the plk_out instance u_out, with inv_open
// and inv_closed marking the contexts between START and CLOSE and between CLOSE
// and free.

  // Leave the invariants out of the bounded check, where they only slow the solver.
`ifndef PLK_FV_BOUNDED
`ifdef SYNTHESIS
  `define PLK_FV_CROW u_out.u_crow.g_flops
`else
  `define PLK_FV_CROW u_out.u_crow
`endif

  localparam ASM_IDLE = 2'd0;
  localparam ASM_HCAP = 2'd1;
  localparam ASM_HDR = 2'd2;
  localparam ASM_PAY = 2'd3;
  localparam WORDS_W = PAY_W + 1;
  localparam SEQ_MAX = 2 * NUM_CTX + 4;
  localparam BUF_ENTRY_W = 64 + 8 + 1 + CTX_W;
  localparam WORD_AW = (PAY_WORDS > 1) ? $clog2(PAY_WORDS) : 1;

  function automatic [WORDS_W-1:0] record_words;
    input [PAY_W-1:0] count;
    begin
      record_words = HDR_WORDS[WORDS_W-1:0] + {4'd0, count[PAY_W-1:3]} +
          {{(WORDS_W - 1) {1'b0}}, |count[2:0]};
    end
  endfunction

  function automatic [7:0] record_keep;
    input [PAY_W-1:0] count;
    begin
      record_keep = (count[2:0] == 3'd0) ? 8'hFF : ~(8'hFF << count[2:0]);
    end
  endfunction

  wire s1_close = u_out.out_tok_valid_s1 && u_out.out_tok_type_s1 == TOK_CLOSE;
  wire s1_start = u_out.out_tok_valid_s1 && u_out.out_tok_type_s1 == TOK_START;
  wire [1:0] asm_state = u_out.out_asm_state_q;
  wire rd_pend = u_out.out_rd_pend_q;
  wire rd_last = u_out.out_rd_last_q;

  reg seq_ok;
  reg buffer_ok;
  reg asm_ok;
  reg count_ok;
  reg owner_ok;
  reg [CTX_W-1:0] seq_id[0:SEQ_MAX-1];
  reg [PAY_W:0] seq_count[0:SEQ_MAX-1];
  reg seq_known[0:SEQ_MAX-1];
  integer seq_len;
  integer k;
  integer slot;
  integer record;
  reg [WORDS_W-1:0] word;
  reg [BUF_ENTRY_W-1:0] entry;
  reg [CTX_W-1:0] head_id_k;
  reg [PAY_W-1:0] head_count_k;
  reg [WORDS_W-1:0] issued;
  reg [PAY_W-1:0] next_count;
  reg in_queue;

  always @(*) begin
    // List the outstanding records as plk_out holds them, oldest first
    seq_len = 0;
    for (k = 0; k < SEQ_MAX; k = k + 1) begin
      seq_id[k] = {CTX_W{1'b0}};
      seq_count[k] = {(PAY_W + 1) {1'b0}};
      seq_known[k] = 1'b0;
    end
    for (k = 0; k < 4; k = k + 1) begin
      entry = u_out.out_buf_q[(u_out.out_buf_rd_q+k)%4];
      if (k < u_out.out_buf_cnt_q && entry[72]) begin
        seq_id[seq_len] = entry[73+:CTX_W];
        seq_len = seq_len + 1;
      end
    end
    if (rd_pend && rd_last) begin
      seq_id[seq_len] = u_out.out_asm_id_q;
      seq_len = seq_len + 1;
    end
    if (asm_state != ASM_IDLE) begin
      seq_id[seq_len] = u_out.out_asm_id_q;
      seq_len = seq_len + 1;
    end
    for (k = 0; k < NUM_CTX; k = k + 1) begin
      if (k < u_out.out_queue_cnt_q) begin
        slot = (u_out.out_queue_rd_q + k) % NUM_CTX;
        seq_id[seq_len] = u_out.out_queue_q[slot];
        seq_count[seq_len] = {1'b0, `PLK_FV_CROW.mem[u_out.out_queue_q[slot]][PAY_W-1:0]};
        seq_known[seq_len] = 1'b1;
        seq_len = seq_len + 1;
      end
    end
    if (u_out.out_push_s3) begin
      seq_id[seq_len] = u_out.out_push_id_s3;
      seq_count[seq_len] = {1'b0, `PLK_FV_CROW.mem[u_out.out_push_id_s3][PAY_W-1:0]};
      seq_known[seq_len] = 1'b1;
      seq_len = seq_len + 1;
    end
    if (u_out.out_crow_wr_s2) begin
      seq_id[seq_len] = u_out.out_row_waddr_s2;
      seq_count[seq_len] = {1'b0, u_out.out_crow_wdata_s2[PAY_W-1:0]};
      seq_known[seq_len] = 1'b1;
      seq_len = seq_len + 1;
    end
    if (s1_close) begin
      seq_id[seq_len] = u_out.out_tok_id_s1;
      seq_count[seq_len] = {1'b0, u_out.out_count_q[u_out.out_tok_id_s1]};
      seq_known[seq_len] = 1'b1;
      seq_len = seq_len + 1;
    end

    // Match it against the checker's queue
    seq_ok = (seq_len == u_out.u_out_props.queue_cnt_q) &&
        (u_out.u_out_props.queue_cnt_q <= NUM_CTX) &&
        (u_out.out_queue_cnt_q <= NUM_CTX) &&
        (u_out.out_queue_wr_q - u_out.out_queue_rd_q == u_out.out_queue_cnt_q[CTX_W-1:0]) &&
        (u_out.u_out_props.queue_wr_q - u_out.u_out_props.queue_rd_q ==
         u_out.u_out_props.queue_cnt_q[CTX_W-1:0]);
    for (k = 0; k < SEQ_MAX; k = k + 1) begin
      if (k < seq_len) begin
        slot = (u_out.u_out_props.queue_rd_q + k) % NUM_CTX;
        if (u_out.u_out_props.queue_id_q[slot] != seq_id[k]) seq_ok = 1'b0;
        if (seq_known[k] && {1'b0, u_out.u_out_props.queue_count_q[slot]} != seq_count[k]) begin
          seq_ok = 1'b0;
        end
        if (u_out.u_out_props.queue_count_q[slot] > MAX_PAYLOAD) seq_ok = 1'b0;
      end
    end

    // Walk the buffer with the checker's word position
    buffer_ok = (u_out.out_buf_cnt_q + rd_pend <= 4) &&
        (u_out.out_buf_wr_q - u_out.out_buf_rd_q == u_out.out_buf_cnt_q[1:0]);
    word = u_out.u_out_props.word_q;
    record = 0;
    for (k = 0; k < 4; k = k + 1) begin
      entry = u_out.out_buf_q[(u_out.out_buf_rd_q+k)%4];
      slot = (u_out.u_out_props.queue_rd_q + record) % NUM_CTX;
      head_id_k = u_out.u_out_props.queue_id_q[slot];
      head_count_k = u_out.u_out_props.queue_count_q[slot];
      if (k < u_out.out_buf_cnt_q) begin
        if (entry[72] != (word == record_words(head_count_k) - 1'b1)) buffer_ok = 1'b0;
        if (word >= record_words(head_count_k)) buffer_ok = 1'b0;
        if (entry[73+:CTX_W] != head_id_k) buffer_ok = 1'b0;
`ifndef PLK_FV_CONTROL_ONLY
        if (entry[64+:8] != (entry[72] ? record_keep(head_count_k) : 8'hFF)) buffer_ok = 1'b0;
        if (word == 0 && (entry[HDR0_CTX_LSB+:8] != {{(8 - CTX_W) {1'b0}}, head_id_k} ||
            entry[HDR0_COUNT_LSB+:16] != {{(16 - PAY_W) {1'b0}}, head_count_k})) begin
          buffer_ok = 1'b0;
        end
`endif
        if (entry[72]) begin
          record = record + 1;
          word   = {WORDS_W{1'b0}};
        end else begin
          word = word + 1'b1;
        end
      end
    end

    // The record in assembly continues where the buffer ends
    slot = (u_out.u_out_props.queue_rd_q + record) % NUM_CTX;
    head_id_k = u_out.u_out_props.queue_id_q[slot];
    head_count_k = u_out.u_out_props.queue_count_q[slot];
    case (asm_state)
      ASM_HCAP: issued = {WORDS_W{1'b0}};
      ASM_HDR: issued = {{(WORDS_W - 2) {1'b0}}, u_out.out_hdr_idx_q};
      default:
      issued = HDR_WORDS[WORDS_W-1:0] + {{(WORDS_W - WORD_AW - 1) {1'b0}}, u_out.out_word_idx_q};
    endcase
    asm_ok = !(rd_last && !rd_pend) && !(rd_pend && rd_last && asm_state != ASM_IDLE) &&
        !(rd_pend && !rd_last && asm_state != ASM_PAY);
    if (rd_pend && rd_last) begin
      if (u_out.out_asm_id_q != head_id_k || word != record_words(head_count_k) - 1'b1) begin
        asm_ok = 1'b0;
      end
    end
    if (asm_state == ASM_IDLE && !(rd_pend && rd_last) && word != 0) asm_ok = 1'b0;
    if (asm_state != ASM_IDLE) begin
      if (u_out.out_asm_id_q != head_id_k) asm_ok = 1'b0;
      if (issued != word + rd_pend) asm_ok = 1'b0;
    end
    if (asm_state == ASM_HCAP && `PLK_FV_CROW.rdata_q[PAY_W-1:0] != head_count_k) asm_ok = 1'b0;
    if (asm_state == ASM_HDR || asm_state == ASM_PAY) begin
      if (u_out.out_word_num_q != record_words(head_count_k) - HDR_WORDS) asm_ok = 1'b0;
`ifndef PLK_FV_CONTROL_ONLY
      if (u_out.out_last_keep_q != record_keep(head_count_k)) asm_ok = 1'b0;
      if (u_out.out_hdr_word_q[0][HDR0_CTX_LSB+:8] != {{(8 - CTX_W) {1'b0}}, head_id_k}) begin
        asm_ok = 1'b0;
      end
      if (u_out.out_hdr_word_q[0][HDR0_COUNT_LSB+:16] != {{(16 - PAY_W) {1'b0}}, head_count_k}) begin
        asm_ok = 1'b0;
      end
`endif
    end
    if (asm_state == ASM_HDR && u_out.out_word_idx_q != 0) asm_ok = 1'b0;
    if (asm_state == ASM_PAY && (u_out.out_hdr_idx_q != 0 ||
        u_out.out_word_idx_q >= u_out.out_word_num_q)) begin
      asm_ok = 1'b0;
    end

    // Every open context counts its LLRs alike in both
    count_ok = 1'b1;
    owner_ok = 1'b1;
    for (k = 0; k < NUM_CTX; k = k + 1) begin
      next_count = u_out.out_count_q[k];
      if (u_out.out_tok_valid_s1 && u_out.out_tok_id_s1 == k) begin
        if (s1_start) next_count = {PAY_W{1'b0}};
        else if (u_out.out_append_s1) next_count = next_count + 1'b1;
      end
      if (inv_open[k] && (u_out.u_out_props.count_q[k] != next_count ||
          next_count > MAX_PAYLOAD)) begin
        count_ok = 1'b0;
      end
      if (inv_open[k] && inv_closed[k]) owner_ok = 1'b0;
      in_queue = u_out.u_out_props.beat_last_q && u_out.u_out_props.beat_id_q == k;
      for (record = 0; record < NUM_CTX; record = record + 1) begin
        slot = (u_out.u_out_props.queue_rd_q + record) % NUM_CTX;
        if (record < u_out.u_out_props.queue_cnt_q && u_out.u_out_props.queue_id_q[slot] == k) begin
          if (in_queue) owner_ok = 1'b0;
          in_queue = 1'b1;
        end
      end
      if (inv_closed[k] != in_queue) owner_ok = 1'b0;
    end
  end

  a_inv_sequence :
  assert property (@(posedge clk) disable iff (!rst_n) seq_ok);

  a_inv_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_ok);

  a_inv_assembly :
  assert property (@(posedge clk) disable iff (!rst_n) asm_ok);

  a_inv_counts :
  assert property (@(posedge clk) disable iff (!rst_n) count_ok);

  a_inv_owner :
  assert property (@(posedge clk) disable iff (!rst_n) owner_ok);

  `undef PLK_FV_CROW
`endif
