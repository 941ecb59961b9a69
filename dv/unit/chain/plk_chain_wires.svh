// Chain build and token wires

localparam int NUM_CH = 32;
localparam int ACQ_N = 512;
localparam int CHIRP_N = 512;
localparam int MAX_PAYLOAD = 2048;
localparam int TOK_W = 205;

logic clk = 1'b0;
logic rst_n = 1'b0;
always #1 clk = ~clk;

// Tokens between the stages
logic chz_tok_valid;
logic [TOK_W-1:0] chz_tok;
logic rot_tok_valid;
logic [TOK_W-1:0] rot_tok;
logic mf_tok_valid;
logic [TOK_W-1:0] mf_tok;
logic tim_tok_valid;
logic [TOK_W-1:0] tim_tok;
logic pil_in_valid;
logic [TOK_W-1:0] pil_in_tok;
logic pil_tok_valid;
logic [TOK_W-1:0] pil_tok;
logic cpi_tok_valid;
logic [TOK_W-1:0] cpi_tok;
logic llr_tok_valid;
logic [TOK_W-1:0] llr_tok;

// Feedback to plk_rot and end reports
logic pil_upd_valid;
logic [5:0] pil_upd_id;
logic [31:0] pil_upd_frame;
logic [31:0] pil_upd_freq;
logic [31:0] pil_upd_rate;
logic pil_end_valid;
logic [5:0] pil_end_id;
logic [31:0] pil_end_frame;
logic [1:0] pil_end_code;
