module sacq_frame_issue #(
    parameter BANKS = 4,
    parameter LANES = 1
) (
    input wire clk,
    input wire rst_n,

    // job queue head
    input  wire        s_job_valid,
    output wire        s_job_ready,
    input  wire [ 7:0] s_job_seq,
    input  wire [ 7:0] s_job_prn,
    input  wire [ 5:0] s_job_slot,
    input  wire [ 7:0] s_job_center,
    input  wire [ 4:0] s_job_rows,
    input  wire [ 4:0] s_job_m,
    input  wire [15:0] s_job_threshold,

    // live configuration
    input wire [31:0] cfg_if_step,
    input wire [10:0] cfg_scale_code,
    input wire [10:0] cfg_scale_signal,
    input wire [10:0] cfg_scale_inverse,
    input wire [ 4:0] cfg_prod_shift,
    input wire [ 4:0] cfg_power_shift,
    input wire [15:0] cfg_fine_threshold,

    // capture
    input wire [BANKS-1:0] cap_filled,
    input wire             cap_running,

    // abort and handoff
    input  wire       stop,
    input  wire       aborting,
    input  wire       handoff_take,
    output wire [1:0] handoff_level,
    output wire       idle,

    // job allocation
    output wire        alloc_valid,
    output wire        alloc_entry,
    output wire        alloc_capture_error,
    output wire        alloc_parity,
    output wire [ 7:0] alloc_seq,
    output wire [ 7:0] alloc_prn,
    output wire [ 5:0] alloc_slot,
    output wire [ 7:0] alloc_center,
    output wire [ 4:0] alloc_rows,
    output wire [ 4:0] alloc_m,
    output wire [15:0] alloc_threshold,
    output wire [31:0] alloc_if_step,
    output wire [ 7:0] alloc_noise_exponent,
    output wire [15:0] alloc_fine_threshold,

    // resampler
    output wire        m_rs_cmd_valid,
    input  wire        m_rs_cmd_ready,
    output wire        m_rs_cmd_code,
    output wire [ 5:0] m_rs_cmd_slot,
    output wire [ 3:0] m_rs_cmd_block,
    output wire [31:0] m_rs_cmd_step_a,
    output wire [31:0] m_rs_cmd_step_b,
    input  wire        rs_frame_ready,
    output wire        rs_frame_start,
    output wire        rs_frame_active_b,
    output wire [18:0] rs_frame_tag_a,
    output wire [18:0] rs_frame_tag_b,
    output wire [10:0] rs_frame_schedule,

    // spectrum units
    output wire [LANES*BANKS-1:0] sp_clear_bank,
    output wire                   sp_clear_code,
    output wire                   sp_frame_start,
    output wire [      LANES-1:0] sp_frame_active,
    output wire [            3:0] sp_frame_block,
    output wire [    LANES*4-1:0] sp_frame_rotation,
    output wire [            4:0] sp_frame_prod_shift,
    output wire [   LANES*19-1:0] sp_frame_tag,
    output wire [           10:0] sp_frame_schedule,
    input  wire [LANES*BANKS-1:0] sp_bank_written,
    input  wire                   sp_code_written
);

  `include "sacq_defs.vh"

  localparam integer ELAPSED_W = 12;
  localparam integer PENDING_W = 6;
  localparam integer POPCOUNT_W = 4;
  localparam integer COUNT_T_W = 7;

  // start spacing, from the previous producer to the next
  localparam integer GAP_SAME = FFT_N;
  localparam integer GAP_RS_SP_CYCLES = FFT_N + RESAMPLER_LATENCY - SPECTRUM_LATENCY;
  localparam integer GAP_SP_RS_CYCLES = FFT_N + SPECTRUM_LATENCY - RESAMPLER_LATENCY;
  localparam [ELAPSED_W-1:0] GAP_RS_RS = GAP_SAME[ELAPSED_W-1:0];
  localparam [ELAPSED_W-1:0] GAP_RS_SP = GAP_RS_SP_CYCLES[ELAPSED_W-1:0];
  localparam [ELAPSED_W-1:0] GAP_SP_RS = GAP_SP_RS_CYCLES[ELAPSED_W-1:0];
  localparam [ELAPSED_W-1:0] GAP_SP_SP = GAP_SAME[ELAPSED_W-1:0];
  localparam [ELAPSED_W-1:0] ELAPSED_MAX = {ELAPSED_W{1'b1}};

  localparam [ROW_INDEX_W-1:0] ROW_MIDDLE = ROW_CENTER[ROW_INDEX_W-1:0];
  localparam [ROW_INDEX_W-1:0] ROW_STEP = 2;
  localparam integer ROTATION_OFFSET_VALUE = ROW_CENTER / 2;
  localparam [BIN_ROTATION_W-1:0] ROTATION_OFFSET = ROTATION_OFFSET_VALUE[BIN_ROTATION_W-1:0];
  localparam [NCO_W-1:0] SET_B_OFFSET = 2 * DOPPLER_STEP_250HZ;
  localparam [NOISE_EXPONENT_W-1:0] NOISE_EXPONENT_BASE = NOISE_BASE_SHIFT[NOISE_EXPONENT_W-1:0];

  localparam integer SETTLE_W = 2;
  localparam [SETTLE_W-1:0] SETTLED = {SETTLE_W{1'b1}};
  localparam [HANDOFF_LEVEL_W-1:0] HANDOFF_FULL = 2'd2;

  // job flow states
  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] STATE_IDLE = 3'd0;
  localparam [STATE_W-1:0] STATE_SETUP = 3'd1;
  localparam [STATE_W-1:0] STATE_ALLOCATE = 3'd2;
  localparam [STATE_W-1:0] STATE_CODE = 3'd3;
  localparam [STATE_W-1:0] STATE_FORWARD = 3'd4;
  localparam [STATE_W-1:0] STATE_INVERSE = 3'd5;

  reg     [         STATE_W-1:0] state_reg;
  reg     [         STATE_W-1:0] state_next;

  // job and configuration sampled at start
  reg     [           SEQ_W-1:0] job_seq_reg;
  reg     [           PRN_W-1:0] job_prn_reg;
  reg     [     CODE_SLOT_W-1:0] job_slot_reg;
  reg     [        CENTER_W-1:0] job_center_reg;
  reg     [     ROW_INDEX_W-1:0] job_rows_reg;
  reg     [             M_W-1:0] job_m_reg;
  reg     [     THRESHOLD_W-1:0] job_threshold_reg;
  reg                            job_capture_error_reg;
  reg                            job_entry_reg;
  reg                            job_parity_reg;
  reg     [           NCO_W-1:0] if_step_reg;
  reg     [      SCHEDULE_W-1:0] scale_code_reg;
  reg     [      SCHEDULE_W-1:0] scale_signal_reg;
  reg     [      SCHEDULE_W-1:0] scale_inverse_reg;
  reg     [         SHIFT_W-1:0] prod_shift_reg;
  reg     [         SHIFT_W-1:0] power_shift_reg;
  reg     [     THRESHOLD_W-1:0] fine_threshold_reg;

  // derived at setup
  reg     [           NCO_W-1:0] step_a_reg;
  reg     [       COUNT_T_W-1:0] count_t_reg;
  reg     [NOISE_EXPONENT_W-1:0] noise_exponent_reg;
  reg     [     ROW_INDEX_W-1:0] row_low_reg;
  reg     [     ROW_INDEX_W-1:0] row_high_reg;
  reg     [     ROW_INDEX_W-1:0] a_last_reg;
  reg     [     ROW_INDEX_W-1:0] b_last_reg;
  reg                            has_b_reg;
  reg                            alloc_valid_reg;

  // job start
  reg                            banks_ok_reg;
  reg                            capture_error_ok_reg;
  reg     [        SETTLE_W-1:0] stopped_count_reg;
  reg     [ HANDOFF_LEVEL_W-1:0] level_reg;
  reg                            alloc_pointer_reg;
  reg                            parity_reg;
  reg     [           BANKS-1:0] need_mask;
  integer                        bank;

  always @(*) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      need_mask[bank] = (bank < s_job_m);
    end
  end

  // The bank checks are registered, so a head job is taken only once it has
  // been on offer for a full cycle. This covers a push into an empty queue,
  // where the fields change together with s_job_valid.
  reg head_seen_reg;

  wire capture_stopped = (stopped_count_reg == SETTLED);
  wire head_ok = (state_reg == STATE_IDLE) && s_job_valid && head_seen_reg &&
      (level_reg != HANDOFF_FULL);
  wire pop_normal = head_ok && !stop && banks_ok_reg;
  wire pop_capture_error = head_ok && !stop && capture_error_ok_reg && !cap_running;
  wire pop_abort = head_ok && aborting;
  wire pop = pop_normal | pop_capture_error | pop_abort;

  // The capture may drop cap_running a cycle or two before the last filled
  // flag rises, so a missing bank counts only once running has been low for
  // three cycles. The live cap_running also gates the pop, so a capture that
  // has just started never turns the head job into a capture error.
  always @(posedge clk) begin
    if (!rst_n) begin
      head_seen_reg <= 1'b0;
    end else begin
      head_seen_reg <= s_job_valid && !pop;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      stopped_count_reg    <= {SETTLE_W{1'b0}};
      banks_ok_reg         <= 1'b0;
      capture_error_ok_reg <= 1'b0;
    end else begin
      if (cap_running) begin
        stopped_count_reg <= {SETTLE_W{1'b0}};
      end else if (!capture_stopped) begin
        stopped_count_reg <= stopped_count_reg + 1'b1;
      end
      banks_ok_reg <= ((cap_filled & need_mask) == need_mask);
      capture_error_ok_reg <= ((cap_filled & need_mask) != need_mask) && capture_stopped &&
          !cap_running;
    end
  end

  // handoff reservation
  always @(posedge clk) begin
    if (!rst_n) begin
      level_reg         <= {HANDOFF_LEVEL_W{1'b0}};
      alloc_pointer_reg <= 1'b0;
      parity_reg        <= 1'b0;
    end else begin
      case ({
        pop, handoff_take
      })
        2'b10:   level_reg <= level_reg + 1'b1;
        2'b01:   level_reg <= level_reg - 1'b1;
        default: level_reg <= level_reg;
      endcase
      if (pop) begin
        alloc_pointer_reg <= ~alloc_pointer_reg;
      end
      if (pop_normal) begin
        parity_reg <= ~parity_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      job_capture_error_reg <= 1'b0;
      job_entry_reg         <= 1'b0;
      job_parity_reg        <= 1'b0;
    end else if (pop) begin
      job_capture_error_reg <= !pop_normal;
      job_entry_reg         <= alloc_pointer_reg;
      job_parity_reg        <= parity_reg;
    end
  end

  always @(posedge clk) begin
    if (pop) begin
      job_seq_reg        <= s_job_seq;
      job_prn_reg        <= s_job_prn;
      job_slot_reg       <= s_job_slot;
      job_center_reg     <= s_job_center;
      job_rows_reg       <= s_job_rows;
      job_m_reg          <= s_job_m;
      job_threshold_reg  <= s_job_threshold;
      if_step_reg        <= cfg_if_step;
      scale_code_reg     <= cfg_scale_code;
      scale_signal_reg   <= cfg_scale_signal;
      scale_inverse_reg  <= cfg_scale_inverse;
      prod_shift_reg     <= cfg_prod_shift;
      power_shift_reg    <= cfg_power_shift;
      fine_threshold_reg <= cfg_fine_threshold;
    end
  end

  // setup: carrier steps, T, row range
  function [POPCOUNT_W-1:0] popcount;
    input [SCHEDULE_W-1:0] value;
    integer bit_index;
    begin
      popcount = {POPCOUNT_W{1'b0}};
      for (bit_index = 0; bit_index < SCHEDULE_W; bit_index = bit_index + 1) begin
        popcount = popcount + {{(POPCOUNT_W - 1) {1'b0}}, value[bit_index]};
      end
    end
  endfunction

  wire [NCO_W-1:0] center_wide = {
    {(NCO_W - CENTER_W) {job_center_reg[CENTER_W-1]}}, job_center_reg
  };
  wire [POPCOUNT_W-1:0] code_ones = popcount(scale_code_reg);
  wire [POPCOUNT_W-1:0] signal_ones = popcount(scale_signal_reg);
  wire [POPCOUNT_W-1:0] inverse_ones = popcount(scale_inverse_reg);
  wire [COUNT_T_W-1:0] count_t_sum =
      {{(COUNT_T_W - POPCOUNT_W) {1'b0}}, code_ones} +
      {{(COUNT_T_W - POPCOUNT_W) {1'b0}}, signal_ones} +
      {{(COUNT_T_W - POPCOUNT_W) {1'b0}}, inverse_ones} +
      {{(COUNT_T_W - SHIFT_W) {1'b0}}, prod_shift_reg};
  wire [ROW_INDEX_W-1:0] rows_minus_one = job_rows_reg - 1'b1;
  wire [ROW_INDEX_W-1:0] row_low_next = ROW_MIDDLE - {1'b0, rows_minus_one[ROW_INDEX_W-1:1]};

  always @(posedge clk) begin
    if (state_reg == STATE_SETUP) begin
      step_a_reg   <= if_step_reg + (center_wide << 16) + (center_wide << 6);
      count_t_reg  <= count_t_sum;
      row_low_reg  <= row_low_next;
      row_high_reg <= row_low_next + rows_minus_one;
    end
  end

  always @(posedge clk) begin
    if (state_reg == STATE_ALLOCATE) begin
      noise_exponent_reg <= {count_t_reg, 1'b0} +
          {{(NOISE_EXPONENT_W - SHIFT_W) {1'b0}}, power_shift_reg} - NOISE_EXPONENT_BASE;
      a_last_reg <= row_high_reg[0] ? row_high_reg - 1'b1 : row_high_reg;
      b_last_reg <= row_high_reg[0] ? row_high_reg : row_high_reg - 1'b1;
      has_b_reg <= (rows_minus_one != {ROW_INDEX_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_valid_reg <= 1'b0;
    end else begin
      alloc_valid_reg <= (state_reg == STATE_ALLOCATE);
    end
  end

  // frame walk
  reg  [BLOCK_INDEX_W-1:0] block_reg;
  reg                      set_b_reg;
  reg  [  ROW_INDEX_W-1:0] row_a_reg;
  reg  [  ROW_INDEX_W-1:0] row_b_reg;
  wire [BLOCK_INDEX_W-1:0] block_last = job_m_reg[BLOCK_INDEX_W-1:0] - 1'b1;
  wire                     block_end = (block_reg == block_last);
  wire                     row_a_active = (row_a_reg <= a_last_reg);
  wire                     row_b_active = has_b_reg && (row_b_reg <= b_last_reg);
  wire                     row_a_last = (row_a_reg == a_last_reg);
  wire                     row_b_last = (row_b_reg == b_last_reg);
  wire [  ROW_INDEX_W-1:0] row_a_step = row_a_reg + ROW_STEP;
  wire [  ROW_INDEX_W-1:0] row_b_step = row_b_reg + ROW_STEP;
  wire                     round_end;
  wire                     job_end;

  generate
    if (LANES == 2) begin : g_round_two
      assign round_end = (row_a_step > a_last_reg) && (!has_b_reg || (row_b_step > b_last_reg));
      assign job_end   = round_end;
    end else begin : g_round_one
      assign round_end = set_b_reg ? row_b_last : row_a_last;
      assign job_end   = round_end && (set_b_reg || !has_b_reg);
    end
  endgenerate

  // start spacing
  reg  [ELAPSED_W-1:0] elapsed_reg;
  reg                  previous_sp_reg;
  wire                 rs_spacing_ok;
  wire                 sp_spacing_ok;

  assign rs_spacing_ok = previous_sp_reg ? (elapsed_reg >= GAP_SP_RS) : (elapsed_reg >= GAP_RS_RS);
  assign sp_spacing_ok = previous_sp_reg ? (elapsed_reg >= GAP_SP_SP) : (elapsed_reg >= GAP_RS_SP);

  // producer readiness
  reg     [PENDING_W-1:0] rs_pending_reg;
  reg     [    LANES-1:0] lane_active;
  reg     [    LANES-1:0] lane_written;
  wire    [    BANKS-1:0] block_onehot = {{(BANKS - 1) {1'b0}}, 1'b1} << block_reg;
  integer                 lane;

  always @(*) begin
    if (LANES == 2) begin
      lane_active[0] = row_a_active;
      lane_active[LANES-1] = row_b_active;
    end else begin
      lane_active[0] = 1'b1;
    end
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_written[lane] = |(sp_bank_written[lane*BANKS+:BANKS] & block_onehot);
    end
  end

  wire rs_want = (state_reg == STATE_CODE) || (state_reg == STATE_FORWARD);
  wire sp_want = (state_reg == STATE_INVERSE);
  wire rs_go = rs_want && !stop && rs_spacing_ok && rs_frame_ready && (rs_pending_reg != 0);
  wire sp_go = sp_want && !stop && sp_spacing_ok && sp_code_written &&
      ((lane_written | ~lane_active) == {LANES{1'b1}});

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      elapsed_reg     <= ELAPSED_MAX;
      previous_sp_reg <= 1'b0;
    end else if (rs_go || sp_go) begin
      elapsed_reg     <= {{(ELAPSED_W - 1) {1'b0}}, 1'b1};
      previous_sp_reg <= sp_go;
    end else if (elapsed_reg != ELAPSED_MAX) begin
      elapsed_reg <= elapsed_reg + 1'b1;
    end
  end

  // state machine
  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      STATE_IDLE: begin
        if (pop) begin
          state_next = STATE_SETUP;
        end
      end
      STATE_SETUP: begin
        state_next = STATE_ALLOCATE;
      end
      STATE_ALLOCATE: begin
        state_next = (job_capture_error_reg || stop) ? STATE_IDLE : STATE_CODE;
      end
      STATE_CODE: begin
        if (rs_go) begin
          state_next = STATE_FORWARD;
        end
      end
      STATE_FORWARD: begin
        if (rs_go && block_end) begin
          state_next = STATE_INVERSE;
        end
      end
      STATE_INVERSE: begin
        if (sp_go && block_end && round_end) begin
          state_next = job_end ? STATE_IDLE : STATE_FORWARD;
        end
      end
      default: begin
        state_next = STATE_IDLE;
      end
    endcase
    if (stop && (state_reg >= STATE_CODE)) begin
      state_next = STATE_IDLE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
    end else begin
      state_reg <= state_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      block_reg <= {BLOCK_INDEX_W{1'b0}};
      set_b_reg <= 1'b0;
      row_a_reg <= {ROW_INDEX_W{1'b0}};
      row_b_reg <= {ROW_INDEX_W{1'b0}};
    end else if (state_reg == STATE_ALLOCATE) begin
      block_reg <= {BLOCK_INDEX_W{1'b0}};
      set_b_reg <= 1'b0;
      row_a_reg <= row_low_reg[0] ? row_low_reg + 1'b1 : row_low_reg;
      row_b_reg <= row_low_reg[0] ? row_low_reg : row_low_reg + 1'b1;
    end else if (rs_go && (state_reg == STATE_FORWARD)) begin
      block_reg <= block_end ? {BLOCK_INDEX_W{1'b0}} : block_reg + 1'b1;
    end else if (sp_go) begin
      block_reg <= block_end ? {BLOCK_INDEX_W{1'b0}} : block_reg + 1'b1;
      if (block_end) begin
        if (LANES == 2 || !set_b_reg) begin
          row_a_reg <= row_a_step;
        end
        if (LANES == 2 || set_b_reg) begin
          row_b_reg <= row_b_step;
        end
        if (round_end) begin
          set_b_reg <= 1'b1;
        end
      end
    end
  end

  // resampler commands
  // Commands run ahead of the frame starts within a job, so the resampler
  // can fill its buffer while the transform is still busy. The command
  // fields change only when a new command is offered, so the resampler's
  // inputs stay still between commands.
  reg cmd_valid_reg;
  reg cmd_code_reg;
  reg cmd_set_b_reg;
  reg [BLOCK_INDEX_W-1:0] cmd_block_reg;
  reg [CODE_SLOT_W-1:0] cmd_slot_reg;
  reg [NCO_W-1:0] cmd_step_a_reg;
  reg [NCO_W-1:0] cmd_step_b_reg;
  wire cmd_load = (state_reg == STATE_ALLOCATE) && !job_capture_error_reg && !stop;
  wire cmd_accept = cmd_valid_reg && m_rs_cmd_ready;
  wire cmd_block_end = (cmd_block_reg == block_last);
  wire cmd_pass_end = cmd_accept && !cmd_code_reg && cmd_block_end;
  wire set_b_next = (LANES == 1) && has_b_reg && !cmd_set_b_reg;

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      cmd_valid_reg <= 1'b0;
    end else if (cmd_load) begin
      cmd_valid_reg <= 1'b1;
    end else if (cmd_pass_end) begin
      cmd_valid_reg <= set_b_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_code_reg   <= 1'b0;
      cmd_set_b_reg  <= 1'b0;
      cmd_block_reg  <= {BLOCK_INDEX_W{1'b0}};
      cmd_slot_reg   <= {CODE_SLOT_W{1'b0}};
      cmd_step_a_reg <= {NCO_W{1'b0}};
      cmd_step_b_reg <= {NCO_W{1'b0}};
    end else if (cmd_load) begin
      cmd_code_reg   <= 1'b1;
      cmd_set_b_reg  <= 1'b0;
      cmd_block_reg  <= {BLOCK_INDEX_W{1'b0}};
      cmd_slot_reg   <= job_slot_reg;
      cmd_step_a_reg <= step_a_reg;
      cmd_step_b_reg <= step_a_reg + SET_B_OFFSET;
    end else if (cmd_accept) begin
      cmd_code_reg <= 1'b0;
      if (cmd_pass_end && set_b_next) begin
        cmd_set_b_reg  <= 1'b1;
        cmd_block_reg  <= {BLOCK_INDEX_W{1'b0}};
        cmd_step_a_reg <= cmd_step_b_reg;
      end else if (!cmd_code_reg && !cmd_block_end) begin
        cmd_block_reg <= cmd_block_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      rs_pending_reg <= {PENDING_W{1'b0}};
    end else begin
      case ({
        cmd_accept, rs_go
      })
        2'b10:   rs_pending_reg <= rs_pending_reg + 1'b1;
        2'b01:   rs_pending_reg <= rs_pending_reg - 1'b1;
        default: rs_pending_reg <= rs_pending_reg;
      endcase
    end
  end

  // frame descriptors
  function [TAG_W-1:0] frame_tag;
    input [1:0] frame_type;
    input [BLOCK_INDEX_W-1:0] block;
    input [ROW_INDEX_W-1:0] row;
    input last_block;
    input last_row;
    input [SHIFT_W-1:0] power_shift;
    input job;
    begin
      frame_tag = {TAG_W{1'b0}};
      frame_tag[TAG_TYPE_LSB+:2] = frame_type;
      frame_tag[TAG_BLOCK_LSB+:BLOCK_INDEX_W] = block;
      frame_tag[TAG_ROW_LSB+:ROW_INDEX_W] = row;
      frame_tag[TAG_LAST_BLOCK] = last_block;
      frame_tag[TAG_LAST_ROW] = last_row;
      frame_tag[TAG_PSHIFT_LSB+:SHIFT_W] = power_shift;
      frame_tag[TAG_JOB] = job;
    end
  endfunction

  // r = d/2 for set A and (d-1)/2 for set B are both (d+10)/2 - 5
  function [BIN_ROTATION_W-1:0] rotation;
    input [ROW_INDEX_W-2:0] half_row;
    begin
      rotation = half_row - ROTATION_OFFSET;
    end
  endfunction

  wire forward_frame = (state_reg == STATE_FORWARD);
  wire [1:0] rs_type = forward_frame ? FRAME_SIGNAL : FRAME_CODE;
  wire [BLOCK_INDEX_W-1:0] rs_block = forward_frame ? block_reg : {BLOCK_INDEX_W{1'b0}};
  wire rs_last_block = forward_frame && block_end;
  wire [TAG_W-1:0] rs_tag = frame_tag(
      rs_type, rs_block, {ROW_INDEX_W{1'b0}}, rs_last_block, 1'b0, power_shift_reg, job_parity_reg
  );
  wire [ROW_INDEX_W-1:0] lane0_row = (LANES == 1 && set_b_reg) ? row_b_reg : row_a_reg;
  wire lane0_last_row;
  wire [TAG_W-1:0] lane0_tag = frame_tag(
      FRAME_INVERSE,
      block_reg,
      lane0_row,
      block_end,
      lane0_last_row,
      power_shift_reg,
      job_parity_reg
  );
  wire [TAG_W-1:0] lane1_tag = frame_tag(
      FRAME_INVERSE, block_reg, row_b_reg, block_end, row_b_last, power_shift_reg, job_parity_reg
  );

  generate
    if (LANES == 2) begin : g_last_two
      assign lane0_last_row = row_a_last;
    end else begin : g_last_one
      assign lane0_last_row = set_b_reg ? row_b_last : (row_a_last && !has_b_reg);
    end
  endgenerate

  // Lane 1 takes set B's forward frames only for a job with odd rows.
  wire forward_b = (LANES == 2) && forward_frame && has_b_reg;
  wire [LANES*BANKS-1:0] forward_clear;

  generate
    if (LANES == 2) begin : g_clear_two
      assign forward_clear = {forward_b ? block_onehot : {BANKS{1'b0}}, block_onehot};
    end else begin : g_clear_one
      assign forward_clear = block_onehot;
    end
  endgenerate

  reg                            rs_start_reg;
  reg                            rs_active_b_reg;
  reg [               TAG_W-1:0] rs_tag_reg;
  reg [          SCHEDULE_W-1:0] rs_schedule_reg;
  reg                            sp_start_reg;
  reg [               LANES-1:0] sp_active_reg;
  reg [       BLOCK_INDEX_W-1:0] sp_block_reg;
  reg [LANES*BIN_ROTATION_W-1:0] sp_rotation_reg;
  reg [             SHIFT_W-1:0] sp_prod_shift_reg;
  reg [         LANES*TAG_W-1:0] sp_tag_reg;
  reg [          SCHEDULE_W-1:0] sp_schedule_reg;
  reg [         LANES*BANKS-1:0] clear_bank_reg;
  reg                            clear_code_reg;

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      rs_start_reg   <= 1'b0;
      sp_start_reg   <= 1'b0;
      clear_bank_reg <= {(LANES * BANKS) {1'b0}};
      clear_code_reg <= 1'b0;
    end else begin
      rs_start_reg   <= rs_go;
      sp_start_reg   <= sp_go;
      clear_bank_reg <= (rs_go && forward_frame) ? forward_clear : {(LANES * BANKS) {1'b0}};
      clear_code_reg <= rs_go && !forward_frame;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rs_active_b_reg <= 1'b0;
      rs_tag_reg      <= {TAG_W{1'b0}};
      rs_schedule_reg <= {SCHEDULE_W{1'b0}};
    end else if (rs_go) begin
      rs_active_b_reg <= forward_b;
      rs_tag_reg      <= rs_tag;
      rs_schedule_reg <= forward_frame ? scale_signal_reg : scale_code_reg;
    end
  end

  always @(posedge clk) begin
    if (sp_go) begin
      sp_active_reg <= lane_active;
      sp_block_reg <= block_reg;
      sp_prod_shift_reg <= prod_shift_reg;
      sp_schedule_reg <= scale_inverse_reg;
      sp_rotation_reg[0+:BIN_ROTATION_W] <= rotation(lane0_row[ROW_INDEX_W-1:1]);
      sp_tag_reg[0+:TAG_W] <= lane0_tag;
      if (LANES == 2) begin
        sp_rotation_reg[(LANES-1)*BIN_ROTATION_W+:BIN_ROTATION_W] <= rotation(
            row_b_reg[ROW_INDEX_W-1:1]
        );
        sp_tag_reg[(LANES-1)*TAG_W+:TAG_W] <= lane1_tag;
      end
    end
  end

  // outputs
  assign s_job_ready          = pop;
  assign handoff_level        = level_reg;
  assign idle                 = (state_reg == STATE_IDLE) && !cmd_valid_reg && !alloc_valid_reg;

  assign alloc_valid          = alloc_valid_reg;
  assign alloc_entry          = job_entry_reg;
  assign alloc_capture_error  = job_capture_error_reg;
  assign alloc_parity         = job_parity_reg;
  assign alloc_seq            = job_seq_reg;
  assign alloc_prn            = job_prn_reg;
  assign alloc_slot           = job_slot_reg;
  assign alloc_center         = job_center_reg;
  assign alloc_rows           = job_rows_reg;
  assign alloc_m              = job_m_reg;
  assign alloc_threshold      = job_threshold_reg;
  assign alloc_if_step        = if_step_reg;
  assign alloc_noise_exponent = noise_exponent_reg;
  assign alloc_fine_threshold = fine_threshold_reg;

  assign m_rs_cmd_valid       = cmd_valid_reg;
  assign m_rs_cmd_code        = cmd_code_reg;
  assign m_rs_cmd_slot        = cmd_slot_reg;
  assign m_rs_cmd_block       = cmd_block_reg;
  assign m_rs_cmd_step_a      = cmd_step_a_reg;
  assign m_rs_cmd_step_b      = cmd_step_b_reg;
  assign rs_frame_start       = rs_start_reg;
  assign rs_frame_active_b    = rs_active_b_reg;
  assign rs_frame_tag_a       = rs_tag_reg;
  assign rs_frame_tag_b       = rs_tag_reg;
  assign rs_frame_schedule    = rs_schedule_reg;

  assign sp_clear_bank        = clear_bank_reg;
  assign sp_clear_code        = clear_code_reg;
  assign sp_frame_start       = sp_start_reg;
  assign sp_frame_active      = sp_active_reg;
  assign sp_frame_block       = sp_block_reg;
  assign sp_frame_rotation    = sp_rotation_reg;
  assign sp_frame_prod_shift  = sp_prod_shift_reg;
  assign sp_frame_tag         = sp_tag_reg;
  assign sp_frame_schedule    = sp_schedule_reg;

endmodule
