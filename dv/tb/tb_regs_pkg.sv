// Typed from the register and record tables of the interface specification, and never taken from
// the design's include file, so that a wrong address, field or reset value there fails a test.
package tb_regs_pkg;

  function automatic logic [31:0] field_mask(int lsb, int width);
    return 32'(((33'd1 << width) - 33'd1) << lsb);
  endfunction

  // addresses
  localparam logic [13:0] REG_ID = 14'h000;
  localparam logic [13:0] REG_CTRL = 14'h004;
  localparam logic [13:0] REG_STATUS = 14'h008;
  localparam logic [13:0] REG_IRQ_STATUS = 14'h00C;
  localparam logic [13:0] REG_IRQ_ENABLE = 14'h010;
  localparam logic [13:0] REG_CAPTURE_LEN = 14'h014;
  localparam logic [13:0] REG_START_COUNT_LO = 14'h018;
  localparam logic [13:0] REG_START_COUNT_HI = 14'h01C;
  localparam logic [13:0] REG_IF_STEP = 14'h020;
  localparam logic [13:0] REG_SCALE_CODE = 14'h024;
  localparam logic [13:0] REG_SCALE_SIGNAL = 14'h028;
  localparam logic [13:0] REG_SCALE_INVERSE = 14'h02C;
  localparam logic [13:0] REG_SHIFTS = 14'h030;
  localparam logic [13:0] REG_FINE_THRESHOLD = 14'h034;
  localparam logic [13:0] REG_SAT_FLAGS = 14'h038;
  localparam logic [13:0] REG_ERROR_FLAGS = 14'h03C;
  localparam logic [13:0] REG_POWER_FORCE = 14'h040;
  localparam logic [13:0] REG_CANDIDATES = 14'h044;
  localparam logic [13:0] REG_JOB_CODE = 14'h050;
  localparam logic [13:0] REG_JOB_SEARCH = 14'h054;
  localparam logic [13:0] REG_JOB_THRESHOLD = 14'h058;
  localparam logic [13:0] REG_JOB_PUSH = 14'h05C;
  localparam logic [13:0] REG_RESULT_LEVEL = 14'h060;
  localparam logic [13:0] REG_RESULT_POP = 14'h064;
  localparam logic [13:0] REG_RESULT_WORD0 = 14'h070;
  localparam logic [13:0] REG_RESULT_WORD1 = 14'h074;
  localparam logic [13:0] REG_RESULT_WORD2 = 14'h078;
  localparam logic [13:0] REG_RESULT_WORD3 = 14'h07C;
  localparam logic [13:0] REG_RESULT_WORD4 = 14'h080;
  localparam int RESULT_WORDS = 5;

  // code RAM
  localparam logic [13:0] CODE_RAM_BASE = 14'h2000;
  localparam int CODE_SLOT_BYTES = 128;
  localparam int CODE_WORDS_PER_SLOT = 32;

  // ID
  localparam int ID_VERSION_LSB = 0;
  localparam int ID_VERSION_W = 8;
  localparam int ID_BANKS_LSB = 8;
  localparam int ID_BANKS_W = 5;
  localparam int ID_LANES_LSB = 13;
  localparam int ID_LANES_W = 3;
  localparam int ID_CODE_SLOTS_LSB = 16;
  localparam int ID_CODE_SLOTS_W = 7;
  localparam int ID_MAGIC_LSB = 24;
  localparam int ID_MAGIC_W = 8;
  localparam int ID_VERSION = 2;
  localparam int ID_MAGIC = 'h5A;

  // CTRL
  localparam int CTRL_CAPTURE_START = 0;
  localparam int CTRL_ABORT = 1;
  localparam int CTRL_PORT_ENABLE = 2;

  // STATUS
  localparam int STATUS_CAPTURE_RUNNING = 0;
  localparam int STATUS_CAPTURE_IDLE = 1;
  localparam int STATUS_BUSY = 2;
  localparam int STATUS_ABORTING = 3;
  localparam int STATUS_CAPTURED = 4;
  localparam int STATUS_QUEUE_LEVEL_LSB = 8;
  localparam int STATUS_QUEUE_LEVEL_W = 6;
  localparam int STATUS_FILLED_LSB = 16;
  localparam int STATUS_FILLED_W = 16;

  // IRQ_STATUS and IRQ_ENABLE
  localparam int IRQ_RESULT = 0;
  localparam int IRQ_IDLE = 1;
  localparam int IRQ_CAPTURE_DONE = 2;
  localparam int IRQ_OVERFLOW = 3;
  localparam int IRQ_ERROR = 4;
  localparam int IRQ_ABORT_DONE = 5;
  localparam int IRQ_SATURATION = 6;
  localparam int IRQ_BITS = 7;

  // configuration fields
  localparam int CAPTURE_LEN_W = 5;
  localparam int SCALE_W = 11;
  localparam int SHIFTS_PROD_LSB = 0;
  localparam int SHIFTS_POWER_LSB = 8;
  localparam int SHIFT_W = 5;
  localparam int FINE_THRESHOLD_W = 16;
  localparam int CANDIDATES_W = 3;
  localparam int CANDIDATES_MAX = 4;

  // SAT_FLAGS
  localparam int SAT_CODE = 0;
  localparam int SAT_SIGNAL = 1;
  localparam int SAT_INVERSE = 2;
  localparam int SAT_MULTIPLY = 3;
  localparam int SAT_POWER = 4;
  localparam int SAT_FIGURE = 5;
  localparam int SAT_BITS = 6;

  // ERROR_FLAGS
  localparam int ERROR_START_REFUSED = 0;
  localparam int ERROR_OVERFLOW = 1;
  localparam int ERROR_FE_RESET = 2;
  localparam int ERROR_PUSH_REFUSED = 3;
  localparam int ERROR_POP_EMPTY = 4;
  localparam int ERROR_CAPTURE_ERROR = 5;
  localparam int ERROR_BITS = 6;

  // POWER_FORCE
  localparam int FORCE_UNITS_LSB = 0;
  localparam int FORCE_UNITS_W = 7;
  localparam int FORCE_AWAKE_LSB = 16;
  localparam int FORCE_AWAKE_W = 4;

  // job staging registers
  localparam int JOB_SLOT_LSB = 0;
  localparam int JOB_SLOT_W = 6;
  localparam int JOB_PRN_LSB = 8;
  localparam int JOB_PRN_W = 8;
  localparam int JOB_CENTER_LSB = 0;
  localparam int JOB_CENTER_W = 8;
  localparam int JOB_ROWS_LSB = 8;
  localparam int JOB_ROWS_W = 5;
  localparam int JOB_M_LSB = 16;
  localparam int JOB_M_W = 5;
  localparam int JOB_THRESHOLD_W = 16;
  localparam int RESULT_LEVEL_W = 6;

  // defined bits of the read-write registers
  localparam logic [31:0] IRQ_MASK = field_mask(0, IRQ_BITS);
  localparam logic [31:0] CAPTURE_LEN_MASK = field_mask(0, CAPTURE_LEN_W);
  localparam logic [31:0] SCALE_MASK = field_mask(0, SCALE_W);
  localparam logic [31:0] SHIFTS_MASK =
      field_mask(SHIFTS_PROD_LSB, SHIFT_W) | field_mask(SHIFTS_POWER_LSB, SHIFT_W);
  localparam logic [31:0] FINE_THRESHOLD_MASK = field_mask(0, FINE_THRESHOLD_W);
  localparam logic [31:0] POWER_FORCE_MASK =
      field_mask(FORCE_UNITS_LSB, FORCE_UNITS_W) | field_mask(FORCE_AWAKE_LSB, FORCE_AWAKE_W);
  localparam logic [31:0] CANDIDATES_MASK = field_mask(0, CANDIDATES_W);
  localparam logic [31:0] JOB_CODE_MASK =
      field_mask(JOB_SLOT_LSB, JOB_SLOT_W) | field_mask(JOB_PRN_LSB, JOB_PRN_W);
  localparam logic [31:0] JOB_SEARCH_MASK =
      field_mask(JOB_CENTER_LSB, JOB_CENTER_W) | field_mask(JOB_ROWS_LSB, JOB_ROWS_W) |
      field_mask(JOB_M_LSB, JOB_M_W);
  localparam logic [31:0] JOB_THRESHOLD_MASK = field_mask(0, JOB_THRESHOLD_W);

  // reset values; ID and CAPTURE_LEN depend on the build, and STATUS reads 0x2 once the capture is
  // idle
  localparam logic [31:0] IF_STEP_RESET = 32'h4000_0000;
  localparam logic [31:0] SCALE_CODE_RESET = 32'h000;
  localparam logic [31:0] SCALE_SIGNAL_RESET = 32'h000;
  localparam logic [31:0] SCALE_INVERSE_RESET = 32'h03F;
  localparam logic [31:0] SHIFTS_RESET = 32'h0707;
  localparam logic [31:0] FINE_THRESHOLD_RESET = 32'h0628;
  localparam logic [31:0] CANDIDATES_RESET = 32'd4;
  localparam logic [31:0] STATUS_IDLE_RESET = 32'h2;

  function automatic logic [31:0] id_reset(int banks, int lanes, int code_slots);
    return (32'(ID_MAGIC) << ID_MAGIC_LSB) | (32'(code_slots) << ID_CODE_SLOTS_LSB) |
        (32'(lanes) << ID_LANES_LSB) | (32'(banks) << ID_BANKS_LSB) |
        (32'(ID_VERSION) << ID_VERSION_LSB);
  endfunction

  // result record
  localparam int REC_PRN_LSB = 0;
  localparam int REC_PRN_W = 8;
  localparam int REC_SLOT_LSB = 8;
  localparam int REC_SLOT_W = 6;
  localparam int REC_KIND_LSB = 14;
  localparam int REC_KIND_W = 2;
  localparam int REC_SAT = 16;
  localparam int REC_COARSE = 17;
  localparam int REC_RANK_LSB = 18;
  localparam int REC_RANK_W = 2;
  localparam int REC_SEQ_LSB = 24;
  localparam int REC_SEQ_W = 8;
  localparam int REC_CODE_PHASE_LSB = 0;
  localparam int REC_CODE_PHASE_W = 14;
  localparam int REC_DOPPLER_LSB = 16;
  localparam int REC_DOPPLER_W = 16;
  localparam int REC_SECOND_LAG_LSB = 0;
  localparam int REC_SECOND_LAG_W = 11;
  localparam int REC_SECOND_LSB = 11;
  localparam int REC_SECOND_W = 21;
  localparam int REC_SECOND_SHIFT = 7;

  localparam logic [1:0] KIND_HIT = 2'd0;
  localparam logic [1:0] KIND_MISS = 2'd1;
  localparam logic [1:0] KIND_ABORT = 2'd2;
  localparam logic [1:0] KIND_CAPTURE_ERROR = 2'd3;

  // carrier step of 250 Hz
  localparam int DOPPLER_STEP_250HZ = 65600;

endpackage
