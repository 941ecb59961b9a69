// Record output proof harness

module plk_fv_out (
    clk,
    rst_n,
    any_valid,
    any_type,
    any_id,
    any_present,
    any_llr,
    any_ch,
    any_frame,
    any_ready
);

  parameter NUM_CH = 2;
  parameter NUM_CTX = 4;
  parameter ACQ_N = 16;
  parameter CHIRP_N = 4;
  parameter MAX_PILOT_SPACING = 128;
  parameter MAX_PAYLOAD = 16;

  /* verilator lint_off UNUSEDPARAM */
  `include "plk_params.vh"
  `include "plk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;
  input any_valid;
  input [TOK_TYPE_W-1:0] any_type;
  input [CTX_W-1:0] any_id;
  input any_present;
  input [LLR_W-1:0] any_llr;
  input [CHN_W-1:0] any_ch;
  input [FRAME_W-1:0] any_frame;
  input any_ready;

  wire out_free_valid;
  wire [ID_W-1:0] out_free_id;

  // Keep each id in the order START, DATA, CLOSE, free
  reg [NUM_CTX-1:0] open_q;
  reg [NUM_CTX-1:0] closed_q;
  wire legal = (any_type == TOK_START) ? !open_q[any_id] && !closed_q[any_id] :
      (any_type == TOK_NONE) ? 1'b0 : open_q[any_id];
  wire tok_valid = any_valid && legal;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q   <= {NUM_CTX{1'b0}};
      closed_q <= {NUM_CTX{1'b0}};
    end else begin
      if (tok_valid && any_type == TOK_START) open_q[any_id] <= 1'b1;
      if (tok_valid && any_type == TOK_CLOSE) begin
        open_q[any_id]   <= 1'b0;
        closed_q[any_id] <= 1'b1;
      end
      if (out_free_valid) closed_q[out_free_id[CTX_W-1:0]] <= 1'b0;
    end
  end

  // Carry one LLR byte and the present bit, other argument fields stay zero
  reg [TOK_ARG_W-1:0] tok_arg;

  always @(*) begin
    tok_arg = {TOK_ARG_W{1'b0}};
    tok_arg[ARG_LLR_LSB+:LLR_W] = any_llr;
    tok_arg[ARG_PRESENT_BIT] = any_present;
  end

  wire [TOK_W-1:0] tok = {tok_arg, any_frame, any_ch, {(ID_W - CTX_W) {1'b0}}, any_id, any_type};

  wire [63:0] m_axis_tdata;
  wire [7:0] m_axis_tkeep;
  wire m_axis_tlast;
  wire m_axis_tvalid;
  wire out_rec_evt;

  plk_out #(
      .NUM_CH(NUM_CH),
      .NUM_CTX(NUM_CTX),
      .ACQ_N(ACQ_N),
      .CHIRP_N(CHIRP_N),
      .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .llr_tok_valid(tok_valid),
      .llr_tok(tok),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tkeep(m_axis_tkeep),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(any_ready),
      .out_free_valid(out_free_valid),
      .out_free_id(out_free_id),
      .out_rec_evt(out_rec_evt)
  );

  // Tie the checker's record queue to plk_out for induction
  wire [NUM_CTX-1:0] inv_open = open_q;
  wire [NUM_CTX-1:0] inv_closed = closed_q;

  `include "plk_fv_out_inv.svh"

`ifdef PLK_FV_PROGRESS
`ifdef FORMAL
  // Keep m_axis_tready within its window while progress is checked
  always @(*) if (rst_n) assume (!u_out.u_out_props.env_break);
`endif
`endif

`ifdef FORMAL
  // Start every trace in reset
  reg formal_init = 1'b1;

  always @(posedge clk) formal_init <= 1'b0;

  always @(*) if (formal_init) assume (!rst_n);
`endif

endmodule
