module sacq_trk_channel (
    input  wire         fe_gclk,
    input  wire         fe_rst_n,
    input  wire [ 63:0] count,
    input  wire         count_valid,
    input  wire [  1:0] sample,
    input  wire         start_valid,
    input  wire [219:0] start_data,
    input  wire         stop,
    output wire         busy,
    output wire         idle,
    output wire         req,
    output wire [  1:0] req_kind,
    output wire [116:0] dump,
    output wire [ 31:0] seed_doppler,
    output wire         seed_no_bits,
    input  wire         take,
    input  wire         done,
    input  wire         res_valid,
    input  wire [102:0] res_data,
    output reg  [ 31:0] status,
    output wire [ 31:0] source,
    output wire [ 63:0] start_sample,
    output wire [ 63:0] end_sample,
    output wire [ 31:0] carrier,
    output wire [ 31:0] code,
    output reg  [223:0] meas,
    output wire         lock_event,
    output wire         sync_event,
    output wire         loss_event,
    output wire         overrun_event,
    output wire         bit_valid,
    output wire         bit_value,
    output wire [ 15:0] bit_index
);

  `include "sacq_trk_defs.vh"

  localparam integer WORD_W = 32;
  localparam integer STATE_W = 3;
  localparam integer LAG_W = $clog2(UPDATE_LAG);
  localparam integer PRODUCT_W = 4;
  localparam integer MS_DIFF_W = MS_W + 1;

  localparam [STATE_W-1:0] STATE_IDLE = 3'd0;
  localparam [STATE_W-1:0] STATE_STARTING = 3'd1;
  localparam [STATE_W-1:0] STATE_ARMED = 3'd2;
  localparam [STATE_W-1:0] STATE_RUNNING = 3'd3;
  localparam [STATE_W-1:0] STATE_STOPPING = 3'd4;

  localparam integer LAG_LAST_VALUE = UPDATE_LAG - 1;
  localparam integer LAST_MS_VALUE = MS_PER_BIT - 1;
  localparam [LAG_W-1:0] LAG_LAST = LAG_LAST_VALUE[LAG_W-1:0];
  localparam [LAG_W-1:0] LAG_ONE = 1;
  localparam [CHIP_W-1:0] LAST_CHIP = CODE_LAST_CHIP[CHIP_W-1:0];
  localparam [MS_W-1:0] LAST_MS = LAST_MS_VALUE[MS_W-1:0];
  localparam [MS_W-1:0] MS_WRAP = MS_PER_BIT[MS_W-1:0];
  localparam [GEN_W-1:0] GEN_ONE = 1;

  // start fields
  wire [G2_W-1:0] start_g2 = start_data[START_G2_LSB+:G2_W];
  wire [COUNT_W-1:0] start_t = start_data[START_SAMPLE_LSB+:COUNT_W];
  wire [PHASE_W-1:0] start_frac = start_data[START_FRAC_LSB+:PHASE_W];
  wire [STEP_W-1:0] start_carrier = start_data[START_CARRIER_LSB+:STEP_W];
  wire [STEP_W-1:0] start_code = start_data[START_CODE_LSB+:STEP_W];
  wire [STEP_W-1:0] start_doppler = start_data[START_DOPPLER_LSB+:STEP_W];
  wire [PRN_W-1:0] start_prn = start_data[START_PRN_LSB+:PRN_W];
  wire [SEQ_W-1:0] start_seq = start_data[START_SEQ_LSB+:SEQ_W];
  wire start_software = start_data[START_SOFTWARE_BIT];
  wire start_no_bits = start_data[START_NO_BITS_BIT];

  // state
  reg [STATE_W-1:0] state_reg;
  reg [LAG_W-1:0] lag_timer_reg;
  reg commit_wait_reg;
  reg [COUNT_W-1:0] start_sample_reg;
  reg [COUNT_W-1:0] end_sample_reg;
  reg loss_event_reg;

  wire state_idle = state_reg == STATE_IDLE;
  wire state_starting = state_reg == STATE_STARTING;
  wire state_armed = state_reg == STATE_ARMED;
  wire state_running = state_reg == STATE_RUNNING;
  wire state_stopping = state_reg == STATE_STOPPING;

  wire [COUNT_W-1:0] count_next = count + 1'b1;

  // A lost channel is idle with its clock stopped and its pulse registers
  // set, so they count only in the cycle of its commit sample (CH_END), and
  // a stop in that cycle discards the loss.
  wire pulses_current = !state_idle || (count == end_sample_reg);
  wire lost_now = state_idle && loss_event_reg && pulses_current;

  wire start_accept = start_valid && state_idle;
  wire stop_accept = stop && (state_starting || state_armed || state_running || lost_now);
  wire sample_step = state_running && !stop;
  wire idle_now = state_idle && !stop_accept;
  wire lag_end = lag_timer_reg == LAG_ONE;

  // engine handshake
  reg req_reg;
  reg [REQ_KIND_W-1:0] req_kind_reg;
  reg stop_wanted_reg;

  wire req_dump = req_reg && (req_kind_reg == REQ_DUMP);
  wire req_start = req_reg && (req_kind_reg == REQ_START);
  wire req_end = req_dump ? take : (req_reg && done);
  wire seeded = state_starting && req_start && done;
  wire seed_late = seeded && (count_next > start_sample_reg);
  wire arm_reached = count_valid && (count_next == start_sample_reg);

  // carrier and code oscillators
  reg [PHASE_W-1:0] phase_reg;
  reg [PHASE_W-1:0] cycles_reg;
  reg [CHIP_W-1:0] chip_reg;
  reg [PHASE_W-1:0] frac_reg;
  reg [STEP_W-1:0] carrier_reg;
  reg [STEP_W-1:0] code_reg;
  reg steps_due_reg;
  reg [RES_W-1:0] pending_reg;

  // The commit sample takes its steps from the pending result, and they load
  // at the end of its cycle, so a stop in that cycle keeps the old steps.
  wire steps_commit = steps_due_reg && !stop;
  wire [STEP_W-1:0] carrier_step = steps_commit ? pending_reg[RES_CARRIER_LSB+:STEP_W] : carrier_reg;
  wire [STEP_W-1:0] code_step = steps_commit ? pending_reg[RES_CODE_LSB+:STEP_W] : code_reg;

  wire [PHASE_W:0] phase_sum = {1'b0, phase_reg} + {1'b0, carrier_step};
  wire [PHASE_W:0] frac_sum = {1'b0, frac_reg} + {1'b0, code_step};
  wire chip_advance = sample_step && frac_sum[PHASE_W];
  wire epoch = chip_advance && (chip_reg == LAST_CHIP);

  // code replicas, a chip bit of 1 is the value -1
  wire late_chip;
  wire prompt_chip;
  wire early_chip;

  sacq_trk_code_gen u_code_gen (
      .clk       (fe_gclk),
      .load      (start_accept),
      .g2_initial(start_g2),
      .advance   (chip_advance),
      .late      (late_chip),
      .prompt    (prompt_chip),
      .early     (early_chip)
  );

  wire second_half = frac_reg[PHASE_W-1];
  wire early_bit = second_half ? early_chip : prompt_chip;
  wire late_bit = second_half ? prompt_chip : late_chip;

  // mixing with the 3-bit tables
  wire [2:0] phase_top = phase_reg[PHASE_W-1:PHASE_W-3];
  wire sample_negative = sample[1];
  wire [PRODUCT_W-1:0] level = sample[0] ? 4'd3 : 4'd1;
  wire cos_negative = phase_top[2] ^ phase_top[1];
  wire cos_double = !(phase_top[1] ^ phase_top[0]);
  wire sin_negative = phase_top[2];
  wire sin_double = phase_top[1] ^ phase_top[0];
  wire [PRODUCT_W-1:0] i_level = cos_double ? level << 1 : level;
  wire [PRODUCT_W-1:0] q_level = sin_double ? level << 1 : level;
  wire i_negative = sample_negative ^ cos_negative;
  wire q_negative = !(sample_negative ^ sin_negative);

  function [ACC_W-1:0] product;
    input [PRODUCT_W-1:0] magnitude;
    input negative;
    reg [ACC_W-1:0] wide;
    begin
      wide = {{(ACC_W - PRODUCT_W) {1'b0}}, magnitude};
      product = negative ? -wide : wide;
    end
  endfunction

  // accumulators
  reg  [ACC_W-1:0] ie_reg;
  reg  [ACC_W-1:0] qe_reg;
  reg  [ACC_W-1:0] ip_reg;
  reg  [ACC_W-1:0] qp_reg;
  reg  [ACC_W-1:0] il_reg;
  reg  [ACC_W-1:0] ql_reg;

  wire [ACC_W-1:0] ie_next = ie_reg + product(i_level, i_negative ^ early_bit);
  wire [ACC_W-1:0] qe_next = qe_reg + product(q_level, q_negative ^ early_bit);
  wire [ACC_W-1:0] ip_next = ip_reg + product(i_level, i_negative ^ prompt_chip);
  wire [ACC_W-1:0] qp_next = qp_reg + product(q_level, q_negative ^ prompt_chip);
  wire [ACC_W-1:0] il_next = il_reg + product(i_level, i_negative ^ late_bit);
  wire [ACC_W-1:0] ql_next = ql_reg + product(q_level, q_negative ^ late_bit);

  always @(posedge fe_gclk) begin
    if (start_accept || epoch) begin
      ie_reg <= {ACC_W{1'b0}};
      qe_reg <= {ACC_W{1'b0}};
      ip_reg <= {ACC_W{1'b0}};
      qp_reg <= {ACC_W{1'b0}};
      il_reg <= {ACC_W{1'b0}};
      ql_reg <= {ACC_W{1'b0}};
    end else if (sample_step) begin
      ie_reg <= ie_next;
      qe_reg <= qe_next;
      ip_reg <= ip_next;
      qp_reg <= qp_next;
      il_reg <= il_next;
      ql_reg <= ql_next;
    end
  end

  // period counters
  reg [EPOCH_W-1:0] epochs_reg;
  reg [MS_W-1:0] period_ms_reg;
  reg [GEN_W-1:0] generation_reg;

  wire [MS_W-1:0] period_ms_next = (period_ms_reg == LAST_MS) ? {MS_W{1'b0}} : period_ms_reg + 1'b1;

  // dump register
  reg [DUMP_W-1:0] dump_reg;

  always @(posedge fe_gclk) begin
    if (epoch) begin
      dump_reg <= {
        period_ms_reg, generation_reg, ql_next, il_next, qp_next, ip_next, qe_next, ie_next
      };
    end
  end

  // results
  reg pending_valid_reg;

  wire res_match = res_data[RES_GEN_LSB+:GEN_W] == generation_reg;
  wire res_accept = res_valid && res_match && state_running && commit_wait_reg;
  wire commit_now = sample_step && commit_wait_reg && lag_end;
  // a result that lands at the commit edge is used directly
  wire [RES_W-1:0] commit_data = res_accept ? res_data : pending_reg;
  wire results_ready = pending_valid_reg || res_accept;
  wire commit_apply = commit_now && results_ready;
  wire commit_missing = commit_now && !results_ready;

  wire commit_track = commit_data[RES_TRACK_BIT];
  wire commit_lock = commit_data[RES_LOCK_BIT];
  wire commit_sync = commit_data[RES_SYNC_BIT];
  wire [MS_W-1:0] commit_position = commit_data[RES_POSITION_LSB+:MS_W];
  wire [CN0_W-1:0] commit_cn0 = commit_data[RES_CN0_LSB+:CN0_W];
  wire commit_loss = commit_data[RES_LOSS_BIT];
  wire commit_bit_valid = commit_data[RES_BIT_VALID_BIT];
  wire commit_bit = commit_data[RES_BIT_BIT];
  wire [BIT_INDEX_W-1:0] commit_index = commit_data[RES_INDEX_LSB+:BIT_INDEX_W];
  wire commit_lost = commit_apply && commit_loss;

  always @(posedge fe_gclk) begin
    if (!fe_rst_n) begin
      pending_valid_reg <= 1'b0;
    end else if (start_accept || stop_accept || commit_now) begin
      pending_valid_reg <= 1'b0;
    end else if (res_accept) begin
      pending_valid_reg <= 1'b1;
    end
  end

  always @(posedge fe_gclk) begin
    if (res_accept) begin
      pending_reg <= res_data;
    end
  end

  // channel state
  always @(posedge fe_gclk) begin
    if (!fe_rst_n) begin
      state_reg <= STATE_IDLE;
    end else if (start_accept) begin
      state_reg <= STATE_STARTING;
    end else if (stop_accept) begin
      state_reg <= STATE_STOPPING;
    end else if (seeded) begin
      state_reg <= seed_late || arm_reached ? STATE_RUNNING : STATE_ARMED;
    end else if (state_armed && arm_reached) begin
      state_reg <= STATE_RUNNING;
    end else if (commit_lost || (state_stopping && lag_end)) begin
      state_reg <= STATE_IDLE;
    end
  end

  // One timer counts the lag to a commit and to the end of a stop. A period
  // is far longer than the lag, so the two never overlap.
  always @(posedge fe_gclk) begin
    if (!fe_rst_n) begin
      lag_timer_reg   <= {LAG_W{1'b0}};
      commit_wait_reg <= 1'b0;
    end else if (start_accept) begin
      lag_timer_reg   <= {LAG_W{1'b0}};
      commit_wait_reg <= 1'b0;
    end else if (stop_accept) begin
      lag_timer_reg   <= LAG_LAST;
      commit_wait_reg <= 1'b0;
    end else if (epoch) begin
      lag_timer_reg   <= LAG_LAST;
      commit_wait_reg <= 1'b1;
    end else begin
      if (lag_timer_reg != {LAG_W{1'b0}}) begin
        lag_timer_reg <= lag_timer_reg - 1'b1;
      end
      if (commit_now) begin
        commit_wait_reg <= 1'b0;
      end
    end
  end

  // requests to the loop engine, each held until its take or done
  always @(posedge fe_gclk) begin
    if (!fe_rst_n) begin
      req_reg         <= 1'b0;
      req_kind_reg    <= REQ_DUMP;
      stop_wanted_reg <= 1'b0;
    end else if (start_accept) begin
      req_reg         <= 1'b1;
      req_kind_reg    <= REQ_START;
      stop_wanted_reg <= 1'b0;
    end else if (stop_accept) begin
      if (req_reg && !req_end) begin
        stop_wanted_reg <= 1'b1;
      end else begin
        req_reg      <= 1'b1;
        req_kind_reg <= REQ_STOP;
      end
    end else if (epoch) begin
      req_reg      <= 1'b1;
      req_kind_reg <= REQ_DUMP;
    end else if (req_end) begin
      if (stop_wanted_reg) begin
        req_reg         <= 1'b1;
        req_kind_reg    <= REQ_STOP;
        stop_wanted_reg <= 1'b0;
      end else begin
        req_reg <= 1'b0;
      end
    end
  end

  // start values and source
  reg [G2_W-1:0] source_g2_reg;
  reg source_software_reg;
  reg source_no_bits_reg;
  reg [SEQ_W-1:0] source_seq_reg;
  reg [PRN_W-1:0] source_prn_reg;
  reg [STEP_W-1:0] seed_doppler_reg;
  reg overrun_reg;

  always @(posedge fe_gclk) begin
    if (!fe_rst_n) begin
      source_g2_reg       <= {G2_W{1'b0}};
      source_software_reg <= 1'b0;
      source_no_bits_reg  <= 1'b0;
      source_seq_reg      <= {SEQ_W{1'b0}};
      source_prn_reg      <= {PRN_W{1'b0}};
      start_sample_reg    <= {COUNT_W{1'b0}};
      seed_doppler_reg    <= {STEP_W{1'b0}};
      generation_reg      <= {GEN_W{1'b0}};
    end else if (start_accept) begin
      source_g2_reg       <= start_g2;
      source_software_reg <= start_software;
      source_no_bits_reg  <= start_no_bits;
      source_seq_reg      <= start_seq;
      source_prn_reg      <= start_prn;
      start_sample_reg    <= start_t;
      seed_doppler_reg    <= start_doppler;
      generation_reg      <= generation_reg + GEN_ONE;
    end
  end

  always @(posedge fe_gclk) begin
    if (!fe_rst_n) begin
      end_sample_reg <= {COUNT_W{1'b0}};
    end else if (stop_accept) begin
      end_sample_reg <= count;
    end else if (commit_lost) begin
      end_sample_reg <= count_next;
    end
  end

  wire dump_overrun = epoch && req_dump && !take;
  wire overrun_now = dump_overrun || commit_missing || seed_late;

  always @(posedge fe_gclk) begin
    if (!fe_rst_n) begin
      overrun_reg <= 1'b0;
    end else if (start_accept) begin
      overrun_reg <= 1'b0;
    end else if (overrun_now) begin
      overrun_reg <= 1'b1;
    end
  end

  // oscillators: start values until count T, then one step per sample
  always @(posedge fe_gclk) begin
    if (start_accept) begin
      phase_reg  <= {PHASE_W{1'b0}};
      cycles_reg <= {PHASE_W{1'b0}};
      chip_reg   <= {CHIP_W{1'b0}};
      frac_reg   <= start_frac;
    end else if (sample_step) begin
      phase_reg  <= phase_sum[PHASE_W-1:0];
      cycles_reg <= cycles_reg + {{(PHASE_W - 1) {1'b0}}, phase_sum[PHASE_W]};
      frac_reg   <= frac_sum[PHASE_W-1:0];
      if (chip_advance) begin
        chip_reg <= (chip_reg == LAST_CHIP) ? {CHIP_W{1'b0}} : chip_reg + 1'b1;
      end
    end
  end

  always @(posedge fe_gclk) begin
    if (start_accept) begin
      carrier_reg <= start_carrier;
      code_reg    <= start_code;
    end else if (steps_commit) begin
      carrier_reg <= carrier_step;
      code_reg    <= code_step;
    end
  end

  // committed loop outputs
  reg track_reg;
  reg lock_reg;
  reg sync_reg;
  reg [MS_W-1:0] position_reg;
  reg [CN0_W-1:0] cn0_reg;

  always @(posedge fe_gclk) begin
    if (!fe_rst_n || start_accept) begin
      track_reg    <= 1'b0;
      lock_reg     <= 1'b0;
      sync_reg     <= 1'b0;
      position_reg <= {MS_W{1'b0}};
      cn0_reg      <= {CN0_W{1'b0}};
    end else if (commit_apply) begin
      track_reg    <= commit_track;
      lock_reg     <= commit_lock;
      sync_reg     <= commit_sync;
      position_reg <= commit_position;
      cn0_reg      <= commit_cn0;
    end
  end

  // epochs, millisecond in the bit and bits since bit sync
  reg [MS_W-1:0] bit_ms_reg;
  reg [BIT_COUNT_W-1:0] bit_count_reg;

  wire sync_commit = commit_apply && commit_sync && !sync_reg;
  wire [MS_DIFF_W-1:0] ms_difference = {1'b0, period_ms_reg} - {1'b0, commit_position};
  wire [MS_W-1:0] ms_wrapped = ms_difference[MS_W-1:0] + MS_WRAP;
  wire [MS_W-1:0] sync_ms = ms_difference[MS_DIFF_W-1] ? ms_wrapped : ms_difference[MS_W-1:0];
  wire bit_wraps = bit_ms_reg == LAST_MS;

  always @(posedge fe_gclk) begin
    if (start_accept) begin
      epochs_reg    <= {EPOCH_W{1'b0}};
      period_ms_reg <= {MS_W{1'b0}};
      bit_ms_reg    <= {MS_W{1'b0}};
      bit_count_reg <= {BIT_COUNT_W{1'b0}};
    end else if (sync_commit) begin
      bit_ms_reg    <= sync_ms;
      bit_count_reg <= {{(BIT_COUNT_W - 1) {1'b0}}, period_ms_reg == commit_position};
    end else if (epoch) begin
      epochs_reg    <= epochs_reg + 1'b1;
      period_ms_reg <= period_ms_next;
      if (sync_reg) begin
        bit_ms_reg <= bit_wraps ? {MS_W{1'b0}} : bit_ms_reg + 1'b1;
        if (bit_wraps) begin
          bit_count_reg <= bit_count_reg + 1'b1;
        end
      end
    end
  end

  // events and bit entries, pulsed in the cycle of the commit sample
  reg lock_event_reg;
  reg sync_event_reg;
  reg overrun_event_reg;
  reg bit_valid_reg;
  reg bit_value_reg;
  reg [BIT_INDEX_W-1:0] bit_index_reg;

  always @(posedge fe_gclk) begin
    if (!fe_rst_n) begin
      lock_event_reg    <= 1'b0;
      sync_event_reg    <= 1'b0;
      loss_event_reg    <= 1'b0;
      overrun_event_reg <= 1'b0;
      bit_valid_reg     <= 1'b0;
      steps_due_reg     <= 1'b0;
    end else begin
      lock_event_reg    <= commit_apply && commit_track && !track_reg;
      sync_event_reg    <= sync_commit;
      loss_event_reg    <= commit_lost;
      overrun_event_reg <= overrun_now;
      bit_valid_reg     <= commit_apply && commit_bit_valid;
      steps_due_reg     <= commit_apply && !commit_loss;
    end
  end

  always @(posedge fe_gclk) begin
    if (commit_apply && commit_bit_valid) begin
      bit_value_reg <= commit_bit;
      bit_index_reg <= commit_index;
    end
  end

  // A stop in the cycle of a commit sample discards that commit, so its
  // pulses are masked here, one edge after they were loaded.
  wire discard = stop && (state_running || lost_now);

  assign lock_event    = lock_event_reg && pulses_current && !discard;
  assign sync_event    = sync_event_reg && pulses_current && !discard;
  assign loss_event    = loss_event_reg && pulses_current && !discard;
  assign overrun_event = overrun_event_reg && pulses_current;
  assign bit_valid     = bit_valid_reg && pulses_current && !discard;
  assign bit_value     = bit_value_reg;
  assign bit_index     = bit_index_reg;

  // engine ports
  assign req           = req_reg;
  assign req_kind      = req_kind_reg;
  assign dump          = dump_reg;
  assign seed_doppler  = seed_doppler_reg;
  assign seed_no_bits  = source_no_bits_reg;

  // clock enable and handoff
  assign busy          = !idle_now || req_reg;
  assign idle          = idle_now;

  // status as the cycle's sample sees it, a stop in this cycle included
  wire running_now = sample_step;
  wire stopping_now = state_stopping || stop_accept;
  wire [1:0] state_field = !running_now ? ((state_starting || state_armed) && !stop ? CH_ARMED : CH_IDLE) :
      (track_reg ? CH_TRACK : CH_PULL_IN);

  always @(*) begin
    status = {WORD_W{1'b0}};
    status[STATUS_STATE_LSB+:2] = state_field;
    status[STATUS_STOPPING_BIT] = stopping_now;
    status[STATUS_LOCK_BIT] = running_now && lock_reg;
    status[STATUS_SYNC_BIT] = running_now && sync_reg;
    status[STATUS_OVERRUN_BIT] = overrun_reg;
    status[STATUS_POSITION_LSB+:MS_W] = running_now ? position_reg : {MS_W{1'b0}};
    status[STATUS_CN0_LSB+:CN0_W] = running_now ? cn0_reg : {CN0_W{1'b0}};
    status[STATUS_GEN_LSB+:GEN_W] = generation_reg;
  end

  assign source = {
    source_prn_reg, source_seq_reg, 4'b0000, source_no_bits_reg, source_software_reg, source_g2_reg
  };
  assign start_sample = start_sample_reg;
  assign end_sample = end_sample_reg;
  assign carrier = idle_now ? {STEP_W{1'b0}} : carrier_step;
  assign code = idle_now ? {STEP_W{1'b0}} : code_step;

  // measurement of the cycle's sample
  always @(*) begin
    meas = {MEAS_W{1'b0}};
    if (running_now) begin
      meas[MEAS_CHIP_LSB+:CHIP_W] = chip_reg;
      meas[MEAS_FRAC_LSB+:PHASE_W] = frac_reg;
      meas[MEAS_EPOCHS_LSB+:EPOCH_W] = epochs_reg;
      if (sync_reg) begin
        meas[MEAS_BITS_LSB+:MS_W] = bit_ms_reg;
        meas[MEAS_BITS_LSB+MEAS_BITS_COUNT_LSB+:BIT_COUNT_W] = bit_count_reg;
      end
      meas[MEAS_CYCLES_LSB+:PHASE_W] = cycles_reg;
      meas[MEAS_PHASE_LSB+:PHASE_W]  = phase_reg;
      meas[MEAS_CARRIER_LSB+:STEP_W] = carrier_step;
    end
  end

endmodule
