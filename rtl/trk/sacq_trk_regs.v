module sacq_trk_regs (
    input  wire              fe_clk,
    input  wire              fe_rst_n,
    input  wire [      63:0] count,
    input  wire              reg_req,
    input  wire              reg_write,
    input  wire [      11:0] reg_addr,
    input  wire [      31:0] reg_wdata,
    input  wire              reg_strb_ok,
    output wire              reg_resp,
    output wire [      31:0] reg_rdata,
    output wire              reg_slverr,
    output wire [      31:0] if_step,
    output wire [      31:0] pll_pull_in,
    output wire [      31:0] pll_track,
    output wire [      31:0] fll_gain,
    output wire [      31:0] dll_gain,
    output wire [      31:0] lock_cfg,
    output wire [      31:0] lock_time,
    output wire [      31:0] pull_in_cfg,
    output wire [      31:0] cn0_cfg,
    output wire [      23:0] hit_age,
    output wire [      13:0] power_force,
    output wire              sw_start,
    output wire [       3:0] sw_start_channel,
    output wire [       9:0] sw_start_g2,
    output wire              sw_start_no_bits,
    output wire [      63:0] sw_start_sample,
    output wire [      31:0] sw_start_code,
    output wire [      31:0] sw_start_carrier,
    input  wire              sw_refused_busy,
    input  wire              sw_refused_late,
    input  wire              drop_no_channel,
    input  wire              drop_bad_prn,
    input  wire              drop_ahead,
    input  wire              drop_too_old,
    output wire [      11:0] ch_stop,
    input  wire [ 12*32-1:0] ch_status,
    input  wire [ 12*32-1:0] ch_source,
    input  wire [ 12*64-1:0] ch_start_sample,
    input  wire [ 12*64-1:0] ch_end_sample,
    input  wire [ 12*32-1:0] ch_carrier,
    input  wire [ 12*32-1:0] ch_code,
    input  wire [12*224-1:0] ch_meas,
    input  wire [      11:0] ch_lock_event,
    input  wire [      11:0] ch_sync_event,
    input  wire [      11:0] ch_loss_event,
    input  wire [      11:0] ch_overrun_event,
    input  wire [      11:0] ch_bit_valid,
    input  wire [      11:0] ch_bit,
    input  wire [ 12*16-1:0] ch_bit_index,
    output wire              irq
);

  `include "sacq_trk_defs.vh"

  localparam integer CH = TRK_CHANNELS;
  localparam integer DROP_W = 8;
  localparam integer FORCE_W = FORCE_RAM_BIT + 1;
  localparam integer FIFO_DROPPED_W = 4;
  localparam [DROP_W-1:0] DROP_MAX = {DROP_W{1'b1}};

  localparam [31:0] ID_VALUE = (TRK_ID_TAG << 24) | (TRK_CHANNELS << 8) | TRK_VERSION;
  localparam [CH-1:0] CH_ONE = 1;
  localparam integer SLOT_W = TRK_ADDR_W - TRK_CHANNEL_STRIDE_W;
  localparam [SLOT_W-1:0] CHANNEL_LIMIT = CH[SLOT_W-1:0];

  // writable bits of the registers with gaps
  localparam [31:0] LOCK_CFG_MASK = 32'h00FF_FFFF;
  localparam [31:0] CN0_CFG_MASK = 32'hFFFF_000F;
  localparam [31:0] START_G2_MASK = (1 << START_G2_NO_BITS_BIT) | ((1 << G2_W) - 1);
  localparam [31:0] MEAS_STATUS_MASK = 32'h00FF_1F1F;
  localparam [31:0] MEAS_CHIP_MASK = (1 << CHIP_W) - 1;
  localparam [31:0] MEAS_BITS_MASK = (((1 << BIT_COUNT_W) - 1) << MEAS_BITS_COUNT_LSB) | ((1 << MS_W) - 1);

  // access decode
  wire read = reg_req && !reg_write;
  wire write = reg_req && reg_write;
  wire write_ok = write && reg_strb_ok;

  wire [TRK_CHANNEL_W-1:0] cmd_channel = reg_wdata[TRK_CHANNEL_W-1:0];
  wire cmd_channel_ok = ({1'b0, cmd_channel} < CH[TRK_CHANNEL_W:0]);
  wire cmd_write = write_ok && (reg_addr == TRK_CH_CMD);
  wire cmd_accept = cmd_write && cmd_channel_ok;

  // channels
  reg [CH-1:0] busy;
  integer channel;

  always @(*) begin
    for (channel = 0; channel < CH; channel = channel + 1) begin
      busy[channel] = (ch_status[channel*32+STATUS_STATE_LSB+:2] != CH_IDLE) ||
          ch_status[channel*32+STATUS_STOPPING_BIT];
    end
  end

  wire loop_address = (reg_addr == TRK_IF_STEP) || (reg_addr == TRK_PLL_PULL_IN) ||
      (reg_addr == TRK_PLL_TRACK) || (reg_addr == TRK_FLL_GAIN) || (reg_addr == TRK_DLL_GAIN) ||
      (reg_addr == TRK_LOCK_CFG) || (reg_addr == TRK_LOCK_TIME) ||
      (reg_addr == TRK_PULL_IN_CFG) || (reg_addr == TRK_CN0_CFG);
  wire loop_refused = write_ok && loop_address && (busy != {CH{1'b0}});
  wire write_done = write_ok && !loop_refused;

  wire error = (write && !reg_strb_ok) || (cmd_write && !cmd_channel_ok) || loop_refused;

  // configuration
  reg [31:0] if_step_reg;
  reg [31:0] pll_pull_in_reg;
  reg [31:0] pll_track_reg;
  reg [31:0] fll_gain_reg;
  reg [31:0] dll_gain_reg;
  reg [31:0] lock_cfg_reg;
  reg [31:0] lock_time_reg;
  reg [31:0] pull_in_cfg_reg;
  reg [31:0] cn0_cfg_reg;
  reg [HIT_AGE_W-1:0] hit_age_reg;
  reg [31:0] meas_period_reg;
  reg [BIT_FIFO_LEVEL_W-1:0] fifo_threshold_reg;
  reg [31:0] start_g2_reg;
  reg [31:0] start_sample_lo_reg;
  reg [31:0] start_sample_hi_reg;
  reg [31:0] start_code_reg;
  reg [31:0] start_carrier_reg;
  reg [FORCE_W-1:0] power_force_reg;
  reg [IRQ_W-1:0] irq_enable_reg;

  always @(posedge fe_clk) begin
    if (!fe_rst_n) begin
      if_step_reg         <= TRK_IF_STEP_RESET;
      pll_pull_in_reg     <= PLL_PULL_IN_RESET;
      pll_track_reg       <= PLL_TRACK_RESET;
      fll_gain_reg        <= FLL_GAIN_RESET;
      dll_gain_reg        <= DLL_GAIN_RESET;
      lock_cfg_reg        <= LOCK_CFG_RESET;
      lock_time_reg       <= LOCK_TIME_RESET;
      pull_in_cfg_reg     <= PULL_IN_CFG_RESET;
      cn0_cfg_reg         <= CN0_CFG_RESET;
      hit_age_reg         <= HIT_AGE_RESET[HIT_AGE_W-1:0];
      meas_period_reg     <= MEAS_PERIOD_RESET;
      fifo_threshold_reg  <= FIFO_CFG_RESET[BIT_FIFO_LEVEL_W-1:0];
      start_g2_reg        <= 32'd0;
      start_sample_lo_reg <= 32'd0;
      start_sample_hi_reg <= 32'd0;
      start_code_reg      <= 32'd0;
      start_carrier_reg   <= 32'd0;
      power_force_reg     <= {FORCE_W{1'b0}};
      irq_enable_reg      <= {IRQ_W{1'b0}};
    end else if (write_done) begin
      case (reg_addr)
        TRK_IRQ_ENABLE:      irq_enable_reg <= reg_wdata[IRQ_W-1:0];
        TRK_IF_STEP:         if_step_reg <= reg_wdata;
        TRK_PLL_PULL_IN:     pll_pull_in_reg <= reg_wdata;
        TRK_PLL_TRACK:       pll_track_reg <= reg_wdata;
        TRK_FLL_GAIN:        fll_gain_reg <= reg_wdata;
        TRK_DLL_GAIN:        dll_gain_reg <= reg_wdata;
        TRK_LOCK_CFG:        lock_cfg_reg <= reg_wdata & LOCK_CFG_MASK;
        TRK_LOCK_TIME:       lock_time_reg <= reg_wdata;
        TRK_PULL_IN_CFG:     pull_in_cfg_reg <= reg_wdata;
        TRK_CN0_CFG:         cn0_cfg_reg <= reg_wdata & CN0_CFG_MASK;
        TRK_HIT_AGE:         hit_age_reg <= reg_wdata[HIT_AGE_W-1:0];
        TRK_MEAS_PERIOD:     meas_period_reg <= reg_wdata;
        TRK_FIFO_CFG:        fifo_threshold_reg <= reg_wdata[BIT_FIFO_LEVEL_W-1:0];
        TRK_START_G2:        start_g2_reg <= reg_wdata & START_G2_MASK;
        TRK_START_SAMPLE_LO: start_sample_lo_reg <= reg_wdata;
        TRK_START_SAMPLE_HI: start_sample_hi_reg <= reg_wdata;
        TRK_START_CODE:      start_code_reg <= reg_wdata;
        TRK_START_CARRIER:   start_carrier_reg <= reg_wdata;
        TRK_POWER_FORCE:     power_force_reg <= reg_wdata[FORCE_W-1:0];
        default:             ;
      endcase
    end
  end

  // commands, one cycle after their write
  reg sw_start_reg;
  reg [TRK_CHANNEL_W-1:0] sw_channel_reg;
  reg [CH-1:0] ch_stop_reg;
  reg meas_request_reg;

  wire cmd_stop = cmd_accept && reg_wdata[CMD_STOP_BIT];
  wire cmd_start = cmd_accept && reg_wdata[CMD_START_BIT] && !reg_wdata[CMD_STOP_BIT];

  always @(posedge fe_clk) begin
    if (!fe_rst_n) begin
      sw_start_reg     <= 1'b0;
      ch_stop_reg      <= {CH{1'b0}};
      meas_request_reg <= 1'b0;
    end else begin
      sw_start_reg     <= cmd_start;
      ch_stop_reg      <= cmd_stop ? (CH_ONE << cmd_channel) : {CH{1'b0}};
      meas_request_reg <= write_done && (reg_addr == TRK_CTRL) && reg_wdata[0];
    end
  end

  always @(posedge fe_clk) begin
    if (cmd_start) begin
      sw_channel_reg <= cmd_channel;
    end
  end

  // measurement ticks
  reg [COUNT_W-1:0] next_tick_reg;
  reg [31:0] meas_tick_reg;
  reg [COUNT_W-1:0] meas_count_reg;
  reg meas_valid_reg;

  wire period_write = write_done && (reg_addr == TRK_MEAS_PERIOD);
  reg period_written_reg;
  wire               periodic_tick = (meas_period_reg != 32'd0) && (count == next_tick_reg) &&
      !period_written_reg;
  wire tick = periodic_tick || meas_request_reg;

  // A period written at count n places the next tick at n + 1 + period. The
  // sum is formed one cycle later from the stored period, because the written
  // data comes straight from the bus clock's held register, and no tick of
  // the old schedule is taken in that cycle.
  always @(posedge fe_clk) begin
    if (!fe_rst_n) begin
      period_written_reg <= 1'b0;
    end else begin
      period_written_reg <= period_write;
    end
  end

  always @(posedge fe_clk) begin
    if (!fe_rst_n) begin
      next_tick_reg <= {{(COUNT_W - 32) {1'b0}}, MEAS_PERIOD_RESET};
    end else if (period_written_reg) begin
      next_tick_reg <= count + {{(COUNT_W - 32) {1'b0}}, meas_period_reg};
    end else if (periodic_tick) begin
      next_tick_reg <= next_tick_reg + {{(COUNT_W - 32) {1'b0}}, meas_period_reg};
    end
  end

  always @(posedge fe_clk) begin
    if (!fe_rst_n) begin
      meas_tick_reg  <= 32'd0;
      meas_count_reg <= {COUNT_W{1'b0}};
      meas_valid_reg <= 1'b0;
    end else if (tick) begin
      meas_tick_reg  <= meas_tick_reg + 1'b1;
      meas_count_reg <= count;
      meas_valid_reg <= 1'b1;
    end
  end

  // The latched bank has no reset. Its reads give 0 until the first tick.
  reg [CH*32-1:0] meas_status_reg;
  reg [CH*MEAS_W-1:0] meas_reg;

  always @(posedge fe_clk) begin
    if (tick) begin
      meas_status_reg <= ch_status;
      meas_reg        <= ch_meas;
    end
  end

  // bit fifo
  wire [ENTRY_W-1:0] fifo_head;
  wire [BIT_FIFO_LEVEL_W-1:0] fifo_level;
  wire fifo_empty;
  wire fifo_level_event;
  wire [FIFO_DROPPED_W-1:0] fifo_dropped;

  wire pop_write = write_ok && (reg_addr == TRK_BIT_POP);
  wire pop_empty = pop_write && fifo_empty;

  sacq_trk_bit_fifo u_bit_fifo (
      .fe_clk     (fe_clk),
      .fe_rst_n   (fe_rst_n),
      .push_valid (ch_bit_valid),
      .push_bit   (ch_bit),
      .push_index (ch_bit_index),
      .pop        (pop_write),
      .threshold  (fifo_threshold_reg),
      .head       (fifo_head),
      .level      (fifo_level),
      .empty      (fifo_empty),
      .level_event(fifo_level_event),
      .dropped    (fifo_dropped)
  );

  wire fifo_drop = (fifo_dropped != {FIFO_DROPPED_W{1'b0}});

  // sticky status, an event wins over a clear in the same cycle
  reg [IRQ_W-1:0] irq_status_reg;
  reg [FLAG_W-1:0] flags_reg;
  reg irq_reg;

  wire [IRQ_W-1:0] irq_set;
  assign irq_set[IRQ_LOCK] = |ch_lock_event;
  assign irq_set[IRQ_BIT_SYNC] = |ch_sync_event;
  assign irq_set[IRQ_LOSS] = |ch_loss_event;
  assign irq_set[IRQ_MEAS] = tick;
  assign irq_set[IRQ_FIFO_LEVEL] = fifo_level_event;
  assign irq_set[IRQ_FIFO_FULL] = fifo_drop;
  assign irq_set[IRQ_HIT_DROP] = drop_no_channel || drop_bad_prn || drop_ahead || drop_too_old;
  assign irq_set[IRQ_OVERRUN] = |ch_overrun_event;
  assign irq_set[IRQ_START_ERROR] = sw_refused_busy || sw_refused_late;

  wire [FLAG_W-1:0] flag_set;
  assign flag_set[FLAG_NO_CHANNEL] = drop_no_channel;
  assign flag_set[FLAG_BAD_PRN] = drop_bad_prn;
  assign flag_set[FLAG_AHEAD] = drop_ahead;
  assign flag_set[FLAG_TOO_OLD] = drop_too_old;
  assign flag_set[FLAG_START_LATE] = sw_refused_late;
  assign flag_set[FLAG_START_BUSY] = sw_refused_busy;
  assign flag_set[FLAG_FIFO_FULL] = fifo_drop;
  assign flag_set[FLAG_POP_EMPTY] = pop_empty;

  wire irq_clear = write_done && (reg_addr == TRK_IRQ_STATUS);
  wire flags_clear = write_done && (reg_addr == TRK_FLAGS);

  always @(posedge fe_clk) begin
    if (!fe_rst_n) begin
      irq_status_reg <= {IRQ_W{1'b0}};
      flags_reg      <= {FLAG_W{1'b0}};
      irq_reg        <= 1'b0;
    end else begin
      irq_status_reg <= (irq_status_reg & ~(irq_clear ? reg_wdata[IRQ_W-1:0] : {IRQ_W{1'b0}})) |
          irq_set;
      flags_reg <= (flags_reg & ~(flags_clear ? reg_wdata[FLAG_W-1:0] : {FLAG_W{1'b0}})) | flag_set;
      irq_reg <= |(irq_status_reg & irq_enable_reg);
    end
  end

  // drop counters, saturating, an increment wins over a clearing write
  reg [4*DROP_W-1:0] drop_counts_reg;
  reg [DROP_W-1:0] fifo_drops_reg;

  wire drops_clear = write_done && (reg_addr == TRK_DROP_COUNTS);
  wire fifo_drops_clear = write_done && (reg_addr == TRK_FIFO_DROPS);
  wire [3:0] drop_event = {drop_too_old, drop_ahead, drop_bad_prn, drop_no_channel};

  genvar reason;
  generate
    for (reason = 0; reason < 4; reason = reason + 1) begin : g_drop
      wire [DROP_W-1:0] held = drops_clear ? {DROP_W{1'b0}} : drop_counts_reg[reason*DROP_W+:DROP_W];

      always @(posedge fe_clk) begin
        if (!fe_rst_n) begin
          drop_counts_reg[reason*DROP_W+:DROP_W] <= {DROP_W{1'b0}};
        end else if (drop_event[reason] && (held != DROP_MAX)) begin
          drop_counts_reg[reason*DROP_W+:DROP_W] <= held + 1'b1;
        end else begin
          drop_counts_reg[reason*DROP_W+:DROP_W] <= held;
        end
      end
    end
  endgenerate

  wire [DROP_W-1:0] fifo_drops_held = fifo_drops_clear ? {DROP_W{1'b0}} : fifo_drops_reg;
  wire [DROP_W:0] fifo_drops_sum = {1'b0, fifo_drops_held} +
      {{(DROP_W + 1 - FIFO_DROPPED_W) {1'b0}}, fifo_dropped};

  always @(posedge fe_clk) begin
    if (!fe_rst_n) begin
      fifo_drops_reg <= {DROP_W{1'b0}};
    end else begin
      fifo_drops_reg <= fifo_drops_sum[DROP_W] ? DROP_MAX : fifo_drops_sum[DROP_W-1:0];
    end
  end

  // live count, its high half copied by a read of the low half
  reg [31:0] count_hi_reg;

  always @(posedge fe_clk) begin
    if (!fe_rst_n) begin
      count_hi_reg <= 32'd0;
    end else if (read && (reg_addr == TRK_COUNT_LO)) begin
      count_hi_reg <= count[63:32];
    end
  end

  // channel registers
  wire [TRK_ADDR_W-1:0] channel_address = reg_addr - TRK_CHANNEL_BASE;
  wire [SLOT_W-1:0] channel_slot = channel_address[TRK_ADDR_W-1:TRK_CHANNEL_STRIDE_W];
  wire channel_space = (reg_addr >= TRK_CHANNEL_BASE) && (channel_slot < CHANNEL_LIMIT);
  wire [TRK_CHANNEL_W-1:0] channel_index = channel_slot[TRK_CHANNEL_W-1:0];
  wire [TRK_CHANNEL_STRIDE_W-1:0] offset = channel_address[TRK_CHANNEL_STRIDE_W-1:0];

  reg [31:0] channel_data;

  always @(*) begin
    channel_data = 32'd0;
    for (channel = 0; channel < CH; channel = channel + 1) begin
      if (channel_index == channel[TRK_CHANNEL_W-1:0]) begin
        case (offset)
          CH_STATUS_OFFSET: channel_data = ch_status[channel*32+:32];
          CH_SOURCE_OFFSET: channel_data = ch_source[channel*32+:32];
          CH_START_LO_OFFSET: channel_data = ch_start_sample[channel*COUNT_W+:32];
          CH_START_HI_OFFSET: channel_data = ch_start_sample[channel*COUNT_W+32+:32];
          CH_END_LO_OFFSET: channel_data = ch_end_sample[channel*COUNT_W+:32];
          CH_END_HI_OFFSET: channel_data = ch_end_sample[channel*COUNT_W+32+:32];
          CH_CARRIER_OFFSET: channel_data = ch_carrier[channel*STEP_W+:32];
          CH_CODE_OFFSET: channel_data = ch_code[channel*STEP_W+:32];
          MEAS_STATUS_OFFSET: channel_data = meas_status_reg[channel*32+:32] & MEAS_STATUS_MASK;
          MEAS_CHIP_OFFSET:
          channel_data = meas_reg[channel*MEAS_W+MEAS_CHIP_LSB+:32] & MEAS_CHIP_MASK;
          MEAS_CODE_FRAC_OFFSET: channel_data = meas_reg[channel*MEAS_W+MEAS_FRAC_LSB+:32];
          MEAS_EPOCHS_OFFSET: channel_data = meas_reg[channel*MEAS_W+MEAS_EPOCHS_LSB+:32];
          MEAS_BITS_OFFSET:
          channel_data = meas_reg[channel*MEAS_W+MEAS_BITS_LSB+:32] & MEAS_BITS_MASK;
          MEAS_CYCLES_OFFSET: channel_data = meas_reg[channel*MEAS_W+MEAS_CYCLES_LSB+:32];
          MEAS_PHASE_OFFSET: channel_data = meas_reg[channel*MEAS_W+MEAS_PHASE_LSB+:32];
          MEAS_CARRIER_OFFSET: channel_data = meas_reg[channel*MEAS_W+MEAS_CARRIER_LSB+:32];
          default: channel_data = 32'd0;
        endcase
        if (!meas_valid_reg && offset[TRK_CHANNEL_STRIDE_W-1]) begin
          channel_data = 32'd0;
        end
      end
    end
  end

  // read mux
  reg [31:0] read_data;

  always @(*) begin
    read_data = 32'd0;
    case (reg_addr)
      TRK_ID: read_data = ID_VALUE;
      TRK_STATUS: begin
        read_data[CH-1:0] = busy;
        read_data[16+:BIT_FIFO_LEVEL_W] = fifo_level;
      end
      TRK_IRQ_STATUS: read_data[IRQ_W-1:0] = irq_status_reg;
      TRK_IRQ_ENABLE: read_data[IRQ_W-1:0] = irq_enable_reg;
      TRK_IF_STEP: read_data = if_step_reg;
      TRK_PLL_PULL_IN: read_data = pll_pull_in_reg;
      TRK_PLL_TRACK: read_data = pll_track_reg;
      TRK_FLL_GAIN: read_data = fll_gain_reg;
      TRK_DLL_GAIN: read_data = dll_gain_reg;
      TRK_LOCK_CFG: read_data = lock_cfg_reg;
      TRK_LOCK_TIME: read_data = lock_time_reg;
      TRK_PULL_IN_CFG: read_data = pull_in_cfg_reg;
      TRK_CN0_CFG: read_data = cn0_cfg_reg;
      TRK_HIT_AGE: read_data[HIT_AGE_W-1:0] = hit_age_reg;
      TRK_MEAS_PERIOD: read_data = meas_period_reg;
      TRK_FIFO_CFG: read_data[BIT_FIFO_LEVEL_W-1:0] = fifo_threshold_reg;
      TRK_FLAGS: read_data[FLAG_W-1:0] = flags_reg;
      TRK_DROP_COUNTS: read_data = drop_counts_reg;
      TRK_FIFO_DROPS: read_data[DROP_W-1:0] = fifo_drops_reg;
      TRK_START_G2: read_data = start_g2_reg;
      TRK_START_SAMPLE_LO: read_data = start_sample_lo_reg;
      TRK_START_SAMPLE_HI: read_data = start_sample_hi_reg;
      TRK_START_CODE: read_data = start_code_reg;
      TRK_START_CARRIER: read_data = start_carrier_reg;
      TRK_POWER_FORCE: read_data[FORCE_W-1:0] = power_force_reg;
      TRK_BIT_DATA: read_data = fifo_head;
      TRK_MEAS_TICK: read_data = meas_tick_reg;
      TRK_MEAS_COUNT_LO: read_data = meas_count_reg[31:0];
      TRK_MEAS_COUNT_HI: read_data = meas_count_reg[63:32];
      TRK_COUNT_LO: read_data = count[31:0];
      TRK_COUNT_HI: read_data = count_hi_reg;
      default: begin
        if (channel_space) begin
          read_data = channel_data;
        end
      end
    endcase
  end

  // response, one cycle after the request
  reg resp_reg;
  reg [31:0] rdata_reg;
  reg slverr_reg;

  always @(posedge fe_clk) begin
    if (!fe_rst_n) begin
      resp_reg <= 1'b0;
    end else begin
      resp_reg <= reg_req;
    end
  end

  always @(posedge fe_clk) begin
    if (reg_req) begin
      rdata_reg  <= read ? read_data : 32'd0;
      slverr_reg <= error;
    end
  end

  assign reg_resp = resp_reg;
  assign reg_rdata = rdata_reg;
  assign reg_slverr = slverr_reg;

  // outputs
  assign if_step = if_step_reg;
  assign pll_pull_in = pll_pull_in_reg;
  assign pll_track = pll_track_reg;
  assign fll_gain = fll_gain_reg;
  assign dll_gain = dll_gain_reg;
  assign lock_cfg = lock_cfg_reg;
  assign lock_time = lock_time_reg;
  assign pull_in_cfg = pull_in_cfg_reg;
  assign cn0_cfg = cn0_cfg_reg;
  assign hit_age = hit_age_reg;
  assign power_force = power_force_reg;
  assign sw_start = sw_start_reg;
  assign sw_start_channel = sw_channel_reg;
  assign sw_start_g2 = start_g2_reg[G2_W-1:0];
  assign sw_start_no_bits = start_g2_reg[START_G2_NO_BITS_BIT];
  assign sw_start_sample = {start_sample_hi_reg, start_sample_lo_reg};
  assign sw_start_code = start_code_reg;
  assign sw_start_carrier = start_carrier_reg;
  assign ch_stop = ch_stop_reg;
  assign irq = irq_reg;

endmodule
