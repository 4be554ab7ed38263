module sacq_row_collect #(
    parameter LANES = 1
) (
    input wire clk,
    input wire rst_n,
    input wire stop,

    // job allocation
    input wire        alloc_valid,
    input wire        alloc_entry,
    input wire        alloc_capture_error,
    input wire        alloc_parity,
    input wire [ 7:0] alloc_center,
    input wire [ 4:0] alloc_rows,
    input wire [15:0] alloc_threshold,

    // row results
    input wire [   LANES-1:0] det_row_valid,
    input wire [ LANES*5-1:0] det_row_index,
    input wire [   LANES-1:0] det_row_job,
    input wire [LANES*28-1:0] det_row_peak,
    input wire [LANES*11-1:0] det_row_lag,
    // the record keeps only the high bits of the second peak
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [LANES*28-1:0] det_row_second,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [LANES*11-1:0] det_row_second_lag,
    input wire [LANES*39-1:0] det_row_sum,
    input wire [   LANES-1:0] det_row_sat,

    // saturation reports
    input  wire [   LANES-1:0] fft_out_last,
    input  wire [   LANES-1:0] fft_out_sat,
    input  wire [LANES*19-1:0] fft_out_tag,
    input  wire [   LANES-1:0] sp_out_last,
    input  wire [   LANES-1:0] sp_out_sat,
    input  wire [LANES*19-1:0] sp_out_tag,
    output wire [         4:0] sat_event,

    // coarse results and candidate lists per handoff entry, rank 0 first
    output wire         coarse_done,
    output wire         coarse_entry,
    output wire [  1:0] result_passed,
    output wire [  5:0] result_listed,
    output wire [111:0] result_start,
    output wire [127:0] result_doppler,
    output wire [ 55:0] result_peak,
    output wire [ 77:0] result_sum,
    output wire [ 41:0] result_second,
    output wire [ 21:0] result_second_lag,
    output wire [  1:0] result_sat
);

  `include "sacq_defs.vh"

  localparam integer ENTRIES = 2;
  localparam integer QUEUE_SLOTS = 2;
  localparam integer LIST_SLOTS = ENTRIES * FINE_CANDIDATES;
  localparam integer POSITION_W = 2;
  localparam integer LIST_SLOT_W = POSITION_W + 1;
  localparam integer PRODUCT_W = ROW_W + ROW_SUM_W;
  localparam integer SCREEN_SHIFT = 19;
  localparam integer SCREEN_W = ROW_W + SCREEN_SHIFT;
  localparam integer HALF_W = (PRODUCT_W + 1) / 2;
  localparam integer CELL_W = FFT_LOG2 + 10;
  localparam integer CELL_ROUND = RESAMPLE_DEN / 2;
  localparam integer CELL_SHIFT = 7;
  localparam integer SAT_EVENTS = 5;

  localparam [CELL_W-1:0] CELL_OFFSET = CELL_ROUND[CELL_W-1:0];
  localparam [CODE_PHASE_SAMPLE_W-1:0] WINDOW_BACK = FINE_HALF_WINDOW[CODE_PHASE_SAMPLE_W-1:0];
  localparam [CODE_PHASE_SAMPLE_W-1:0] WINDOW_WRAP =
      SAMPLES_PER_MS[CODE_PHASE_SAMPLE_W-1:0] - FINE_HALF_WINDOW[CODE_PHASE_SAMPLE_W-1:0];
  localparam integer ROW_OFFSET_VALUE = 2 * ROW_CENTER;
  localparam [DOPPLER_W-1:0] ROW_OFFSET = ROW_OFFSET_VALUE[DOPPLER_W-1:0];
  localparam [CANDIDATE_W-1:0] LIST_FULL = FINE_CANDIDATES[CANDIDATE_W-1:0];

  // engine states
  localparam integer STATE_W = 4;
  localparam [STATE_W-1:0] STATE_IDLE = 4'd0;
  localparam [STATE_W-1:0] STATE_CELL = 4'd1;
  localparam [STATE_W-1:0] STATE_START = 4'd2;
  localparam [STATE_W-1:0] STATE_LAUNCH = 4'd3;
  localparam [STATE_W-1:0] STATE_MULTIPLY = 4'd4;
  localparam [STATE_W-1:0] STATE_COMPARE = 4'd5;
  localparam [STATE_W-1:0] STATE_DECIDE = 4'd6;
  localparam [STATE_W-1:0] STATE_INSERT = 4'd7;
  localparam [STATE_W-1:0] STATE_SCREEN = 4'd8;
  localparam [STATE_W-1:0] STATE_SCREEN_WAIT = 4'd9;
  localparam [STATE_W-1:0] STATE_SCREEN_COMPARE = 4'd10;
  localparam [STATE_W-1:0] STATE_PASS = 4'd11;
  localparam [STATE_W-1:0] STATE_FINISH = 4'd12;

  integer lane;
  integer entry;

  // job parameters per entry
  reg [ROW_INDEX_W-1:0] rows_reg[0:ENTRIES-1];
  reg [THRESHOLD_W-1:0] threshold_reg[0:ENTRIES-1];
  reg [CENTER_W-1:0] center_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] parity_entry_reg;

  always @(posedge clk) begin
    if (alloc_valid && !alloc_capture_error) begin
      rows_reg[alloc_entry] <= alloc_rows;
      threshold_reg[alloc_entry] <= alloc_threshold;
      center_reg[alloc_entry] <= alloc_center;
    end
  end

  // Frames carry a parity that toggles per frame job, while a capture-error
  // job also takes a handoff entry, so the two are mapped here.
  always @(posedge clk) begin
    if (!rst_n) begin
      parity_entry_reg <= {ENTRIES{1'b0}};
    end else if (alloc_valid && !alloc_capture_error) begin
      parity_entry_reg[alloc_parity] <= alloc_entry;
    end
  end

  // saturation per entry
  reg [ENTRIES-1:0] sat_reg;
  reg [ENTRIES-1:0] sat_hit;
  reg [SAT_EVENTS-1:0] sat_event_reg;
  reg [SAT_EVENTS-1:0] sat_event_next;
  reg [TAG_W-1:0] report_tag;
  reg report_entry;

  always @(*) begin
    sat_hit = {ENTRIES{1'b0}};
    sat_event_next = {SAT_EVENTS{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      report_tag   = fft_out_tag[lane*TAG_W+:TAG_W];
      report_entry = parity_entry_reg[report_tag[TAG_JOB]];
      if (fft_out_last[lane] && fft_out_sat[lane]) begin
        sat_hit[report_entry] = 1'b1;
        case (report_tag[TAG_TYPE_LSB+:2])
          FRAME_CODE: sat_event_next[0] = 1'b1;
          FRAME_SIGNAL: sat_event_next[1] = 1'b1;
          default: sat_event_next[2] = 1'b1;
        endcase
      end
      report_tag   = sp_out_tag[lane*TAG_W+:TAG_W];
      report_entry = parity_entry_reg[report_tag[TAG_JOB]];
      if (sp_out_last[lane] && sp_out_sat[lane]) begin
        sat_hit[report_entry] = 1'b1;
        sat_event_next[3] = 1'b1;
      end
      report_entry = parity_entry_reg[det_row_job[lane]];
      if (det_row_valid[lane] && det_row_sat[lane]) begin
        sat_hit[report_entry] = 1'b1;
        sat_event_next[4] = 1'b1;
      end
    end
  end

  wire [ENTRIES-1:0] alloc_mask = alloc_valid ? ({{(ENTRIES - 1) {1'b0}}, 1'b1} << alloc_entry) :
      {ENTRIES{1'b0}};

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      sat_reg       <= {ENTRIES{1'b0}};
      sat_event_reg <= {SAT_EVENTS{1'b0}};
    end else begin
      sat_reg       <= (sat_reg | sat_hit) & ~alloc_mask;
      sat_event_reg <= sat_event_next;
    end
  end

  // row queue
  // Both lanes of the large build report a round's rows in the same cycle,
  // and a round takes at least 2,048 cycles, so two slots never overflow.
  reg [QUEUE_SLOTS-1:0] queue_valid_reg;
  reg [ROW_INDEX_W-1:0] queue_index_reg[0:QUEUE_SLOTS-1];
  reg queue_entry_reg[0:QUEUE_SLOTS-1];
  reg [ROW_W-1:0] queue_peak_reg[0:QUEUE_SLOTS-1];
  reg [FFT_LOG2-1:0] queue_lag_reg[0:QUEUE_SLOTS-1];
  reg [ROW_SUM_W-1:0] queue_sum_reg[0:QUEUE_SLOTS-1];
  reg [SECOND_W-1:0] queue_second_reg[0:QUEUE_SLOTS-1];
  reg [FFT_LOG2-1:0] queue_second_lag_reg[0:QUEUE_SLOTS-1];
  reg [QUEUE_SLOTS-1:0] queue_claim;
  reg [LANES-1:0] lane_slot;

  always @(*) begin
    queue_claim = {QUEUE_SLOTS{1'b0}};
    lane_slot   = {LANES{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (det_row_valid[lane]) begin
        if (!queue_valid_reg[0] && !queue_claim[0]) begin
          queue_claim[0] = 1'b1;
        end else begin
          queue_claim[1]  = 1'b1;
          lane_slot[lane] = 1'b1;
        end
      end
    end
  end

  reg [STATE_W-1:0] state_reg;
  wire engine_idle = (state_reg == STATE_IDLE);
  wire queue_take = engine_idle && (queue_valid_reg != {QUEUE_SLOTS{1'b0}});
  wire take_slot = !queue_valid_reg[0];
  wire [QUEUE_SLOTS-1:0] take_mask = queue_take ? (take_slot ? 2'b10 : 2'b01) : 2'b00;

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      queue_valid_reg <= {QUEUE_SLOTS{1'b0}};
    end else begin
      queue_valid_reg <= (queue_valid_reg & ~take_mask) | queue_claim;
    end
  end

  always @(posedge clk) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (det_row_valid[lane]) begin
        queue_index_reg[lane_slot[lane]] <= det_row_index[lane*ROW_INDEX_W+:ROW_INDEX_W];
        queue_entry_reg[lane_slot[lane]] <= parity_entry_reg[det_row_job[lane]];
        queue_peak_reg[lane_slot[lane]] <= det_row_peak[lane*ROW_W+:ROW_W];
        queue_lag_reg[lane_slot[lane]] <= det_row_lag[lane*FFT_LOG2+:FFT_LOG2];
        queue_sum_reg[lane_slot[lane]] <= det_row_sum[lane*ROW_SUM_W+:ROW_SUM_W];
        queue_second_reg[lane_slot[lane]] <= det_row_second[lane*ROW_W+SECOND_SHIFT+:SECOND_W];
        queue_second_lag_reg[lane_slot[lane]] <= det_row_second_lag[lane*FFT_LOG2+:FFT_LOG2];
      end
    end
  end

  // candidate row
  reg candidate_entry_reg;
  reg [ROW_INDEX_W-1:0] candidate_index_reg;
  reg [ROW_W-1:0] candidate_peak_reg;
  reg [FFT_LOG2-1:0] candidate_lag_reg;
  reg [ROW_SUM_W-1:0] candidate_sum_reg;
  reg candidate_zero_reg;
  reg [SECOND_W-1:0] candidate_second_reg;
  reg [FFT_LOG2-1:0] candidate_second_lag_reg;
  reg [CODE_PHASE_SAMPLE_W-1:0] candidate_phase_reg;
  reg [CODE_PHASE_SAMPLE_W-1:0] candidate_start_reg;
  reg [DOPPLER_W-1:0] candidate_doppler_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      candidate_entry_reg <= 1'b0;
    end else if (queue_take) begin
      candidate_entry_reg <= queue_entry_reg[take_slot];
    end
  end

  always @(posedge clk) begin
    if (queue_take) begin
      candidate_index_reg <= queue_index_reg[take_slot];
      candidate_peak_reg <= queue_peak_reg[take_slot];
      candidate_lag_reg <= queue_lag_reg[take_slot];
      candidate_sum_reg <= queue_sum_reg[take_slot];
      candidate_zero_reg <= (queue_sum_reg[take_slot] == {ROW_SUM_W{1'b0}});
      candidate_second_reg <= queue_second_reg[take_slot];
      candidate_second_lag_reg <= queue_second_lag_reg[take_slot];
    end
  end

  // candidate cell: code phase, window start and doppler
  wire [CENTER_W-1:0] entry_center = center_reg[candidate_entry_reg];
  // the low CELL_SHIFT bits are the fraction that the rounding drops
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CELL_W-1:0] cell_scaled = {candidate_lag_reg, 10'd0} - {10'd0, candidate_lag_reg} +
      CELL_OFFSET;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DOPPLER_W-1:0] cell_doppler = {{(DOPPLER_W - CENTER_W) {entry_center[CENTER_W-1]}}, entry_center} +
      {{(DOPPLER_W - ROW_INDEX_W - 1) {1'b0}}, candidate_index_reg, 1'b0} - ROW_OFFSET;
  wire [CODE_PHASE_SAMPLE_W-1:0] window_start = (candidate_phase_reg >= WINDOW_BACK) ?
      candidate_phase_reg - WINDOW_BACK : candidate_phase_reg + WINDOW_WRAP;

  always @(posedge clk) begin
    if (state_reg == STATE_CELL) begin
      candidate_phase_reg   <= cell_scaled[CELL_W-1:CELL_SHIFT];
      candidate_doppler_reg <= cell_doppler;
    end
    if (state_reg == STATE_START) begin
      candidate_start_reg <= window_start;
    end
  end

  // candidate lists, four slots per entry
  reg [ROW_INDEX_W-1:0] list_index_reg[0:LIST_SLOTS-1];
  reg [ROW_W-1:0] list_peak_reg[0:LIST_SLOTS-1];
  reg [ROW_SUM_W-1:0] list_sum_reg[0:LIST_SLOTS-1];
  reg list_zero_reg[0:LIST_SLOTS-1];
  reg [CODE_PHASE_SAMPLE_W-1:0] list_start_reg[0:LIST_SLOTS-1];
  reg [DOPPLER_W-1:0] list_doppler_reg[0:LIST_SLOTS-1];
  reg [CANDIDATE_W-1:0] listed_reg[0:ENTRIES-1];
  reg [ROW_INDEX_W-1:0] count_reg[0:ENTRIES-1];

  // The candidate moves up from the first free slot, one listed cell per
  // compare, and each cell it beats moves down one slot.
  reg [CANDIDATE_W-1:0] position_reg;
  wire [CANDIDATE_W-1:0] position_above = position_reg - 1'b1;
  wire position_free = (position_reg != LIST_FULL);
  wire [LIST_SLOT_W-1:0] slot_here = {candidate_entry_reg, position_reg[POSITION_W-1:0]};
  wire [LIST_SLOT_W-1:0] slot_above = {candidate_entry_reg, position_above[POSITION_W-1:0]};
  wire [LIST_SLOT_W-1:0] slot_best = {candidate_entry_reg, {POSITION_W{1'b0}}};
  wire screen_start = (state_reg == STATE_SCREEN);
  wire [LIST_SLOT_W-1:0] slot_compared = screen_start ? slot_best : slot_above;

  wire [CANDIDATE_W-1:0] entry_listed = listed_reg[candidate_entry_reg];
  wire [ROW_INDEX_W-1:0] entry_count = count_reg[candidate_entry_reg];
  wire [ROW_INDEX_W-1:0] entry_rows = rows_reg[candidate_entry_reg];
  wire [THRESHOLD_W-1:0] entry_threshold = threshold_reg[candidate_entry_reg];
  wire [ROW_INDEX_W-1:0] count_step = entry_count + 1'b1;

  // cross products with S, the row sum or 1 when the sum is 0
  wire compare_start = (state_reg == STATE_LAUNCH);
  wire [ROW_W-1:0] compared_peak = list_peak_reg[slot_compared];
  wire [ROW_SUM_W-1:0] compared_scale = {
    list_sum_reg[slot_compared][ROW_SUM_W-1:1],
    list_sum_reg[slot_compared][0] | list_zero_reg[slot_compared]
  };
  wire [ROW_SUM_W-1:0] candidate_scale = {
    candidate_sum_reg[ROW_SUM_W-1:1], candidate_sum_reg[0] | candidate_zero_reg
  };
  wire [ROW_W-1:0] left_a = screen_start ? {{(ROW_W - THRESHOLD_W) {1'b0}}, entry_threshold} :
      candidate_peak_reg;
  // each wait ends on done, so busy is left unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire left_busy;
  wire right_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  wire left_done;
  wire right_done;
  wire [PRODUCT_W-1:0] left_product;
  wire [PRODUCT_W-1:0] right_product;

  sacq_serial_multiplier #(
      .A_W(ROW_W),
      .B_W(ROW_SUM_W)
  ) u_left (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (stop),
      .start  (compare_start || screen_start),
      .a      (left_a),
      .b      (compared_scale),
      .busy   (left_busy),
      .done   (left_done),
      .product(left_product)
  );

  sacq_serial_multiplier #(
      .A_W(ROW_W),
      .B_W(ROW_SUM_W)
  ) u_right (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (stop),
      .start  (compare_start),
      .a      (compared_peak),
      .b      (candidate_scale),
      .busy   (right_busy),
      .done   (right_done),
      .product(right_product)
  );

  // two-step compare, halves first
  wire [PRODUCT_W-1:0] screen_left = {
    {(PRODUCT_W - SCREEN_W) {1'b0}}, list_peak_reg[slot_best], {SCREEN_SHIFT{1'b0}}
  };
  wire [PRODUCT_W-1:0] compare_left = (state_reg == STATE_SCREEN_COMPARE) ? screen_left :
      left_product;
  wire [PRODUCT_W-1:0] compare_right = (state_reg == STATE_SCREEN_COMPARE) ? left_product :
      right_product;
  reg high_greater_reg;
  reg high_equal_reg;
  reg low_greater_reg;
  reg low_equal_reg;
  reg left_done_reg;
  reg right_done_reg;

  always @(posedge clk) begin
    high_greater_reg <= compare_left[PRODUCT_W-1:HALF_W] > compare_right[PRODUCT_W-1:HALF_W];
    high_equal_reg   <= compare_left[PRODUCT_W-1:HALF_W] == compare_right[PRODUCT_W-1:HALF_W];
    low_greater_reg  <= compare_left[HALF_W-1:0] > compare_right[HALF_W-1:0];
    low_equal_reg    <= compare_left[HALF_W-1:0] == compare_right[HALF_W-1:0];
  end

  wire compare_greater = high_greater_reg || (high_equal_reg && low_greater_reg);
  wire compare_equal = high_equal_reg && low_equal_reg;
  wire candidate_better = compare_greater ||
      (compare_equal && (candidate_index_reg < list_index_reg[slot_above]));
  reg passed_reg;

  always @(posedge clk) begin
    if (!rst_n || stop || compare_start) begin
      left_done_reg  <= 1'b0;
      right_done_reg <= 1'b0;
    end else begin
      if (left_done) begin
        left_done_reg <= 1'b1;
      end
      if (right_done) begin
        right_done_reg <= 1'b1;
      end
    end
  end

  // engine
  always @(posedge clk) begin
    if (!rst_n || stop) begin
      state_reg <= STATE_IDLE;
    end else begin
      case (state_reg)
        STATE_IDLE: begin
          if (queue_take) begin
            state_reg <= STATE_CELL;
          end
        end
        STATE_CELL: begin
          state_reg <= STATE_START;
        end
        STATE_START: begin
          state_reg <= (entry_listed == {CANDIDATE_W{1'b0}}) ? STATE_INSERT : STATE_LAUNCH;
        end
        STATE_LAUNCH: begin
          state_reg <= STATE_MULTIPLY;
        end
        STATE_MULTIPLY: begin
          if ((left_done_reg || left_done) && (right_done_reg || right_done)) begin
            state_reg <= STATE_COMPARE;
          end
        end
        STATE_COMPARE: begin
          state_reg <= STATE_DECIDE;
        end
        STATE_DECIDE: begin
          if (candidate_better && (position_above != {CANDIDATE_W{1'b0}})) begin
            state_reg <= STATE_LAUNCH;
          end else begin
            state_reg <= STATE_INSERT;
          end
        end
        STATE_INSERT: begin
          state_reg <= (count_step == entry_rows) ? STATE_SCREEN : STATE_IDLE;
        end
        STATE_SCREEN: begin
          state_reg <= STATE_SCREEN_WAIT;
        end
        STATE_SCREEN_WAIT: begin
          if (left_done) begin
            state_reg <= STATE_SCREEN_COMPARE;
          end
        end
        STATE_SCREEN_COMPARE: begin
          state_reg <= STATE_PASS;
        end
        STATE_PASS: begin
          state_reg <= STATE_FINISH;
        end
        STATE_FINISH: begin
          state_reg <= STATE_IDLE;
        end
        default: begin
          state_reg <= STATE_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      position_reg <= {CANDIDATE_W{1'b0}};
    end else if (state_reg == STATE_START) begin
      position_reg <= entry_listed;
    end else if ((state_reg == STATE_DECIDE) && candidate_better) begin
      position_reg <= position_above;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      passed_reg <= 1'b0;
    end else if (state_reg == STATE_PASS) begin
      passed_reg <= compare_greater || compare_equal;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        count_reg[entry]  <= {ROW_INDEX_W{1'b0}};
        listed_reg[entry] <= {CANDIDATE_W{1'b0}};
      end
    end else begin
      if (alloc_valid) begin
        count_reg[alloc_entry]  <= {ROW_INDEX_W{1'b0}};
        listed_reg[alloc_entry] <= {CANDIDATE_W{1'b0}};
      end
      if (state_reg == STATE_INSERT) begin
        count_reg[candidate_entry_reg] <= count_step;
        if (entry_listed != LIST_FULL) begin
          listed_reg[candidate_entry_reg] <= entry_listed + 1'b1;
        end
      end
    end
  end

  // list moves: a beaten cell steps down, the candidate takes the slot it reached
  always @(posedge clk) begin
    if ((state_reg == STATE_DECIDE) && candidate_better && position_free) begin
      list_index_reg[slot_here]   <= list_index_reg[slot_above];
      list_peak_reg[slot_here]    <= list_peak_reg[slot_above];
      list_sum_reg[slot_here]     <= list_sum_reg[slot_above];
      list_zero_reg[slot_here]    <= list_zero_reg[slot_above];
      list_start_reg[slot_here]   <= list_start_reg[slot_above];
      list_doppler_reg[slot_here] <= list_doppler_reg[slot_above];
    end else if ((state_reg == STATE_INSERT) && position_free) begin
      list_index_reg[slot_here]   <= candidate_index_reg;
      list_peak_reg[slot_here]    <= candidate_peak_reg;
      list_sum_reg[slot_here]     <= candidate_sum_reg;
      list_zero_reg[slot_here]    <= candidate_zero_reg;
      list_start_reg[slot_here]   <= candidate_start_reg;
      list_doppler_reg[slot_here] <= candidate_doppler_reg;
    end
  end

  // second peak of the best row, one per entry
  // Only a row that reaches the first slot can be the best row, so the lower
  // slots keep no second peak.
  reg [SECOND_W-1:0] best_second_reg[0:ENTRIES-1];
  reg [FFT_LOG2-1:0] best_second_lag_reg[0:ENTRIES-1];

  always @(posedge clk) begin
    if ((state_reg == STATE_INSERT) && (position_reg == {CANDIDATE_W{1'b0}})) begin
      best_second_reg[candidate_entry_reg]     <= candidate_second_reg;
      best_second_lag_reg[candidate_entry_reg] <= candidate_second_lag_reg;
    end
  end

  // results
  reg [ENTRIES-1:0] result_passed_reg;
  reg coarse_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      result_passed_reg <= {ENTRIES{1'b0}};
    end else if (state_reg == STATE_FINISH) begin
      result_passed_reg[candidate_entry_reg] <= passed_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      coarse_done_reg <= 1'b0;
    end else begin
      coarse_done_reg <= (state_reg == STATE_FINISH);
    end
  end

  genvar slot;
  generate
    for (slot = 0; slot < LIST_SLOTS; slot = slot + 1) begin : g_list
      assign result_start[slot*CODE_PHASE_SAMPLE_W+:CODE_PHASE_SAMPLE_W] = list_start_reg[slot];
      assign result_doppler[slot*DOPPLER_W+:DOPPLER_W] = list_doppler_reg[slot];
    end
    for (slot = 0; slot < ENTRIES; slot = slot + 1) begin : g_result
      assign result_listed[slot*CANDIDATE_W+:CANDIDATE_W] = listed_reg[slot];
      assign result_peak[slot*ROW_W+:ROW_W] = list_peak_reg[slot*FINE_CANDIDATES];
      assign result_sum[slot*ROW_SUM_W+:ROW_SUM_W] = list_sum_reg[slot*FINE_CANDIDATES];
      assign result_second[slot*SECOND_W+:SECOND_W] = best_second_reg[slot];
      assign result_second_lag[slot*FFT_LOG2+:FFT_LOG2] = best_second_lag_reg[slot];
    end
  endgenerate

  assign result_passed = result_passed_reg;
  assign result_sat    = sat_reg;
  assign sat_event     = sat_event_reg;
  assign coarse_done   = coarse_done_reg;
  assign coarse_entry  = candidate_entry_reg;

endmodule
