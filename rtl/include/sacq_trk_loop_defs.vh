// loop engine constants; included inside module bodies after sacq_trk_defs.vh

/* verilator lint_off UNUSEDPARAM */

// sequencer states
localparam integer STATE_CODE_W = 4;
localparam [STATE_CODE_W-1:0] ST_IDLE = 4'd0;
localparam [STATE_CODE_W-1:0] ST_TAKE = 4'd1;
localparam [STATE_CODE_W-1:0] ST_SEED = 4'd2;
localparam [STATE_CODE_W-1:0] ST_FINISH = 4'd3;
localparam [STATE_CODE_W-1:0] ST_PLL = 4'd4;
localparam [STATE_CODE_W-1:0] ST_CROSS = 4'd5;
localparam [STATE_CODE_W-1:0] ST_FLL = 4'd6;
localparam [STATE_CODE_W-1:0] ST_EARLY = 4'd7;
localparam [STATE_CODE_W-1:0] ST_LATE = 4'd8;
localparam [STATE_CODE_W-1:0] ST_DIVIDE = 4'd9;
localparam [STATE_CODE_W-1:0] ST_PRODUCTS = 4'd10;
localparam [STATE_CODE_W-1:0] ST_UPDATE = 4'd11;
localparam [STATE_CODE_W-1:0] ST_CN0 = 4'd12;
localparam [STATE_CODE_W-1:0] ST_WRITE = 4'd13;
localparam [STATE_CODE_W-1:0] ST_RESULT = 4'd14;
localparam [STATE_CODE_W-1:0] ST_BLOCK = 4'd15;
localparam integer STEP_COUNT_W = 5;

// state RAM words
localparam integer RAM_WIDTH = 64;
localparam integer WORD_W = 4;

// multiplier
localparam integer A_W = 25;
localparam integer B_W = 18;
localparam integer SUM_W = 58;
localparam integer SHIFT_W = 5;

// loop state fields
localparam integer COUNTER_W = 16;
localparam integer COUNT_CN0_W = CN0_LOG_MAX + 1;
localparam integer PREFIX_W = 22;
localparam integer AVERAGE_W = 16;
localparam integer AVERAGE_SHIFT = 5;

// scaler inputs, block pair and prompt power
localparam integer VALUE_W = 38;
localparam integer PAIR_W = BLOCK_SUM_W + 2;
localparam integer POWER_W = 35;

// weak tests in track: a synchronized bit with WEAK_BIT_FACTOR |IB| < AB, the 20-period window
// before bit sync with WEAK_BLOCK_FACTOR M < WEAK_BLOCK_MAGNITUDE_FACTOR (ABP + AB) and the
// 20-period window without data bits with WEAK_WINDOW_IN_FACTOR (IHP + IH) <
// WEAK_WINDOW_QUAD_FACTOR (QHP + QH). Each factor must stay below 2^WEAK_FACTOR_W, the width
// the tests are sized for.
localparam integer WEAK_FACTOR_W = 4;
localparam integer WEAK_BIT_FACTOR = 2;
localparam integer WEAK_BLOCK_FACTOR = 3;
localparam integer WEAK_BLOCK_MAGNITUDE_FACTOR = 2;
localparam integer WEAK_WINDOW_IN_FACTOR = 2;
localparam integer WEAK_WINDOW_QUAD_FACTOR = 3;

/* verilator lint_on UNUSEDPARAM */
