module sacq_row_collect (
    clk,
    rst_n,
    stop,
    alloc_valid,
    alloc_entry,
    alloc_capture_error,
    alloc_parity,
    alloc_center,
    alloc_rows,
    alloc_threshold,
    det_row_valid,
    det_row_index,
    det_row_job,
    det_row_peak,
    det_row_lag,
    det_row_sum,
    det_row_sat,
    fft_out_last,
    fft_out_sat,
    fft_out_tag,
    sp_out_last,
    sp_out_sat,
    sp_out_tag,
    sat_event,
    coarse_done,
    coarse_entry,
    result_passed,
    result_code_phase,
    result_start,
    result_doppler,
    result_peak,
    result_sum,
    result_sat
);

  parameter LANES = 1;

  /* verilator lint_off UNUSEDPARAM */
  `include "sacq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ENTRIES = 2;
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

  // engine states
  localparam integer STATE_W = 4;
  localparam [STATE_W-1:0] STATE_IDLE = 4'd0;
  localparam [STATE_W-1:0] STATE_START = 4'd1;
  localparam [STATE_W-1:0] STATE_MULTIPLY = 4'd2;
  localparam [STATE_W-1:0] STATE_COMPARE = 4'd3;
  localparam [STATE_W-1:0] STATE_DECIDE = 4'd4;
  localparam [STATE_W-1:0] STATE_UPDATE = 4'd5;
  localparam [STATE_W-1:0] STATE_SCREEN = 4'd6;
  localparam [STATE_W-1:0] STATE_SCREEN_WAIT = 4'd7;
  localparam [STATE_W-1:0] STATE_SCREEN_COMPARE = 4'd8;
  localparam [STATE_W-1:0] STATE_CELL = 4'd9;
  localparam [STATE_W-1:0] STATE_FINISH = 4'd10;

  input wire clk;
  input wire rst_n;
  input wire stop;

  // job allocation
  input wire alloc_valid;
  input wire alloc_entry;
  input wire alloc_capture_error;
  input wire alloc_parity;
  input wire [CENTER_W-1:0] alloc_center;
  input wire [ROW_INDEX_W-1:0] alloc_rows;
  input wire [THRESHOLD_W-1:0] alloc_threshold;

  // row results
  input wire [LANES-1:0] det_row_valid;
  input wire [LANES*ROW_INDEX_W-1:0] det_row_index;
  input wire [LANES-1:0] det_row_job;
  input wire [LANES*ROW_W-1:0] det_row_peak;
  input wire [LANES*FFT_LOG2-1:0] det_row_lag;
  input wire [LANES*ROW_SUM_W-1:0] det_row_sum;
  input wire [LANES-1:0] det_row_sat;

  // saturation reports
  input wire [LANES-1:0] fft_out_last;
  input wire [LANES-1:0] fft_out_sat;
  input wire [LANES*TAG_W-1:0] fft_out_tag;
  input wire [LANES-1:0] sp_out_last;
  input wire [LANES-1:0] sp_out_sat;
  input wire [LANES*TAG_W-1:0] sp_out_tag;
  output wire [SAT_EVENTS-1:0] sat_event;

  // coarse results per handoff entry
  output wire coarse_done;
  output wire coarse_entry;
  output wire [ENTRIES-1:0] result_passed;
  output wire [ENTRIES*CODE_PHASE_SAMPLE_W-1:0] result_code_phase;
  output wire [ENTRIES*CODE_PHASE_SAMPLE_W-1:0] result_start;
  output wire [ENTRIES*DOPPLER_W-1:0] result_doppler;
  output wire [ENTRIES*ROW_W-1:0] result_peak;
  output wire [ENTRIES*ROW_SUM_W-1:0] result_sum;
  output wire [ENTRIES-1:0] result_sat;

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

  // input buffers, one row per lane
  // A lane delivers a row at most every 2,048 cycles, far longer than the
  // engine needs for one, so a single register per lane cannot overflow.
  reg [LANES-1:0] buffer_valid_reg;
  reg [ROW_INDEX_W-1:0] buffer_index_reg[0:LANES-1];
  reg buffer_entry_reg[0:LANES-1];
  reg [ROW_W-1:0] buffer_peak_reg[0:LANES-1];
  reg [FFT_LOG2-1:0] buffer_lag_reg[0:LANES-1];
  reg [ROW_SUM_W-1:0] buffer_sum_reg[0:LANES-1];
  reg [LANES-1:0] buffer_take;
  reg take_lane;

  always @(*) begin
    buffer_take = {LANES{1'b0}};
    take_lane   = 1'b0;
    if (buffer_valid_reg[0]) begin
      buffer_take[0] = 1'b1;
    end else if (buffer_valid_reg[LANES-1]) begin
      buffer_take[LANES-1] = 1'b1;
      take_lane = (LANES == 2);
    end
  end

  wire engine_idle;

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      buffer_valid_reg <= {LANES{1'b0}};
    end else begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (det_row_valid[lane]) begin
          buffer_valid_reg[lane] <= 1'b1;
        end else if (engine_idle && buffer_take[lane]) begin
          buffer_valid_reg[lane] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (det_row_valid[lane]) begin
        buffer_index_reg[lane] <= det_row_index[lane*ROW_INDEX_W+:ROW_INDEX_W];
        buffer_entry_reg[lane] <= parity_entry_reg[det_row_job[lane]];
        buffer_peak_reg[lane]  <= det_row_peak[lane*ROW_W+:ROW_W];
        buffer_lag_reg[lane]   <= det_row_lag[lane*FFT_LOG2+:FFT_LOG2];
        buffer_sum_reg[lane]   <= det_row_sum[lane*ROW_SUM_W+:ROW_SUM_W];
      end
    end
  end

  // best row per entry
  reg [ROW_INDEX_W-1:0] count_reg[0:ENTRIES-1];
  reg [ROW_INDEX_W-1:0] best_index_reg[0:ENTRIES-1];
  reg [ROW_W-1:0] best_peak_reg[0:ENTRIES-1];
  reg [FFT_LOG2-1:0] best_lag_reg[0:ENTRIES-1];
  reg [ROW_SUM_W-1:0] best_sum_reg[0:ENTRIES-1];

  // candidate
  reg [STATE_W-1:0] state_reg;
  reg candidate_entry_reg;
  reg [ROW_INDEX_W-1:0] candidate_index_reg;
  reg [ROW_W-1:0] candidate_peak_reg;
  reg [FFT_LOG2-1:0] candidate_lag_reg;
  reg [ROW_SUM_W-1:0] candidate_sum_reg;

  assign engine_idle = (state_reg == STATE_IDLE);

  // constant indexes, because the second slot only exists with two lanes
  always @(posedge clk) begin
    if (engine_idle && (buffer_valid_reg != {LANES{1'b0}})) begin
      if (take_lane) begin
        candidate_entry_reg <= buffer_entry_reg[LANES-1];
        candidate_index_reg <= buffer_index_reg[LANES-1];
        candidate_peak_reg  <= buffer_peak_reg[LANES-1];
        candidate_lag_reg   <= buffer_lag_reg[LANES-1];
        candidate_sum_reg   <= buffer_sum_reg[LANES-1];
      end else begin
        candidate_entry_reg <= buffer_entry_reg[0];
        candidate_index_reg <= buffer_index_reg[0];
        candidate_peak_reg  <= buffer_peak_reg[0];
        candidate_lag_reg   <= buffer_lag_reg[0];
        candidate_sum_reg   <= buffer_sum_reg[0];
      end
    end
  end

  wire [ROW_INDEX_W-1:0] entry_count = count_reg[candidate_entry_reg];
  wire [ROW_INDEX_W-1:0] entry_best_index = best_index_reg[candidate_entry_reg];
  wire [ROW_W-1:0] entry_best_peak = best_peak_reg[candidate_entry_reg];
  wire [FFT_LOG2-1:0] entry_best_lag = best_lag_reg[candidate_entry_reg];
  wire [ROW_SUM_W-1:0] entry_best_sum = best_sum_reg[candidate_entry_reg];
  wire [THRESHOLD_W-1:0] entry_threshold = threshold_reg[candidate_entry_reg];
  wire [CENTER_W-1:0] entry_center = center_reg[candidate_entry_reg];
  wire [ROW_INDEX_W-1:0] entry_rows = rows_reg[candidate_entry_reg];
  wire first_row = (entry_count == {ROW_INDEX_W{1'b0}});
  wire [ROW_INDEX_W-1:0] count_step = entry_count + 1'b1;

  // cross products: candidate peak x best sum against best peak x candidate sum
  wire screen_start = (state_reg == STATE_SCREEN);
  wire compare_start = (state_reg == STATE_START) && !first_row;
  wire [ROW_W-1:0] left_a = screen_start ? {{(ROW_W - THRESHOLD_W) {1'b0}}, entry_threshold} :
      candidate_peak_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire left_busy;
  wire left_done;
  wire [PRODUCT_W-1:0] left_product;
  wire right_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  wire right_done;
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
      .b      (entry_best_sum),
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
      .a      (entry_best_peak),
      .b      (candidate_sum_reg),
      .busy   (right_busy),
      .done   (right_done),
      .product(right_product)
  );

  // two-step compare, halves first
  wire [PRODUCT_W-1:0] screen_left = {
    {(PRODUCT_W - SCREEN_W) {1'b0}}, entry_best_peak, {SCREEN_SHIFT{1'b0}}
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
  reg  better_reg;
  reg  passed_reg;

  always @(posedge clk) begin
    if (!rst_n || stop || (state_reg == STATE_START)) begin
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

  // coarse cell
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CELL_W-1:0] cell_scaled = {entry_best_lag, 10'd0} - {10'd0, entry_best_lag} + CELL_OFFSET;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CODE_PHASE_SAMPLE_W-1:0] cell_code_phase = cell_scaled[CELL_W-1:CELL_SHIFT];
  wire [DOPPLER_W-1:0] cell_doppler = {{(DOPPLER_W - CENTER_W) {entry_center[CENTER_W-1]}}, entry_center} +
      {{(DOPPLER_W - ROW_INDEX_W - 1) {1'b0}}, entry_best_index, 1'b0} - ROW_OFFSET;
  reg [CODE_PHASE_SAMPLE_W-1:0] cell_code_phase_reg;
  reg [DOPPLER_W-1:0] cell_doppler_reg;
  wire [CODE_PHASE_SAMPLE_W-1:0] window_start = (cell_code_phase_reg >= WINDOW_BACK) ?
      cell_code_phase_reg - WINDOW_BACK : cell_code_phase_reg + WINDOW_WRAP;

  always @(posedge clk) begin
    if (state_reg == STATE_SCREEN_COMPARE) begin
      cell_code_phase_reg <= cell_code_phase;
      cell_doppler_reg    <= cell_doppler;
    end
  end

  // engine
  always @(posedge clk) begin
    if (!rst_n || stop) begin
      state_reg <= STATE_IDLE;
    end else begin
      case (state_reg)
        STATE_IDLE: begin
          if (buffer_valid_reg != {LANES{1'b0}}) begin
            state_reg <= STATE_START;
          end
        end
        STATE_START: begin
          state_reg <= first_row ? STATE_UPDATE : STATE_MULTIPLY;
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
          state_reg <= STATE_UPDATE;
        end
        STATE_UPDATE: begin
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
          state_reg <= STATE_CELL;
        end
        STATE_CELL: begin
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
    if (state_reg == STATE_START) begin
      better_reg <= 1'b1;
    end else if (state_reg == STATE_DECIDE) begin
      better_reg <= compare_greater || (compare_equal && (candidate_index_reg < entry_best_index));
    end
  end

  always @(posedge clk) begin
    if (state_reg == STATE_CELL) begin
      passed_reg <= compare_greater || compare_equal;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        count_reg[entry] <= {ROW_INDEX_W{1'b0}};
      end
    end else begin
      if (alloc_valid) begin
        count_reg[alloc_entry] <= {ROW_INDEX_W{1'b0}};
      end
      if (state_reg == STATE_UPDATE) begin
        count_reg[candidate_entry_reg] <= count_step;
      end
    end
  end

  always @(posedge clk) begin
    if ((state_reg == STATE_UPDATE) && better_reg) begin
      best_index_reg[candidate_entry_reg] <= candidate_index_reg;
      best_peak_reg[candidate_entry_reg]  <= candidate_peak_reg;
      best_lag_reg[candidate_entry_reg]   <= candidate_lag_reg;
      best_sum_reg[candidate_entry_reg]   <= candidate_sum_reg;
    end
  end

  // results
  reg [ENTRIES-1:0] result_passed_reg;
  reg [CODE_PHASE_SAMPLE_W-1:0] result_code_phase_reg[0:ENTRIES-1];
  reg [CODE_PHASE_SAMPLE_W-1:0] result_start_reg[0:ENTRIES-1];
  reg [DOPPLER_W-1:0] result_doppler_reg[0:ENTRIES-1];
  reg coarse_done_reg;

  always @(posedge clk) begin
    if (state_reg == STATE_FINISH) begin
      result_passed_reg[candidate_entry_reg] <= passed_reg;
      result_code_phase_reg[candidate_entry_reg] <= cell_code_phase_reg;
      result_start_reg[candidate_entry_reg] <= window_start;
      result_doppler_reg[candidate_entry_reg] <= cell_doppler_reg;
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
    for (slot = 0; slot < ENTRIES; slot = slot + 1) begin : g_result
      assign result_code_phase[slot*CODE_PHASE_SAMPLE_W+:CODE_PHASE_SAMPLE_W] =
          result_code_phase_reg[slot];
      assign result_start[slot*CODE_PHASE_SAMPLE_W+:CODE_PHASE_SAMPLE_W] = result_start_reg[slot];
      assign result_doppler[slot*DOPPLER_W+:DOPPLER_W] = result_doppler_reg[slot];
      assign result_peak[slot*ROW_W+:ROW_W] = best_peak_reg[slot];
      assign result_sum[slot*ROW_SUM_W+:ROW_SUM_W] = best_sum_reg[slot];
    end
  endgenerate

  assign result_passed = result_passed_reg;
  assign result_sat    = sat_reg;
  assign sat_event     = sat_event_reg;
  assign coarse_done   = coarse_done_reg;
  assign coarse_entry  = candidate_entry_reg;

endmodule
