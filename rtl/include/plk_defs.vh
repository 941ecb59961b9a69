// Fixed field widths and layouts

// Not every including module uses every constant
/* verilator lint_off UNUSEDPARAM */
// Samples, frames and time
localparam SMP_W = 16;
localparam CPLX_W = 2 * SMP_W;
localparam FRAME_W = 32;
localparam TS_W = 64;
localparam FREQ_W = 32;
localparam RATE_W = 32;
localparam TFRAC_W = 8;
localparam METRIC_W = 16;
localparam SNR_W = 16;
localparam LLR_W = 8;
localparam SWAPC_W = 8;
localparam OVRC_W = 8;
localparam COEF_W = 16;
localparam COEF_ADDR_W = 12;
localparam DC_SHIFT_W = 4;
localparam THR_W = 16;
localparam EPOCH_W = 8;
localparam CNT_W = 32;

// Identifier fields, sized for the largest build
localparam ID_W = 6;
localparam CHN_W = 5;

// Committed channel configuration
localparam CFG_W = 64;
localparam CFG_RATE_LSB = 0;
localparam CFG_RATE_W = 2;
localparam CFG_ROLLOFF_BIT = 2;
localparam CFG_PLEN_BIT = 3;
localparam CFG_INTERP_BIT = 4;
localparam CFG_PS_LSB = 8;
localparam CFG_PS_W = 10;
localparam CFG_PAY_LSB = 20;
localparam CFG_PAY_W = 12;
localparam CFG_SYNC_LSB = 32;
localparam CFG_SYNC_W = 32;

// Symbol rate codes, equal to the number of halfband stages
localparam RATE_160K = 2'd0;
localparam RATE_80K = 2'd1;
localparam RATE_40K = 2'd2;
localparam RATE_20K = 2'd3;

// Token types
localparam TOK_TYPE_W = 2;
localparam TOK_NONE = 2'd0;
localparam TOK_START = 2'd1;
localparam TOK_DATA = 2'd2;
localparam TOK_CLOSE = 2'd3;

// Token layout
localparam TOK_TYPE_LSB = 0;
localparam TOK_ID_LSB = 2;
localparam TOK_CH_LSB = 8;
localparam TOK_FRAME_LSB = 13;
localparam TOK_ARG_LSB = 45;
localparam TOK_ARG_W = 160;
localparam TOK_W = 205;

// Start token argument
localparam ARG_CFG_LSB = 0;
localparam ARG_EPOCH_LSB = 64;
localparam ARG_TFRAC_LSB = 72;
localparam ARG_FREQ_LSB = 80;
localparam ARG_METRIC_LSB = 112;
localparam ARG_TSYNC_LSB = 128;

// Data token argument
localparam ARG_SMP_LSB = 0;
localparam ARG_PRESENT_BIT = 32;
localparam ARG_SYMIDX_LSB = 33;
localparam ARG_SYMIDX_W = 16;
localparam ARG_LLR_LSB = 0;

// Close token argument
localparam ARG_STATUS_LSB = 0;
localparam ARG_TS_LSB = 8;
localparam ARG_FEST_LSB = 72;
localparam ARG_REST_LSB = 104;
localparam ARG_SNR_LSB = 136;

// Record status byte
localparam STATUS_W = 8;
localparam ST_REASON_LSB = 0;
localparam ST_REASON_W = 2;
localparam ST_CAUSE_LSB = 2;
localparam ST_CAUSE_W = 2;
localparam ST_CROSSED_BIT = 4;
localparam ST_OVERRUN_BIT = 5;
localparam ST_TS_VALID_BIT = 6;

localparam REASON_COMPLETE = 2'd0;
localparam REASON_TRUNCATED = 2'd1;
localparam REASON_ABORTED = 2'd2;

localparam CAUSE_NONE = 2'd0;
localparam CAUSE_SYNC = 2'd0;
localparam CAUSE_LOCK = 2'd1;
localparam CAUSE_RING = 2'd2;

// End reports from plk_pil
localparam END_CODE_W = 2;
localparam END_COMPLETE = 2'd0;
localparam END_TRUNC_SYNC = 2'd1;
localparam END_TRUNC_LOCK = 2'd2;

// Record header, four 64-bit words
localparam HDR_WORDS = 4;
localparam HDR0_CH_LSB = 0;
localparam HDR0_CTX_LSB = 8;
localparam HDR0_STATUS_LSB = 16;
localparam HDR0_EPOCH_LSB = 24;
localparam HDR0_COUNT_LSB = 32;
localparam HDR0_SNR_LSB = 48;
localparam HDR2_FREQ_LSB = 0;
localparam HDR2_RATE_LSB = 32;
localparam HDR3_TSYNC_LSB = 0;
localparam HDR3_TFRAC_LSB = 32;
localparam HDR3_METRIC_LSB = 48;

// Chain timing
localparam TOKEN_GAP = 4;
localparam CTX_REVISIT = 32;
localparam LAMBDA = 16;
localparam TAG_RD_LAT = 2;

/* verilator lint_on UNUSEDPARAM */
