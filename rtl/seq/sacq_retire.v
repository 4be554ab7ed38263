module sacq_retire (
    input wire clk,
    input wire rst_n,

    // abort
    input  wire abort_req,
    input  wire unit_busy,
    input  wire frame_idle,
    input  wire s_job_valid,
    output wire stop,
    output wire aborting,
    output wire flush,
    output wire abort_done,
    output wire busy,

    // job allocation
    input wire        alloc_valid,
    input wire        alloc_entry,
    input wire        alloc_capture_error,
    input wire [ 7:0] alloc_seq,
    input wire [ 7:0] alloc_prn,
    input wire [ 5:0] alloc_slot,
    input wire [ 4:0] alloc_m,
    input wire [31:0] alloc_if_step,
    input wire [ 7:0] alloc_noise_exponent,
    input wire [15:0] alloc_fine_threshold,
    input wire [ 2:0] alloc_candidates,

    // coarse results and candidate lists
    input  wire         coarse_done,
    input  wire         coarse_entry,
    input  wire [  1:0] result_passed,
    input  wire [  5:0] result_listed,
    input  wire [111:0] result_start,
    input  wire [127:0] result_doppler,
    input  wire [ 55:0] result_peak,
    input  wire [ 77:0] result_sum,
    input  wire [ 41:0] result_second,
    input  wire [ 21:0] result_second_lag,
    input  wire [  1:0] result_sat,
    output wire         handoff_take,

    // fine bank
    output wire        m_fine_valid,
    input  wire        m_fine_ready,
    output wire [ 5:0] m_fine_slot,
    output wire [ 4:0] m_fine_m,
    output wire [13:0] m_fine_start,
    output wire [15:0] m_fine_doppler,
    output wire [31:0] m_fine_if_step,
    input  wire        s_fine_valid,
    output wire        s_fine_ready,
    input  wire [39:0] s_fine_peak,
    input  wire [ 5:0] s_fine_tap,
    input  wire [ 1:0] s_fine_row,

    // records
    output wire        m_rec_valid,
    input  wire        m_rec_ready,
    output wire [31:0] m_rec_word0,
    output wire [31:0] m_rec_word1,
    output wire [31:0] m_rec_word2,
    output wire [31:0] m_rec_word3,
    output wire [31:0] m_rec_word4,
    output wire        capture_error,
    output wire        clip_event
);

  `include "sacq_defs.vh"

  localparam integer ENTRIES = 2;
  localparam integer LIST_START_W = FINE_CANDIDATES * CODE_PHASE_SAMPLE_W;
  localparam integer LIST_DOPPLER_W = FINE_CANDIDATES * DOPPLER_W;
  localparam integer NOISE_A_W = FINE_SUM_W;
  localparam integer NOISE_B_W = NOISE_K_W;
  localparam integer NOISE_PRODUCT_W = NOISE_A_W + NOISE_B_W;
  localparam integer SHIFT_LIMIT = FINE_SUM_W + 1;
  localparam integer SHIFTED_W = NOISE_PRODUCT_W + SHIFT_LIMIT;
  localparam integer HIT_SHIFT = 8;
  localparam integer HALF_W = NOISE_PRODUCT_W / 2;
  localparam integer SUM_SHIFT = 11;
  localparam integer RESERVED_W = 4;
  localparam integer PHASE_PAD_W = 2;
  localparam integer KIND_W = 2;
  localparam integer FLUSH_CYCLES = 16;
  localparam integer FLUSH_COUNT_W = 5;

  localparam [NOISE_B_W-1:0] NOISE_CONSTANT = NOISE_K[NOISE_B_W-1:0];
  localparam [NOISE_EXPONENT_W-1:0] SHIFT_LIMIT_VALUE = SHIFT_LIMIT[NOISE_EXPONENT_W-1:0];
  localparam [FINE_SUM_W-1:0] NOISE_MAX = {FINE_SUM_W{1'b1}};
  localparam [FIGURE_W-1:0] FIGURE_MAX = {FIGURE_W{1'b1}};
  localparam integer PHASE_SUM_W = CODE_PHASE_SAMPLE_W + 1;
  localparam [PHASE_SUM_W-1:0] PHASE_WRAP = SAMPLES_PER_MS[PHASE_SUM_W-1:0];
  localparam [FINE_TAP_W-1:0] CENTER_TAP = FINE_HALF_WINDOW[FINE_TAP_W-1:0];
  localparam [FINE_ROW_W-1:0] CENTER_ROW = 2'd1;
  localparam integer FLUSH_LAST_COUNT = FLUSH_CYCLES - 1;
  localparam [FLUSH_COUNT_W-1:0] FLUSH_LAST = FLUSH_LAST_COUNT[FLUSH_COUNT_W-1:0];

  // fine stage states
  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] STATE_IDLE = 3'd0;
  localparam [STATE_W-1:0] STATE_FINE = 3'd1;
  localparam [STATE_W-1:0] STATE_HIT = 3'd2;
  localparam [STATE_W-1:0] STATE_HIT_WAIT = 3'd3;
  localparam [STATE_W-1:0] STATE_HIT_COMPARE = 3'd4;
  localparam [STATE_W-1:0] STATE_FORM = 3'd5;
  localparam [STATE_W-1:0] STATE_RECORD = 3'd6;

  // outcome of a job at the fine stage
  localparam integer OUTCOME_W = 2;
  localparam [OUTCOME_W-1:0] OUTCOME_FINE = 2'd0;
  localparam [OUTCOME_W-1:0] OUTCOME_COARSE = 2'd1;
  localparam [OUTCOME_W-1:0] OUTCOME_ABORT = 2'd2;
  localparam [OUTCOME_W-1:0] OUTCOME_CAPTURE_ERROR = 2'd3;

  // abort control
  reg aborting_reg;
  reg flush_reg;
  reg [FLUSH_COUNT_W-1:0] flush_count_reg;
  reg abort_done_reg;
  wire abort_finish;

  assign stop = abort_req | aborting_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      aborting_reg    <= 1'b0;
      flush_reg       <= 1'b0;
      flush_count_reg <= {FLUSH_COUNT_W{1'b0}};
      abort_done_reg  <= 1'b0;
    end else begin
      abort_done_reg <= abort_finish;
      if (abort_req && !aborting_reg) begin
        aborting_reg    <= 1'b1;
        flush_reg       <= 1'b1;
        flush_count_reg <= {FLUSH_COUNT_W{1'b0}};
      end else begin
        if (abort_finish) begin
          aborting_reg <= 1'b0;
        end
        if (flush_reg) begin
          if (flush_count_reg != FLUSH_LAST) begin
            flush_count_reg <= flush_count_reg + 1'b1;
          end else if (!unit_busy) begin
            flush_reg <= 1'b0;
          end
        end
      end
    end
  end

  // handoff entries
  reg [ENTRIES-1:0] used_reg;
  reg [ENTRIES-1:0] done_reg;
  reg [ENTRIES-1:0] capture_error_reg;
  reg head_reg;
  reg [SEQ_W-1:0] seq_reg[0:ENTRIES-1];
  reg [PRN_W-1:0] prn_reg[0:ENTRIES-1];
  reg [CODE_SLOT_W-1:0] slot_reg[0:ENTRIES-1];
  reg [M_W-1:0] m_reg[0:ENTRIES-1];
  reg [NCO_W-1:0] if_step_reg[0:ENTRIES-1];
  reg [NOISE_EXPONENT_W-1:0] noise_exponent_reg[0:ENTRIES-1];
  reg [THRESHOLD_W-1:0] fine_threshold_reg[0:ENTRIES-1];
  reg [CANDIDATE_W-1:0] candidates_reg[0:ENTRIES-1];
  reg [STATE_W-1:0] state_reg;

  wire take = used_reg[head_reg] && (done_reg[head_reg] || stop) && (state_reg == STATE_IDLE);
  wire [ENTRIES-1:0] entry_one = {{(ENTRIES - 1) {1'b0}}, 1'b1};
  wire [ENTRIES-1:0] alloc_mask = alloc_valid ? (entry_one << alloc_entry) : {ENTRIES{1'b0}};
  wire [ENTRIES-1:0] take_mask = take ? (entry_one << head_reg) : {ENTRIES{1'b0}};
  wire [ENTRIES-1:0] done_mask = coarse_done ? (entry_one << coarse_entry) : {ENTRIES{1'b0}};
  wire [ENTRIES-1:0] alloc_error_mask = alloc_capture_error ? alloc_mask : {ENTRIES{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      used_reg <= {ENTRIES{1'b0}};
      done_reg <= {ENTRIES{1'b0}};
      capture_error_reg <= {ENTRIES{1'b0}};
      head_reg <= 1'b0;
    end else begin
      used_reg <= (used_reg & ~take_mask) | alloc_mask;
      done_reg <= (((done_reg & ~take_mask) | done_mask) & ~alloc_mask) | alloc_error_mask;
      capture_error_reg <= (capture_error_reg & ~alloc_mask) | alloc_error_mask;
      if (take) begin
        head_reg <= ~head_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (alloc_valid) begin
      seq_reg[alloc_entry] <= alloc_seq;
      prn_reg[alloc_entry] <= alloc_prn;
      slot_reg[alloc_entry] <= alloc_slot;
      m_reg[alloc_entry] <= alloc_m;
      if_step_reg[alloc_entry] <= alloc_if_step;
      noise_exponent_reg[alloc_entry] <= alloc_noise_exponent;
      fine_threshold_reg[alloc_entry] <= alloc_fine_threshold;
      candidates_reg[alloc_entry] <= alloc_candidates;
    end
  end

  // fine stage job
  reg [OUTCOME_W-1:0] outcome_reg;
  reg [SEQ_W-1:0] job_seq_reg;
  reg [PRN_W-1:0] job_prn_reg;
  reg [CODE_SLOT_W-1:0] job_slot_reg;
  reg [M_W-1:0] job_m_reg;
  reg [NCO_W-1:0] job_if_step_reg;
  reg [NOISE_EXPONENT_W-1:0] job_noise_exponent_reg;
  reg [THRESHOLD_W-1:0] job_fine_threshold_reg;
  reg job_sat_reg;
  reg [CANDIDATE_W-1:0] job_candidates_reg;
  reg [CODE_PHASE_SAMPLE_W-1:0] job_start_reg[0:FINE_CANDIDATES-1];
  reg [DOPPLER_W-1:0] job_doppler_reg[0:FINE_CANDIDATES-1];
  reg [ROW_W-1:0] job_peak_reg;
  reg [ROW_SUM_W-1:0] job_sum_reg;
  reg [SECOND_W-1:0] job_second_reg;
  reg [FFT_LOG2-1:0] job_second_lag_reg;

  wire head_passed = result_passed[head_reg];
  wire head_capture_error = capture_error_reg[head_reg];
  wire [OUTCOME_W-1:0] take_outcome = stop ? OUTCOME_ABORT : head_capture_error ? OUTCOME_CAPTURE_ERROR :
      head_passed ? OUTCOME_FINE : OUTCOME_COARSE;
  wire [CANDIDATE_W-1:0] head_listed = result_listed[head_reg*CANDIDATE_W+:CANDIDATE_W];
  wire [CANDIDATE_W-1:0] head_candidates = candidates_reg[head_reg];
  wire [LIST_START_W-1:0] head_start = result_start[head_reg*LIST_START_W+:LIST_START_W];
  wire [LIST_DOPPLER_W-1:0] head_doppler = result_doppler[head_reg*LIST_DOPPLER_W+:LIST_DOPPLER_W];
  integer candidate;

  always @(posedge clk) begin
    if (!rst_n) begin
      outcome_reg        <= OUTCOME_FINE;
      job_candidates_reg <= {CANDIDATE_W{1'b0}};
    end else if (take) begin
      outcome_reg        <= take_outcome;
      job_candidates_reg <= (head_listed < head_candidates) ? head_listed : head_candidates;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      job_seq_reg <= seq_reg[head_reg];
      job_prn_reg <= prn_reg[head_reg];
      job_slot_reg <= slot_reg[head_reg];
      job_m_reg <= m_reg[head_reg];
      job_if_step_reg <= if_step_reg[head_reg];
      job_noise_exponent_reg <= noise_exponent_reg[head_reg];
      job_fine_threshold_reg <= fine_threshold_reg[head_reg];
      job_sat_reg <= result_sat[head_reg] && !head_capture_error;
      for (candidate = 0; candidate < FINE_CANDIDATES; candidate = candidate + 1) begin
        job_start_reg[candidate] <= head_start[candidate*CODE_PHASE_SAMPLE_W+:CODE_PHASE_SAMPLE_W];
        job_doppler_reg[candidate] <= head_doppler[candidate*DOPPLER_W+:DOPPLER_W];
      end
      job_peak_reg <= result_peak[head_reg*ROW_W+:ROW_W];
      job_sum_reg <= result_sum[head_reg*ROW_SUM_W+:ROW_SUM_W];
      job_second_reg <= result_second[head_reg*SECOND_W+:SECOND_W];
      job_second_lag_reg <= result_second_lag[head_reg*FFT_LOG2+:FFT_LOG2];
    end
  end

  // fine commands, one per candidate in rank order
  reg fine_cmd_valid_reg;
  reg [CANDIDATE_W-1:0] command_rank_reg;
  wire fine_cmd_accept = fine_cmd_valid_reg && m_fine_ready;
  wire [CANDIDATE_W-1:0] command_rank_step = command_rank_reg + 1'b1;

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      fine_cmd_valid_reg <= 1'b0;
    end else if (take) begin
      fine_cmd_valid_reg <= (take_outcome == OUTCOME_FINE);
    end else if (fine_cmd_accept) begin
      fine_cmd_valid_reg <= (command_rank_step != job_candidates_reg);
    end
  end

  always @(posedge clk) begin
    if (!rst_n || take) begin
      command_rank_reg <= {CANDIDATE_W{1'b0}};
    end else if (fine_cmd_accept) begin
      command_rank_reg <= command_rank_step;
    end
  end

  // fine results, the best kept; a later candidate wins only with a larger peak
  // Before the first result the best cell is the coarse cell, tap 17 of row
  // e = 0 in the rank 0 window, so a coarse record is formed the same way.
  reg [CANDIDATE_W-1:0] result_rank_reg;
  reg [FINE_SUM_W-1:0] fine_peak_reg;
  reg [FINE_TAP_W-1:0] fine_tap_reg;
  reg [FINE_ROW_W-1:0] fine_row_reg;
  reg [RANK_W-1:0] fine_rank_reg;
  reg [CODE_PHASE_SAMPLE_W-1:0] fine_start_reg;
  reg [DOPPLER_W-1:0] fine_center_reg;
  wire fine_done = (result_rank_reg == job_candidates_reg);
  wire fine_take = (state_reg == STATE_FINE) && !fine_done && !stop;
  wire fine_result = fine_take && s_fine_valid;
  wire fine_better = (result_rank_reg == {CANDIDATE_W{1'b0}}) || (s_fine_peak > fine_peak_reg);

  always @(posedge clk) begin
    if (!rst_n || take) begin
      result_rank_reg <= {CANDIDATE_W{1'b0}};
    end else if (fine_result) begin
      result_rank_reg <= result_rank_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      fine_tap_reg    <= CENTER_TAP;
      fine_row_reg    <= CENTER_ROW;
      fine_rank_reg   <= {RANK_W{1'b0}};
      fine_start_reg  <= head_start[CODE_PHASE_SAMPLE_W-1:0];
      fine_center_reg <= head_doppler[DOPPLER_W-1:0];
    end else if (fine_result && fine_better) begin
      fine_peak_reg   <= s_fine_peak;
      fine_tap_reg    <= s_fine_tap;
      fine_row_reg    <= s_fine_row;
      fine_rank_reg   <= result_rank_reg[RANK_W-1:0];
      fine_start_reg  <= job_start_reg[result_rank_reg[RANK_W-1:0]];
      fine_center_reg <= job_doppler_reg[result_rank_reg[RANK_W-1:0]];
    end
  end

  // shared multiplier: noise figure, then hit threshold
  reg noise_start_reg;
  reg noise_multiply_reg;
  reg noise_shift_reg;
  reg noise_valid_reg;
  reg [FINE_SUM_W-1:0] noise_reg;
  wire hit_start = (state_reg == STATE_HIT);
  wire [NOISE_A_W-1:0] multiply_a = hit_start ? noise_reg :
      {{(NOISE_A_W - ROW_SUM_W) {1'b0}}, job_sum_reg};
  wire [NOISE_B_W-1:0] multiply_b = hit_start ?
      {{(NOISE_B_W - THRESHOLD_W) {1'b0}}, job_fine_threshold_reg} : NOISE_CONSTANT;
  // the wait ends on done, so busy is left unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire multiply_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  wire multiply_done;
  wire [NOISE_PRODUCT_W-1:0] product;

  sacq_serial_multiplier #(
      .A_W(NOISE_A_W),
      .B_W(NOISE_B_W)
  ) u_multiplier (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (stop),
      .start  (noise_start_reg || hit_start),
      .a      (multiply_a),
      .b      (multiply_b),
      .busy   (multiply_busy),
      .done   (multiply_done),
      .product(product)
  );

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      noise_start_reg    <= 1'b0;
      noise_multiply_reg <= 1'b0;
      noise_shift_reg    <= 1'b0;
      noise_valid_reg    <= 1'b0;
    end else begin
      noise_start_reg <= take && (take_outcome == OUTCOME_FINE);
      if (noise_start_reg) begin
        noise_multiply_reg <= 1'b1;
      end else if (multiply_done) begin
        noise_multiply_reg <= 1'b0;
      end
      noise_shift_reg <= noise_multiply_reg && multiply_done;
      if (take) begin
        noise_valid_reg <= 1'b0;
      end else if (noise_shift_reg) begin
        noise_valid_reg <= 1'b1;
      end
    end
  end

  // noise scaling by 2^x, x signed
  wire exponent_negative = job_noise_exponent_reg[NOISE_EXPONENT_W-1];
  wire [NOISE_EXPONENT_W-1:0] exponent_magnitude = exponent_negative ? -job_noise_exponent_reg :
      job_noise_exponent_reg;
  wire [NOISE_EXPONENT_W-1:0] left_amount = (exponent_magnitude > SHIFT_LIMIT_VALUE) ?
      SHIFT_LIMIT_VALUE : exponent_magnitude;
  wire [SHIFTED_W-1:0] product_wide = {{SHIFT_LIMIT{1'b0}}, product};
  reg [SHIFTED_W-1:0] shifted_reg;

  always @(posedge clk) begin
    if (noise_multiply_reg && multiply_done) begin
      shifted_reg <= exponent_negative ? (product_wide >> exponent_magnitude) :
          (product_wide << left_amount);
    end
  end

  always @(posedge clk) begin
    if (noise_shift_reg) begin
      noise_reg <= (|shifted_reg[SHIFTED_W-1:FINE_SUM_W]) ? NOISE_MAX : shifted_reg[FINE_SUM_W-1:0];
    end
  end

  // hit test: fine peak x 256 against FINE_THRESHOLD x NOISE
  wire [NOISE_PRODUCT_W-1:0] peak_scaled = {
    {(NOISE_PRODUCT_W - FINE_SUM_W - HIT_SHIFT) {1'b0}}, fine_peak_reg, {HIT_SHIFT{1'b0}}
  };
  reg high_greater_reg;
  reg high_equal_reg;
  reg low_greater_reg;
  reg low_equal_reg;
  reg hit_reg;

  always @(posedge clk) begin
    high_greater_reg <= peak_scaled[NOISE_PRODUCT_W-1:HALF_W] > product[NOISE_PRODUCT_W-1:HALF_W];
    high_equal_reg   <= peak_scaled[NOISE_PRODUCT_W-1:HALF_W] == product[NOISE_PRODUCT_W-1:HALF_W];
    low_greater_reg  <= peak_scaled[HALF_W-1:0] > product[HALF_W-1:0];
    low_equal_reg    <= peak_scaled[HALF_W-1:0] == product[HALF_W-1:0];
  end

  always @(posedge clk) begin
    if (state_reg == STATE_HIT_COMPARE) begin
      hit_reg <= high_greater_reg || (high_equal_reg && (low_greater_reg || low_equal_reg));
    end
  end

  // fine stage control
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
    end else if (stop && (state_reg != STATE_IDLE) && (state_reg != STATE_RECORD)) begin
      state_reg <= STATE_RECORD;
    end else begin
      case (state_reg)
        STATE_IDLE: begin
          if (take) begin
            state_reg <= (take_outcome == OUTCOME_FINE) ? STATE_FINE : STATE_FORM;
          end
        end
        STATE_FINE: begin
          if (fine_done && noise_valid_reg) begin
            state_reg <= STATE_HIT;
          end
        end
        STATE_HIT: begin
          state_reg <= STATE_HIT_WAIT;
        end
        STATE_HIT_WAIT: begin
          if (multiply_done) begin
            state_reg <= STATE_HIT_COMPARE;
          end
        end
        STATE_HIT_COMPARE: begin
          state_reg <= STATE_FORM;
        end
        STATE_FORM: begin
          state_reg <= STATE_RECORD;
        end
        STATE_RECORD: begin
          if (!m_rec_valid || m_rec_ready) begin
            state_reg <= STATE_IDLE;
          end
        end
        default: begin
          state_reg <= STATE_IDLE;
        end
      endcase
    end
  end

  // record forming
  // The sum s0 + j reaches 16,401, so it takes one bit more than the phase
  // field, and one subtraction reduces it.
  wire [PHASE_SUM_W-1:0] phase_sum = {1'b0, fine_start_reg} +
      {{(PHASE_SUM_W - FINE_TAP_W) {1'b0}}, fine_tap_reg};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PHASE_SUM_W-1:0] phase_reduced = (phase_sum >= PHASE_WRAP) ? phase_sum - PHASE_WRAP :
      phase_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CODE_PHASE_SAMPLE_W-1:0] fine_phase = phase_reduced[CODE_PHASE_SAMPLE_W-1:0];
  wire [DOPPLER_W-1:0] fine_doppler = fine_center_reg +
      {{(DOPPLER_W - FINE_ROW_W) {1'b0}}, fine_row_reg} - 1'b1;
  wire peak_clip = |fine_peak_reg[FINE_SUM_W-1:FIGURE_W];
  wire noise_clip = |noise_reg[FINE_SUM_W-1:FIGURE_W];
  wire [FIGURE_W-1:0] peak_figure = peak_clip ? FIGURE_MAX : fine_peak_reg[FIGURE_W-1:0];
  wire [FIGURE_W-1:0] noise_figure = noise_clip ? FIGURE_MAX : noise_reg[FIGURE_W-1:0];
  wire [ROW_SUM_W-SUM_SHIFT-1:0] coarse_noise = job_sum_reg[ROW_SUM_W-1:SUM_SHIFT];

  function [RECORD_WORD_W-1:0] record_head;
    input [SEQ_W-1:0] seq;
    input [RANK_W-1:0] rank;
    input coarse;
    input sat;
    input [KIND_W-1:0] kind;
    input [CODE_SLOT_W-1:0] slot;
    input [PRN_W-1:0] prn;
    begin
      record_head = {seq, {RESERVED_W{1'b0}}, rank, coarse, sat, kind, slot, prn};
    end
  endfunction

  reg [RECORD_WORD_W-1:0] form_word0_reg;
  reg [RECORD_WORD_W-1:0] form_word1_reg;
  reg [RECORD_WORD_W-1:0] form_word2_reg;
  reg [RECORD_WORD_W-1:0] form_word3_reg;
  reg [RECORD_WORD_W-1:0] form_word4_reg;
  reg form_capture_error_reg;
  reg form_clip_reg;

  always @(posedge clk) begin
    if (state_reg == STATE_FORM) begin
      form_capture_error_reg <= 1'b0;
      form_clip_reg <= 1'b0;
      form_word1_reg <= {RECORD_WORD_W{1'b0}};
      form_word2_reg <= {RECORD_WORD_W{1'b0}};
      form_word3_reg <= {RECORD_WORD_W{1'b0}};
      form_word4_reg <= {RECORD_WORD_W{1'b0}};
      case (outcome_reg)
        OUTCOME_FINE: begin
          form_word0_reg <= record_head(
              job_seq_reg,
              fine_rank_reg,
              1'b0,
              job_sat_reg || peak_clip || noise_clip,
              hit_reg ? KIND_HIT : KIND_MISS,
              job_slot_reg,
              job_prn_reg
          );
          form_word1_reg <= {fine_doppler, {PHASE_PAD_W{1'b0}}, fine_phase};
          form_word2_reg <= peak_figure;
          form_word3_reg <= noise_figure;
          form_word4_reg <= {job_second_reg, job_second_lag_reg};
          form_clip_reg <= peak_clip || noise_clip;
        end
        OUTCOME_COARSE: begin
          form_word0_reg <= record_head(
              job_seq_reg, {RANK_W{1'b0}}, 1'b1, job_sat_reg, KIND_MISS, job_slot_reg, job_prn_reg
          );
          form_word1_reg <= {fine_doppler, {PHASE_PAD_W{1'b0}}, fine_phase};
          form_word2_reg <= {{(FIGURE_W - ROW_W) {1'b0}}, job_peak_reg};
          form_word3_reg <= {{(FIGURE_W - ROW_SUM_W + SUM_SHIFT) {1'b0}}, coarse_noise};
          form_word4_reg <= {job_second_reg, job_second_lag_reg};
        end
        OUTCOME_CAPTURE_ERROR: begin
          form_word0_reg <= record_head(
              job_seq_reg, {RANK_W{1'b0}}, 1'b1, 1'b0, KIND_CAPTURE_ERROR, job_slot_reg, job_prn_reg
          );
          form_capture_error_reg <= 1'b1;
        end
        default: begin
          form_word0_reg <= record_head(job_seq_reg, {RANK_W{1'b0}}, 1'b1, 1'b0, KIND_ABORT,
                                        job_slot_reg, job_prn_reg);
        end
      endcase
    end
  end

  // record register
  // During an abort every record not yet accepted leaves as an aborted one,
  // both the one on offer and any that arrives from the fine stage.
  reg rec_valid_reg;
  reg [RECORD_WORD_W-1:0] rec_word0_reg;
  reg [RECORD_WORD_W-1:0] rec_word1_reg;
  reg [RECORD_WORD_W-1:0] rec_word2_reg;
  reg [RECORD_WORD_W-1:0] rec_word3_reg;
  reg [RECORD_WORD_W-1:0] rec_word4_reg;
  reg rec_capture_error_reg;
  reg rec_clip_reg;
  reg capture_error_pulse_reg;
  reg clip_pulse_reg;
  wire rec_accept = rec_valid_reg && m_rec_ready;
  wire transfer = (state_reg == STATE_RECORD) && (!rec_valid_reg || m_rec_ready);

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_valid_reg           <= 1'b0;
      rec_capture_error_reg   <= 1'b0;
      rec_clip_reg            <= 1'b0;
      capture_error_pulse_reg <= 1'b0;
      clip_pulse_reg          <= 1'b0;
    end else begin
      capture_error_pulse_reg <= rec_accept && rec_capture_error_reg;
      clip_pulse_reg          <= rec_accept && rec_clip_reg;
      if (transfer) begin
        rec_valid_reg         <= 1'b1;
        rec_capture_error_reg <= form_capture_error_reg && !stop;
        rec_clip_reg          <= form_clip_reg && !stop;
      end else if (rec_accept) begin
        rec_valid_reg <= 1'b0;
      end else if (stop) begin
        rec_capture_error_reg <= 1'b0;
        rec_clip_reg          <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (transfer) begin
      if (stop) begin
        rec_word0_reg <= record_head(
            job_seq_reg, {RANK_W{1'b0}}, 1'b1, 1'b0, KIND_ABORT, job_slot_reg, job_prn_reg
        );
        rec_word1_reg <= {RECORD_WORD_W{1'b0}};
        rec_word2_reg <= {RECORD_WORD_W{1'b0}};
        rec_word3_reg <= {RECORD_WORD_W{1'b0}};
        rec_word4_reg <= {RECORD_WORD_W{1'b0}};
      end else begin
        rec_word0_reg <= form_word0_reg;
        rec_word1_reg <= form_word1_reg;
        rec_word2_reg <= form_word2_reg;
        rec_word3_reg <= form_word3_reg;
        rec_word4_reg <= form_word4_reg;
      end
    end else if (rec_valid_reg && !m_rec_ready && stop) begin
      rec_word0_reg <= record_head(
          rec_word0_reg[RECORD_WORD_W-1:RECORD_WORD_W-SEQ_W],
          {RANK_W{1'b0}},
          1'b1,
          1'b0,
          KIND_ABORT,
          rec_word0_reg[PRN_W+:CODE_SLOT_W],
          rec_word0_reg[PRN_W-1:0]
      );
      rec_word1_reg <= {RECORD_WORD_W{1'b0}};
      rec_word2_reg <= {RECORD_WORD_W{1'b0}};
      rec_word3_reg <= {RECORD_WORD_W{1'b0}};
      rec_word4_reg <= {RECORD_WORD_W{1'b0}};
    end
  end

  // abort completion
  assign abort_finish = aborting_reg && !flush_reg && !abort_req && frame_idle && !s_job_valid &&
      (used_reg == {ENTRIES{1'b0}}) && (state_reg == STATE_IDLE) && !rec_valid_reg;

  // outputs
  assign aborting = aborting_reg;
  assign flush = flush_reg;
  assign abort_done = abort_done_reg;
  assign busy = (used_reg != {ENTRIES{1'b0}}) || (state_reg != STATE_IDLE) || rec_valid_reg;
  assign handoff_take = take;

  assign m_fine_valid = fine_cmd_valid_reg;
  assign m_fine_slot = job_slot_reg;
  assign m_fine_m = job_m_reg;
  assign m_fine_start = job_start_reg[command_rank_reg[RANK_W-1:0]];
  assign m_fine_doppler = job_doppler_reg[command_rank_reg[RANK_W-1:0]];
  assign m_fine_if_step = job_if_step_reg;
  assign s_fine_ready = fine_take;

  assign m_rec_valid = rec_valid_reg;
  assign m_rec_word0 = rec_word0_reg;
  assign m_rec_word1 = rec_word1_reg;
  assign m_rec_word2 = rec_word2_reg;
  assign m_rec_word3 = rec_word3_reg;
  assign m_rec_word4 = rec_word4_reg;
  assign capture_error = capture_error_pulse_reg;
  assign clip_event = clip_pulse_reg;

endmodule
