// Typed from the register tables of the tracking interface specification, never from the design's
// include file, so that a wrong address, field or reset value there fails a test.
package tb_trk_regs_pkg;

  localparam int CHANNELS = 12;
  localparam int UPDATE_LAG = 4096;
  localparam int START_MARGIN = 8192;
  localparam int BIT_FIFO_DEPTH = 32;

  // addresses
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h004;
  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h00C;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h010;
  localparam logic [11:0] REG_IF_STEP = 12'h014;
  localparam logic [11:0] REG_PLL_PULL_IN = 12'h018;
  localparam logic [11:0] REG_PLL_TRACK = 12'h01C;
  localparam logic [11:0] REG_FLL_GAIN = 12'h020;
  localparam logic [11:0] REG_DLL_GAIN = 12'h024;
  localparam logic [11:0] REG_LOCK_CFG = 12'h028;
  localparam logic [11:0] REG_LOCK_TIME = 12'h02C;
  localparam logic [11:0] REG_PULL_IN_CFG = 12'h030;
  localparam logic [11:0] REG_CN0_CFG = 12'h034;
  localparam logic [11:0] REG_HIT_AGE = 12'h038;
  localparam logic [11:0] REG_MEAS_PERIOD = 12'h03C;
  localparam logic [11:0] REG_FIFO_CFG = 12'h040;
  localparam logic [11:0] REG_FLAGS = 12'h044;
  localparam logic [11:0] REG_DROP_COUNTS = 12'h048;
  localparam logic [11:0] REG_FIFO_DROPS = 12'h04C;
  localparam logic [11:0] REG_START_G2 = 12'h050;
  localparam logic [11:0] REG_START_SAMPLE_LO = 12'h054;
  localparam logic [11:0] REG_START_SAMPLE_HI = 12'h058;
  localparam logic [11:0] REG_START_CODE = 12'h05C;
  localparam logic [11:0] REG_START_CARRIER = 12'h060;
  localparam logic [11:0] REG_CH_CMD = 12'h064;
  localparam logic [11:0] REG_POWER_FORCE = 12'h068;
  localparam logic [11:0] REG_BIT_DATA = 12'h070;
  localparam logic [11:0] REG_BIT_POP = 12'h074;
  localparam logic [11:0] REG_MEAS_TICK = 12'h080;
  localparam logic [11:0] REG_MEAS_COUNT_LO = 12'h084;
  localparam logic [11:0] REG_MEAS_COUNT_HI = 12'h088;
  localparam logic [11:0] REG_COUNT_LO = 12'h08C;
  localparam logic [11:0] REG_COUNT_HI = 12'h090;
  localparam logic [11:0] CHANNEL_BASE = 12'h100;
  localparam int CHANNEL_STRIDE = 'h40;

  // channel register offsets
  localparam logic [11:0] CH_STATUS = 12'h00;
  localparam logic [11:0] CH_SOURCE = 12'h04;
  localparam logic [11:0] CH_START_LO = 12'h08;
  localparam logic [11:0] CH_START_HI = 12'h0C;
  localparam logic [11:0] CH_END_LO = 12'h10;
  localparam logic [11:0] CH_END_HI = 12'h14;
  localparam logic [11:0] CH_CARRIER = 12'h18;
  localparam logic [11:0] CH_CODE = 12'h1C;
  localparam logic [11:0] MEAS_STATUS = 12'h20;
  localparam logic [11:0] MEAS_CHIP = 12'h24;
  localparam logic [11:0] MEAS_CODE_FRAC = 12'h28;
  localparam logic [11:0] MEAS_EPOCHS = 12'h2C;
  localparam logic [11:0] MEAS_BITS = 12'h30;
  localparam logic [11:0] MEAS_CYCLES = 12'h34;
  localparam logic [11:0] MEAS_PHASE = 12'h38;
  localparam logic [11:0] MEAS_CARRIER = 12'h3C;

  function automatic logic [11:0] channel_reg(int channel, logic [11:0] offset);
    return CHANNEL_BASE + 12'(channel * CHANNEL_STRIDE) + offset;
  endfunction

  // reset values
  localparam logic [31:0] ID_VALUE = 32'h5400_0C01;
  localparam logic [31:0] IF_STEP_RESET = 32'h4000_0000;
  localparam logic [31:0] PLL_PULL_IN_RESET = 32'hFFFF_8000;
  localparam logic [31:0] PLL_TRACK_RESET = 32'hC000_2700;
  localparam logic [31:0] FLL_GAIN_RESET = 32'h0000_2900;
  localparam logic [31:0] DLL_GAIN_RESET = 32'h041A_0833;
  localparam logic [31:0] LOCK_CFG_RESET = 32'h0022_A06E;
  localparam logic [31:0] LOCK_TIME_RESET = 32'h0050_0096;
  localparam logic [31:0] PULL_IN_CFG_RESET = 32'h7806_0BB8;
  localparam logic [31:0] CN0_CFG_RESET = 32'h010E_0008;
  localparam logic [31:0] HIT_AGE_RESET = 32'd8_184_000;
  localparam logic [31:0] MEAS_PERIOD_RESET = 32'd1_636_800;
  localparam logic [31:0] FIFO_CFG_RESET = 32'd16;

  // STATUS
  localparam logic [31:0] STATUS_BUSY = 32'h0000_0FFF;
  localparam int STATUS_FIFO_LEVEL_LSB = 16;
  localparam int STATUS_FIFO_LEVEL_W = 6;

  // IRQ_STATUS and IRQ_ENABLE
  localparam int IRQ_LOCK = 0;
  localparam int IRQ_BIT_SYNC = 1;
  localparam int IRQ_LOSS = 2;
  localparam int IRQ_MEAS = 3;
  localparam int IRQ_FIFO_LEVEL = 4;
  localparam int IRQ_FIFO_FULL = 5;
  localparam int IRQ_HIT_DROP = 6;
  localparam int IRQ_OVERRUN = 7;
  localparam int IRQ_START_ERROR = 8;
  localparam logic [31:0] IRQ_ALL = 32'h0000_01FF;

  // FLAGS
  localparam int FLAG_NO_CHANNEL = 0;
  localparam int FLAG_BAD_PRN = 1;
  localparam int FLAG_AHEAD = 2;
  localparam int FLAG_TOO_OLD = 3;
  localparam int FLAG_START_LATE = 4;
  localparam int FLAG_START_BUSY = 5;
  localparam int FLAG_FIFO_FULL = 6;
  localparam int FLAG_POP_EMPTY = 7;
  localparam logic [31:0] FLAGS_ALL = 32'h0000_00FF;

  // DROP_COUNTS
  localparam int DROP_NO_CHANNEL_LSB = 0;
  localparam int DROP_BAD_PRN_LSB = 8;
  localparam int DROP_AHEAD_LSB = 16;
  localparam int DROP_TOO_OLD_LSB = 24;

  // CH_CMD
  localparam int CMD_CHANNEL_LSB = 0;
  localparam int CMD_START = 8;
  localparam int CMD_STOP = 9;

  function automatic logic [31:0] cmd_start(int channel);
    return 32'(channel) | (32'd1 << CMD_START);
  endfunction

  function automatic logic [31:0] cmd_stop(int channel);
    return 32'(channel) | (32'd1 << CMD_STOP);
  endfunction

  // LOCK_CFG, LOCK_TIME, PULL_IN_CFG, CN0_CFG
  function automatic logic [31:0] lock_cfg(int lock_threshold, int loss_threshold, int shift);
    return {12'd0, 4'(shift), 8'(loss_threshold), 8'(lock_threshold)};
  endfunction

  function automatic logic [31:0] lock_time(int lock_ms, int loss_ms);
    return {16'(loss_ms), 16'(lock_ms)};
  endfunction

  function automatic logic [31:0] pull_in_cfg(int pull_in_ms, int bitsync_margin);
    return {8'd0, 8'(bitsync_margin), 16'(pull_in_ms)};
  endfunction

  // CH_STATUS
  localparam int STATE_LSB = 0;
  localparam int STATE_W = 2;
  localparam int STATE_IDLE = 0;
  localparam int STATE_ARMED = 1;
  localparam int STATE_PULL_IN = 2;
  localparam int STATE_TRACK = 3;
  localparam int CH_STOPPING = 2;
  localparam int CH_PHASE_LOCK = 3;
  localparam int CH_BIT_SYNC = 4;
  localparam int CH_OVERRUN = 5;
  localparam int BIT_POSITION_LSB = 8;
  localparam int CN0_LSB = 16;
  localparam int GENERATION_LSB = 24;

  // START_G2
  localparam int START_NO_BITS = 16;

  // CH_SOURCE
  localparam int SOURCE_SOFTWARE = 10;
  localparam int SOURCE_NO_BITS = 11;
  localparam int SOURCE_SEQ_LSB = 16;
  localparam int SOURCE_PRN_LSB = 24;

  // POWER_FORCE
  localparam int FORCE_ENGINE = 12;
  localparam int FORCE_RAM = 13;

  // bit FIFO entry
  localparam int ENTRY_CHANNEL_LSB = 0;
  localparam int ENTRY_BIT = 4;
  localparam int ENTRY_INDEX_LSB = 16;

  // PRNs with a C/A code
  function automatic bit prn_known(int prn);
    return (prn >= 1 && prn <= 32) || (prn >= 120 && prn <= 158) || (prn >= 193 && prn <= 202);
  endfunction

  // registers that software may write only while every channel is idle
  function automatic bit loop_register(logic [11:0] address);
    return address >= REG_IF_STEP && address <= REG_CN0_CFG;
  endfunction

  // read-write registers with their writable bits and reset values, ID last
  localparam int RW_REGS = 20;
  localparam logic [11:0] RW_ADDRESS[RW_REGS] = '{
      REG_IRQ_ENABLE,
      REG_IF_STEP,
      REG_PLL_PULL_IN,
      REG_PLL_TRACK,
      REG_FLL_GAIN,
      REG_DLL_GAIN,
      REG_LOCK_CFG,
      REG_LOCK_TIME,
      REG_PULL_IN_CFG,
      REG_CN0_CFG,
      REG_HIT_AGE,
      REG_MEAS_PERIOD,
      REG_FIFO_CFG,
      REG_START_G2,
      REG_START_SAMPLE_LO,
      REG_START_SAMPLE_HI,
      REG_START_CODE,
      REG_START_CARRIER,
      REG_POWER_FORCE,
      REG_ID
  };
  localparam logic [31:0] RW_MASK[RW_REGS] = '{
      32'h0000_01FF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h00FF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_000F,
      32'h00FF_FFFF,
      32'hFFFF_FFFF,
      32'h0000_003F,
      32'h0001_03FF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h0000_3FFF,
      32'h0
  };
  localparam logic [31:0] RW_RESET[RW_REGS] = '{
      32'h0,
      IF_STEP_RESET,
      PLL_PULL_IN_RESET,
      PLL_TRACK_RESET,
      FLL_GAIN_RESET,
      DLL_GAIN_RESET,
      LOCK_CFG_RESET,
      LOCK_TIME_RESET,
      PULL_IN_CFG_RESET,
      CN0_CFG_RESET,
      HIT_AGE_RESET,
      MEAS_PERIOD_RESET,
      FIFO_CFG_RESET,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      ID_VALUE
  };

endpackage
