// shared widths, fields and constants; included inside module bodies

// every module uses only some of these
/* verilator lint_off UNUSEDPARAM */

// sample stream
localparam integer SAMPLES_PER_MS = 16368;
localparam integer SAMPLE_W = 2;
localparam integer FIFO_WORD_SAMPLES = 16;
localparam integer FIFO_WORD_W = 32;
localparam integer FIFO_WORDS_PER_MS = 1023;
localparam integer CLK_PER_SAMPLE = 22;

// snapshot banks
localparam integer BANK_WORD_SAMPLES = 64;
localparam integer BANK_WORD_W = 128;
localparam integer BANK_ADDR_W = 8;
localparam integer BANK_WORDS = 256;
localparam integer BANK_LAST_WORD_SAMPLES = 48;
localparam integer BANK_READ_LATENCY = 2;

// code RAM
localparam integer CODE_CHIPS = 1023;
localparam integer CODE_WORD_W = 32;
localparam integer CODE_WORDS_PER_SLOT = 32;
localparam integer CHIP_SAMPLES = 16;

// transform
localparam integer FFT_N = 2048;
localparam integer FFT_LOG2 = 11;
localparam integer DATA_W = 16;
localparam integer TWIDDLE_W = 17;
localparam integer SCHEDULE_W = 11;
localparam integer FFT_LATENCY = 2095;

// resampler and producers
localparam integer RESAMPLE_NUM = 1023;
localparam integer RESAMPLE_DEN = 128;
localparam integer RESAMPLER_LATENCY = 8;
localparam integer SPECTRUM_LATENCY = 8;

// carrier and code numerically controlled oscillators
localparam integer NCO_W = 32;
localparam integer IF_STEP_RESET = 32'h4000_0000;
localparam integer DOPPLER_STEP_250HZ = 65600;
localparam integer CODE_RATE_NOMINAL = 32'h1000_0000;
localparam integer CODE_DOPPLER_K = 10905;
localparam integer CODE_PHASE_FRAC_W = 32;
localparam integer CODE_PHASE_W = 42;
localparam integer TRIG_W = 3;

// detector
localparam integer POWER_W = 24;
localparam integer ROW_W = 28;
localparam integer ROW_SUM_W = 39;
localparam integer TOP_LIST = 6;
localparam integer PEAK_EXCLUDE = 2;
localparam integer THRESHOLD_W = 16;
localparam integer SHIFT_W = 5;

// rows
localparam integer MAX_ROWS = 21;
localparam integer ROW_INDEX_W = 5;
localparam integer ROW_CENTER = 10;

// fine bank
localparam integer FINE_TAPS = 35;
localparam integer FINE_ROWS = 3;
localparam integer FINE_ROW_W = 2;
localparam integer FINE_HALF_WINDOW = 17;
localparam integer FINE_ACC_W = 18;
localparam integer FINE_POWER_W = 35;
localparam integer FINE_SUM_W = 40;
localparam integer FINE_TAP_W = 6;
localparam integer FINE_PARALLEL = 4;
localparam integer FINE_LINE = FINE_TAPS + FINE_PARALLEL - 1;
localparam integer FINE_PREROLL = (FINE_LINE - 1) / FINE_PARALLEL;
localparam integer FINE_GROUPS_PER_MS = SAMPLES_PER_MS / FINE_PARALLEL;
localparam integer FINE_CANDIDATES = 4;
localparam integer CANDIDATE_W = 3;
localparam integer RANK_W = 2;
localparam integer NOISE_K = 10039655;
localparam integer NOISE_K_W = 24;
localparam integer NOISE_BASE_SHIFT = 62;

// job entry and results
localparam integer PRN_W = 8;
localparam integer SEQ_W = 8;
localparam integer CODE_SLOT_W = 6;
localparam integer DOPPLER_W = 16;
localparam integer CENTER_W = 8;
localparam integer CODE_PHASE_SAMPLE_W = 14;
localparam integer FIGURE_W = 32;
localparam integer M_W = 5;
localparam integer RECORD_WORD_W = 32;
localparam integer RECORD_WORDS = 5;
localparam integer SECOND_SHIFT = 7;
localparam integer SECOND_W = ROW_W - SECOND_SHIFT;
localparam integer FULL_RECORD_W = RECORD_WORDS * RECORD_WORD_W;

// sequencer
localparam integer BLOCK_INDEX_W = 4;
localparam integer BIN_ROTATION_W = 4;
localparam integer NOISE_EXPONENT_W = 8;
localparam integer HANDOFF_LEVEL_W = 2;

// record kinds
localparam [1:0] KIND_HIT = 2'd0;
localparam [1:0] KIND_MISS = 2'd1;
localparam [1:0] KIND_ABORT = 2'd2;
localparam [1:0] KIND_CAPTURE_ERROR = 2'd3;

// frame types
localparam [1:0] FRAME_CODE = 2'd0;
localparam [1:0] FRAME_SIGNAL = 2'd1;
localparam [1:0] FRAME_INVERSE = 2'd2;

// frame descriptor fields, carried beside every transform frame
localparam integer TAG_TYPE_LSB = 0;
localparam integer TAG_BLOCK_LSB = 2;
localparam integer TAG_ROW_LSB = 6;
localparam integer TAG_LAST_BLOCK = 11;
localparam integer TAG_LAST_ROW = 12;
localparam integer TAG_PSHIFT_LSB = 13;
localparam integer TAG_JOB = 18;
localparam integer TAG_W = 19;

// register addresses (byte offsets)
localparam [13:0] REG_ID = 14'h000;
localparam [13:0] REG_CTRL = 14'h004;
localparam [13:0] REG_STATUS = 14'h008;
localparam [13:0] REG_IRQ_STATUS = 14'h00C;
localparam [13:0] REG_IRQ_ENABLE = 14'h010;
localparam [13:0] REG_CAPTURE_LEN = 14'h014;
localparam [13:0] REG_START_COUNT_LO = 14'h018;
localparam [13:0] REG_START_COUNT_HI = 14'h01C;
localparam [13:0] REG_IF_STEP = 14'h020;
localparam [13:0] REG_SCALE_CODE = 14'h024;
localparam [13:0] REG_SCALE_SIGNAL = 14'h028;
localparam [13:0] REG_SCALE_INVERSE = 14'h02C;
localparam [13:0] REG_SHIFTS = 14'h030;
localparam [13:0] REG_FINE_THRESHOLD = 14'h034;
localparam [13:0] REG_SAT_FLAGS = 14'h038;
localparam [13:0] REG_ERROR_FLAGS = 14'h03C;
localparam [13:0] REG_POWER_FORCE = 14'h040;
localparam [13:0] REG_CANDIDATES = 14'h044;
localparam [13:0] REG_JOB_CODE = 14'h050;
localparam [13:0] REG_JOB_SEARCH = 14'h054;
localparam [13:0] REG_JOB_THRESHOLD = 14'h058;
localparam [13:0] REG_JOB_PUSH = 14'h05C;
localparam [13:0] REG_RESULT_LEVEL = 14'h060;
localparam [13:0] REG_RESULT_POP = 14'h064;
localparam [13:0] REG_RESULT_WORD0 = 14'h070;
localparam [13:0] REG_RESULT_WORD1 = 14'h074;
localparam [13:0] REG_RESULT_WORD2 = 14'h078;
localparam [13:0] REG_RESULT_WORD3 = 14'h07C;
localparam [13:0] REG_RESULT_WORD4 = 14'h080;
localparam [13:0] CODE_RAM_BASE = 14'h2000;
localparam integer APB_ADDR_W = 14;
/* verilator lint_on UNUSEDPARAM */
