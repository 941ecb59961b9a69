// Build-derived constants

// Not every including module uses every constant
/* verilator lint_off UNUSEDPARAM */
//
// Included inside every module body after the six build parameters
// (NUM_CH, NUM_CTX, ACQ_N, CHIRP_N, MAX_PILOT_SPACING, MAX_PAYLOAD).

localparam CH_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
localparam CTX_W = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1;

// Front end
localparam FRAME_INPUTS = NUM_CH / 2;
localparam NUM_TAPS = 12;
localparam COEF_NUM = NUM_CH * NUM_TAPS;

// Sample ring
// Deep enough for the first data frame of a 20 ksym/s burst when its
// confirmation is released, plus the catch-up of every context
localparam RING_DEPTH = (4 * ACQ_N > 2048) ? 4 * ACQ_N : 2048;
localparam RING_AW = $clog2(RING_DEPTH);

// Acquisition
localparam ACQ_AW = $clog2(ACQ_N);
localparam ACQ_HOP = ACQ_N / 2;
localparam PREAMBLE_FRAMES = 10 * CHIRP_N;

// A commit, swap or overrun frame older than this can no longer lie after
// the first frame of any preamble that is still to be confirmed. Acquisition
// releases a confirmation at most CHIRP_N / 2 + 7 x ACQ_N / 4 + 63 frames
// after its t_sync.
localparam HOLD_FRAMES = PREAMBLE_FRAMES + CHIRP_N + 2 * ACQ_N;

// Bursts
localparam PS_W = $clog2(MAX_PILOT_SPACING + 1);
localparam PAY_W = $clog2(MAX_PAYLOAD + 1);
localparam SYMBUF_DEPTH = MAX_PILOT_SPACING + 16;
localparam PAY_WORDS = MAX_PAYLOAD / 8;

/* verilator lint_on UNUSEDPARAM */
