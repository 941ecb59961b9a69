// Register map

// Not every including module uses every constant
/* verilator lint_off UNUSEDPARAM */
localparam APB_AW = 16;

// Global registers
localparam REG_ID = 16'h0000;
localparam REG_BUILD = 16'h0004;
localparam REG_CTRL = 16'h0008;
localparam REG_STATUS = 16'h000C;
localparam REG_IRQ_STATUS = 16'h0010;
localparam REG_IRQ_ENABLE = 16'h0014;
localparam REG_FRAME = 16'h0018;
localparam REG_SWAP = 16'h001C;
localparam REG_CH_ENABLE = 16'h0020;
localparam REG_COMMIT = 16'h0024;
localparam REG_COMMIT_READY = 16'h0028;
localparam REG_ACTIVE = 16'h002C;
localparam REG_ACQ_PRE_THRESH = 16'h0030;
localparam REG_ACQ_DET_THRESH = 16'h0034;
localparam REG_ACQ_CONF_THRESH = 16'h0038;

// Event counters
localparam REG_CNT_CONFIRM = 16'h0040;
localparam REG_CNT_DROP = 16'h0044;
localparam REG_CNT_DUPLICATE = 16'h0048;
localparam REG_CNT_RING_TRUNC = 16'h004C;
localparam REG_CNT_RECORD = 16'h0050;
localparam REG_CNT_OVERRUN = 16'h0054;
localparam REG_CNT_COMMIT = 16'h0058;
localparam REG_CNT_ABORT = 16'h005C;

// Per-channel block, CH_STRIDE bytes per channel
localparam REG_CH_BASE = 16'h0400;
localparam REG_CH_STRIDE = 16'h0020;
localparam REG_CH_SHADOW_CFG = 16'h0000;
localparam REG_CH_SHADOW_SYNC = 16'h0004;
localparam REG_CH_CUR_CFG = 16'h0008;
localparam REG_CH_CUR_SYNC = 16'h000C;
localparam REG_CH_CUR_STATE = 16'h0010;
localparam REG_CH_CUR_FRAME = 16'h0014;
localparam REG_CH_PREV_CFG = 16'h0018;
localparam REG_CH_PREV_SYNC = 16'h001C;

// Coefficient window into the inactive bank
localparam REG_COEF_BASE = 16'h1000;

localparam ID_VALUE = 32'h504C_4B52;

// CTRL fields
localparam CTRL_ENABLE_BIT = 0;
localparam CTRL_DC_BYPASS_BIT = 1;
localparam CTRL_DC_SHIFT_LSB = 4;
localparam DC_SHIFT_MIN = 4'd4;

// STATUS and SWAP fields
localparam STATUS_IRQ_BIT = 0;
localparam STATUS_SWAP_PENDING_BIT = 1;
localparam SWAP_REQUEST_BIT = 0;
localparam SWAP_COUNT_LSB = 8;

// CUR_STATE fields
localparam STATE_EPOCH_LSB = 0;
localparam STATE_HELD_BIT = 8;
localparam STATE_ENABLED_BIT = 9;
localparam STATE_PREV_EPOCH_LSB = 16;

// Shadow and committed bank reset values
localparam SHADOW_CFG_RESET = 32'h1000_800C;
localparam SHADOW_SYNC_RESET = 32'h1ACF_FC1D;

// IRQ_STATUS and IRQ_ENABLE bits
localparam IRQ_W = 8;
localparam IRQ_RECORD_BIT = 0;
localparam IRQ_DROP_BIT = 1;
localparam IRQ_OVERRUN_BIT = 2;
localparam IRQ_RING_TRUNC_BIT = 3;
localparam IRQ_SWAP_DONE_BIT = 4;
localparam IRQ_DUPLICATE_BIT = 5;
localparam IRQ_CONFIRM_BIT = 6;
localparam IRQ_ABORT_BIT = 7;

// Threshold reset values
localparam ACQ_PRE_THRESH_RESET = 16'h0100;
localparam ACQ_DET_THRESH_RESET = 16'h00C0;
localparam ACQ_CONF_THRESH_RESET = 16'h00C0;
localparam DC_SHIFT_RESET = 4'd10;

/* verilator lint_on UNUSEDPARAM */
