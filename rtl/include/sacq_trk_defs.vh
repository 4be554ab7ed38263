// tracking baseband widths, fields and constants; included inside module bodies

/* verilator lint_off UNUSEDPARAM */

// block
localparam integer TRK_CHANNELS = 12;
localparam integer TRK_CHANNEL_W = 4;
localparam integer TRK_VERSION = 1;
localparam integer TRK_ID_TAG = 'h54;

// sample count and timing
localparam integer COUNT_W = 64;
localparam integer UPDATE_LAG = 4096;
localparam integer START_MARGIN = 8192;
localparam integer MS_PER_BIT = 20;
localparam integer MS_W = 5;

// channel datapath
localparam integer ACC_W = 18;
localparam integer GEN_W = 4;
localparam integer G2_W = 10;
localparam integer CHIP_W = 10;
localparam integer CODE_LAST_CHIP = 1022;
localparam integer PHASE_W = 32;
localparam integer STEP_W = 32;
localparam integer EPOCH_W = 32;
localparam integer BIT_COUNT_W = 24;
localparam integer TRK_CODE_NOMINAL = 32'h1000_0000;

// channel states, as CH_STATUS.STATE shows them
localparam [1:0] CH_IDLE = 2'd0;
localparam [1:0] CH_ARMED = 2'd1;
localparam [1:0] CH_PULL_IN = 2'd2;
localparam [1:0] CH_TRACK = 2'd3;

// engine requests
localparam integer REQ_KIND_W = 2;
localparam [1:0] REQ_DUMP = 2'd0;
localparam [1:0] REQ_START = 2'd1;
localparam [1:0] REQ_STOP = 2'd2;

// dump word: IE, QE, IP, QP, IL, QL from the low end, then generation and period mod 20
localparam integer DUMP_IE_LSB = 0;
localparam integer DUMP_QE_LSB = ACC_W;
localparam integer DUMP_IP_LSB = 2 * ACC_W;
localparam integer DUMP_QP_LSB = 3 * ACC_W;
localparam integer DUMP_IL_LSB = 4 * ACC_W;
localparam integer DUMP_QL_LSB = 5 * ACC_W;
localparam integer DUMP_GEN_LSB = 6 * ACC_W;
localparam integer DUMP_MS_LSB = DUMP_GEN_LSB + GEN_W;
localparam integer DUMP_W = DUMP_MS_LSB + MS_W;

// result word from the engine to a channel
localparam integer CN0_W = 8;
localparam integer BIT_INDEX_W = 16;
localparam integer RES_CARRIER_LSB = 0;
localparam integer RES_CODE_LSB = STEP_W;
localparam integer RES_GEN_LSB = 2 * STEP_W;
localparam integer RES_TRACK_BIT = RES_GEN_LSB + GEN_W;
localparam integer RES_LOCK_BIT = RES_TRACK_BIT + 1;
localparam integer RES_SYNC_BIT = RES_LOCK_BIT + 1;
localparam integer RES_POSITION_LSB = RES_SYNC_BIT + 1;
localparam integer RES_CN0_LSB = RES_POSITION_LSB + MS_W;
localparam integer RES_LOSS_BIT = RES_CN0_LSB + CN0_W;
localparam integer RES_BIT_VALID_BIT = RES_LOSS_BIT + 1;
localparam integer RES_BIT_BIT = RES_BIT_VALID_BIT + 1;
localparam integer RES_INDEX_LSB = RES_BIT_BIT + 1;
localparam integer RES_W = RES_INDEX_LSB + BIT_INDEX_W;

// start command from the handoff to a channel
localparam integer START_G2_LSB = 0;
localparam integer START_SAMPLE_LSB = G2_W;
localparam integer START_FRAC_LSB = START_SAMPLE_LSB + COUNT_W;
localparam integer START_CARRIER_LSB = START_FRAC_LSB + PHASE_W;
localparam integer START_CODE_LSB = START_CARRIER_LSB + STEP_W;
localparam integer START_DOPPLER_LSB = START_CODE_LSB + STEP_W;
localparam integer START_PRN_LSB = START_DOPPLER_LSB + STEP_W;
localparam integer START_SEQ_LSB = START_PRN_LSB + 8;
localparam integer START_SOFTWARE_BIT = START_SEQ_LSB + 8;
localparam integer START_NO_BITS_BIT = START_SOFTWARE_BIT + 1;
localparam integer START_W = START_NO_BITS_BIT + 1;

// channel status word, laid out as CH_STATUS
localparam integer STATUS_STATE_LSB = 0;
localparam integer STATUS_STOPPING_BIT = 2;
localparam integer STATUS_LOCK_BIT = 3;
localparam integer STATUS_SYNC_BIT = 4;
localparam integer STATUS_OVERRUN_BIT = 5;
localparam integer STATUS_POSITION_LSB = 8;
localparam integer STATUS_CN0_LSB = 16;
localparam integer STATUS_GEN_LSB = 24;

// channel source word, laid out as CH_SOURCE
localparam integer SOURCE_G2_LSB = 0;
localparam integer SOURCE_SOFTWARE_BIT = 10;
localparam integer SOURCE_NO_BITS_BIT = 11;
localparam integer SOURCE_SEQ_LSB = 16;
localparam integer SOURCE_PRN_LSB = 24;

// measurement word of a channel: chip, code fraction, epochs, bits word, cycles, phase, carrier step
localparam integer MEAS_CHIP_LSB = 0;
localparam integer MEAS_FRAC_LSB = 32;
localparam integer MEAS_EPOCHS_LSB = 64;
localparam integer MEAS_BITS_LSB = 96;
localparam integer MEAS_CYCLES_LSB = 128;
localparam integer MEAS_PHASE_LSB = 160;
localparam integer MEAS_CARRIER_LSB = 192;
localparam integer MEAS_W = 224;
localparam integer MEAS_BITS_COUNT_LSB = 8;

// bit FIFO entry
localparam integer BIT_FIFO_DEPTH = 32;
localparam integer BIT_FIFO_LEVEL_W = 6;
localparam integer ENTRY_CHANNEL_LSB = 0;
localparam integer ENTRY_BIT = 4;
localparam integer ENTRY_INDEX_LSB = 16;
localparam integer ENTRY_W = 32;

// loop arithmetic
localparam integer CORDIC_STEPS = 14;
localparam integer DIVIDE_STEPS = 16;
localparam integer SCALE_BITS = 20;
localparam integer CORDIC_W = 24;
localparam integer ANGLE_W = 17;
localparam integer QUARTER_TURN = 16384;
localparam integer GAIN_W = 16;
localparam integer FREQ_W = 56;
localparam integer FREQ_SHIFT = 24;
localparam integer FLL_SHIFT = 8;
localparam integer PROP_SHIFT = 16;
localparam integer AID_K = 43577;
localparam integer AID_SHIFT = 26;
localparam integer LOCK_FILTER_W = 24;
localparam integer LOCK_FILTER_START = 1 << 22;
localparam integer LOCK_THRESHOLD_SHIFT = 14;
localparam integer LOCK_ERROR_SHIFT = 8;
localparam integer BLOCK_SUM_W = 23;
localparam integer HIST_W = 8;
localparam integer BIT_SUM_W = 23;
localparam integer CN0_LOG_MIN = 8;
localparam integer CN0_LOG_MAX = 10;
localparam integer CN0_S1_W = 28;
localparam integer CN0_S2_W = 45;
localparam integer LOG2_DB = 197283;
localparam integer CN0_BASE = 30 * 65536;
localparam integer CN0_ROUND = 8192;
localparam integer CN0_SHIFT = 14;
localparam integer CN0_MAX = 255;
localparam integer CN0_BIAS_BASE = 131072;
localparam integer CN0_BIAS_STEP = 12;
localparam integer CN0_BIAS_W = 16;

// handoff
localparam integer DOPPLER_W = 16;
localparam integer CODE_PHASE_W_HIT = 14;
localparam integer PRN_W = 8;
localparam integer SEQ_W = 8;
localparam integer HIT_AGE_W = 24;
localparam integer TRK_DOPPLER_STEP_250HZ = 65600;
localparam [63:0] PERIOD_NOMINAL = 64'd16368 << 32;
localparam integer PERIOD_DOPPLER_K = 11155759;

// bus
localparam integer TRK_ADDR_W = 12;
localparam integer TRK_DATA_W = 32;

// register addresses
localparam [11:0] TRK_ID = 12'h000;
localparam [11:0] TRK_CTRL = 12'h004;
localparam [11:0] TRK_STATUS = 12'h008;
localparam [11:0] TRK_IRQ_STATUS = 12'h00C;
localparam [11:0] TRK_IRQ_ENABLE = 12'h010;
localparam [11:0] TRK_IF_STEP = 12'h014;
localparam [11:0] TRK_PLL_PULL_IN = 12'h018;
localparam [11:0] TRK_PLL_TRACK = 12'h01C;
localparam [11:0] TRK_FLL_GAIN = 12'h020;
localparam [11:0] TRK_DLL_GAIN = 12'h024;
localparam [11:0] TRK_LOCK_CFG = 12'h028;
localparam [11:0] TRK_LOCK_TIME = 12'h02C;
localparam [11:0] TRK_PULL_IN_CFG = 12'h030;
localparam [11:0] TRK_CN0_CFG = 12'h034;
localparam [11:0] TRK_HIT_AGE = 12'h038;
localparam [11:0] TRK_MEAS_PERIOD = 12'h03C;
localparam [11:0] TRK_FIFO_CFG = 12'h040;
localparam [11:0] TRK_FLAGS = 12'h044;
localparam [11:0] TRK_DROP_COUNTS = 12'h048;
localparam [11:0] TRK_FIFO_DROPS = 12'h04C;
localparam [11:0] TRK_START_G2 = 12'h050;
localparam [11:0] TRK_START_SAMPLE_LO = 12'h054;
localparam [11:0] TRK_START_SAMPLE_HI = 12'h058;
localparam [11:0] TRK_START_CODE = 12'h05C;
localparam [11:0] TRK_START_CARRIER = 12'h060;
localparam [11:0] TRK_CH_CMD = 12'h064;
localparam [11:0] TRK_POWER_FORCE = 12'h068;
localparam [11:0] TRK_BIT_DATA = 12'h070;
localparam [11:0] TRK_BIT_POP = 12'h074;
localparam [11:0] TRK_MEAS_TICK = 12'h080;
localparam [11:0] TRK_MEAS_COUNT_LO = 12'h084;
localparam [11:0] TRK_MEAS_COUNT_HI = 12'h088;
localparam [11:0] TRK_COUNT_LO = 12'h08C;
localparam [11:0] TRK_COUNT_HI = 12'h090;
localparam [11:0] TRK_CHANNEL_BASE = 12'h100;
localparam integer TRK_CHANNEL_STRIDE_W = 6;

// channel register offsets
localparam [5:0] CH_STATUS_OFFSET = 6'h00;
localparam [5:0] CH_SOURCE_OFFSET = 6'h04;
localparam [5:0] CH_START_LO_OFFSET = 6'h08;
localparam [5:0] CH_START_HI_OFFSET = 6'h0C;
localparam [5:0] CH_END_LO_OFFSET = 6'h10;
localparam [5:0] CH_END_HI_OFFSET = 6'h14;
localparam [5:0] CH_CARRIER_OFFSET = 6'h18;
localparam [5:0] CH_CODE_OFFSET = 6'h1C;
localparam [5:0] MEAS_STATUS_OFFSET = 6'h20;
localparam [5:0] MEAS_CHIP_OFFSET = 6'h24;
localparam [5:0] MEAS_CODE_FRAC_OFFSET = 6'h28;
localparam [5:0] MEAS_EPOCHS_OFFSET = 6'h2C;
localparam [5:0] MEAS_BITS_OFFSET = 6'h30;
localparam [5:0] MEAS_CYCLES_OFFSET = 6'h34;
localparam [5:0] MEAS_PHASE_OFFSET = 6'h38;
localparam [5:0] MEAS_CARRIER_OFFSET = 6'h3C;

// interrupt and flag bits
localparam integer IRQ_LOCK = 0;
localparam integer IRQ_BIT_SYNC = 1;
localparam integer IRQ_LOSS = 2;
localparam integer IRQ_MEAS = 3;
localparam integer IRQ_FIFO_LEVEL = 4;
localparam integer IRQ_FIFO_FULL = 5;
localparam integer IRQ_HIT_DROP = 6;
localparam integer IRQ_OVERRUN = 7;
localparam integer IRQ_START_ERROR = 8;
localparam integer IRQ_W = 9;

localparam integer FLAG_NO_CHANNEL = 0;
localparam integer FLAG_BAD_PRN = 1;
localparam integer FLAG_AHEAD = 2;
localparam integer FLAG_TOO_OLD = 3;
localparam integer FLAG_START_LATE = 4;
localparam integer FLAG_START_BUSY = 5;
localparam integer FLAG_FIFO_FULL = 6;
localparam integer FLAG_POP_EMPTY = 7;
localparam integer FLAG_W = 8;

localparam integer CMD_START_BIT = 8;
localparam integer CMD_STOP_BIT = 9;
localparam integer FORCE_ENGINE_BIT = 12;
localparam integer FORCE_RAM_BIT = 13;
localparam integer START_G2_NO_BITS_BIT = 16;
localparam integer SBAS_PRN_FIRST = 120;
localparam integer SBAS_PRN_LAST = 158;

// register reset values
localparam [31:0] TRK_IF_STEP_RESET = 32'h4000_0000;
localparam [31:0] PLL_PULL_IN_RESET = 32'hFFFF_8000;
localparam [31:0] PLL_TRACK_RESET = 32'hC000_2700;
localparam [31:0] FLL_GAIN_RESET = 32'h0000_2900;
localparam [31:0] DLL_GAIN_RESET = 32'h041A_0833;
localparam [31:0] LOCK_CFG_RESET = 32'h0022_A06E;
localparam [31:0] LOCK_TIME_RESET = 32'h0050_0096;
localparam [31:0] PULL_IN_CFG_RESET = 32'h7806_0BB8;
localparam [31:0] CN0_CFG_RESET = 32'h010E_0008;
localparam [31:0] HIT_AGE_RESET = 32'd8184000;
localparam [31:0] MEAS_PERIOD_RESET = 32'd1636800;
localparam [31:0] FIFO_CFG_RESET = 32'd16;

/* verilator lint_on UNUSEDPARAM */
