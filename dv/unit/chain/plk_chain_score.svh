// Stage outputs against the reference model

localparam int STAGE_ROT = 0;
localparam int STAGE_MF = 1;
localparam int STAGE_TIM = 2;
localparam int STAGE_PIL = 3;
localparam int STAGE_CPI = 4;
localparam int STAGE_LLR = 5;

// Expected tokens, by context id after plk_pil
logic [TOK_W-1:0] exp_rot[$];
logic [TOK_W-1:0] exp_mf[$];
logic [TOK_W-1:0] exp_tim[$];
logic [TOK_W-1:0] exp_pil[$];
logic [TOK_W-1:0] exp_cpi[64][$];
logic [TOK_W-1:0] exp_llr[64][$];
int model_upd_seen;
int model_end_seen;

longint cycle = 0;

function automatic logic [TOK_W-1:0] make_tok(int kind, int id, int unsigned frame,
                                              logic [159:0] arg);
  return {arg, frame, 5'(id % NUM_CH), 6'(id), 2'(kind)};
endfunction

// Run a token through the model from plk_pil on
task automatic model_push_pil(logic [TOK_W-1:0] tok);
  bit [TOK_W-1:0] out;
  if (plk_stage_push_tok(STAGE_PIL, tok) < 0)
    $fatal(1, "reference model refused a token: %s", plk_model_error());
  for (int stage = STAGE_PIL; stage <= STAGE_LLR; stage++) begin
    for (int i = 0; i < plk_stage_out_count(stage); i++) begin
      void'(plk_stage_out_tok(stage, i, out));
      case (stage)
        STAGE_PIL: exp_pil.push_back(out);
        STAGE_CPI: exp_cpi[int'(out[7:2])].push_back(out);
        default: exp_llr[int'(out[7:2])].push_back(out);
      endcase
      if (stage < STAGE_LLR && plk_stage_push_tok(stage + 1, out) < 0)
        $fatal(1, "reference model refused a token: %s", plk_model_error());
    end
    plk_stage_out_clear(stage);
  end
endtask

// Compare one output token with the head of its queue
function automatic void compare(string stage, logic [TOK_W-1:0] seen, bit have,
                                logic [TOK_W-1:0] want);
  if (!have) begin
    mismatches++;
    if (mismatches <= 12)
      $display("  %s: token with nothing expected, type %0d id %0d frame %0d", stage,
               seen[1:0], seen[7:2], seen[44:13]);
    return;
  end
  if (seen !== want) begin
    mismatches++;
    if (mismatches <= 12) begin
      $display("  %s mismatch at cycle %0d: type %0d id %0d frame %0d (seen type %0d id %0d frame %0d)",
               stage, cycle, want[1:0], want[7:2], want[44:13], seen[1:0], seen[7:2],
               seen[44:13]);
      $display("    expected arg %h", want[204:45]);
      $display("    seen     arg %h", seen[204:45]);
    end
  end
endfunction

// Compare the rotator, filter and timing outputs
task automatic compare_front();
  bit have;
  logic [TOK_W-1:0] want;
  if (rot_tok_valid) begin
    have = exp_rot.size() > 0;
    want = have ? exp_rot.pop_front() : '0;
    compare("rot", rot_tok, have, want);
  end
  if (mf_tok_valid) begin
    have = exp_mf.size() > 0;
    want = have ? exp_mf.pop_front() : '0;
    compare("mf", mf_tok, have, want);
  end
  if (tim_tok_valid) begin
    have = exp_tim.size() > 0;
    want = have ? exp_tim.pop_front() : '0;
    compare("tim", tim_tok, have, want);
  end
endtask

// Compare the pilot, interpolator and soft-bit outputs
task automatic compare_back();
  int id;
  bit have;
  logic [TOK_W-1:0] want;
  if (pil_tok_valid) begin
    have = exp_pil.size() > 0;
    want = have ? exp_pil.pop_front() : '0;
    compare("pil", pil_tok, have, want);
  end
  if (cpi_tok_valid) begin
    id = int'(cpi_tok[7:2]);
    have = exp_cpi[id].size() > 0;
    want = have ? exp_cpi[id].pop_front() : '0;
    compare("cpi", cpi_tok, have, want);
  end
  if (llr_tok_valid) begin
    id = int'(llr_tok[7:2]);
    have = exp_llr[id].size() > 0;
    want = have ? exp_llr[id].pop_front() : '0;
    compare("llr", llr_tok, have, want);
  end
endtask

// Check the update on the pil_upd port against the model
function automatic void check_update();
  int id, mfreq, mrate;
  int unsigned mframe;
  if (model_upd_seen >= plk_upd_count()) begin
    mismatches++;
    $display("  update for id %0d frame %0d with nothing expected", pil_upd_id, pil_upd_frame);
    return;
  end
  void'(plk_upd_get(model_upd_seen, id, mframe, mfreq, mrate));
  model_upd_seen++;
  if (id != int'(pil_upd_id) || mframe != pil_upd_frame || mfreq != int'(pil_upd_freq) ||
      mrate != int'(pil_upd_rate)) begin
    mismatches++;
    if (mismatches <= 12)
      $display("  update mismatch: expected id %0d frame %0d freq %h rate %h, seen id %0d frame %0d freq %h rate %h",
               id, mframe, mfreq, mrate, pil_upd_id, pil_upd_frame, pil_upd_freq, pil_upd_rate);
  end
endfunction

// Check the end report on the pil_end port against the model
function automatic void check_end();
  int id, mcode;
  int unsigned mframe;
  if (model_end_seen >= plk_end_count()) begin
    mismatches++;
    $display("  end report for id %0d with nothing expected", pil_end_id);
    return;
  end
  void'(plk_end_get(model_end_seen, id, mframe, mcode));
  model_end_seen++;
  if (id != int'(pil_end_id) || mframe != pil_end_frame || mcode != int'(pil_end_code)) begin
    mismatches++;
    if (mismatches <= 12)
      $display("  end mismatch: expected id %0d frame %0d code %0d, seen id %0d frame %0d code %0d",
               id, mframe, mcode, pil_end_id, pil_end_frame, pil_end_code);
  end
endfunction

// Expected tokens not yet seen
function automatic int left_over();
  int left;
  left = exp_rot.size() + exp_mf.size() + exp_tim.size() + exp_pil.size();
  for (int i = 0; i < 64; i++) left += exp_cpi[i].size() + exp_llr[i].size();
  return left;
endfunction
