module sacq_resampler #(
    parameter LANES = 1
) (
    input  wire clk,
    input  wire rst_n,
    input  wire flush,
    output wire busy,
    output wire active,

    input  wire        s_cmd_valid,
    output wire        s_cmd_ready,
    input  wire        s_cmd_code,
    input  wire [ 5:0] s_cmd_slot,
    input  wire [ 3:0] s_cmd_block,
    input  wire [31:0] s_cmd_step_a,
    input  wire [31:0] s_cmd_step_b,

    output wire        frame_ready,
    input  wire        frame_start,
    input  wire [18:0] frame_tag_a,
    input  wire [18:0] frame_tag_b,
    input  wire [10:0] frame_schedule,

    output wire        m_valid,
    output wire        m_first,
    output wire        m_last,
    output wire [15:0] m_re_a,
    output wire [15:0] m_im_a,
    output wire [15:0] m_re_b,
    output wire [15:0] m_im_b,
    output wire [18:0] m_tag_a,
    output wire [18:0] m_tag_b,
    output wire [10:0] m_schedule,

    output wire         m_snap_valid,
    input  wire         m_snap_ready,
    output wire [  3:0] m_snap_bank,
    output wire [  7:0] m_snap_addr,
    input  wire         s_snap_rvalid,
    input  wire [127:0] s_snap_rdata,

    output wire        m_code_valid,
    input  wire        m_code_ready,
    output wire [ 5:0] m_code_slot,
    output wire [ 4:0] m_code_word,
    input  wire        s_code_rvalid,
    input  wire [31:0] s_code_rdata
);

  `include "sacq_defs.vh"

  localparam integer BANK_INDEX_W = 4;
  localparam integer CODE_ADDR_W = $clog2(CODE_WORDS_PER_SLOT);
  localparam integer SAMPLE_INDEX_W = $clog2(SAMPLES_PER_MS);
  localparam integer WINDOW_SAMPLES = 8;
  localparam integer WINDOW_W = WINDOW_SAMPLES * SAMPLE_W;
  localparam integer PHASE_MSB_W = WINDOW_SAMPLES * TRIG_W;
  localparam integer SUM_W = 7;
  localparam integer BANK_WORD_SHIFT = $clog2(BANK_WORD_SAMPLES);
  localparam integer CODE_WORD_SHIFT = $clog2(CODE_WORD_W * CHIP_SAMPLES);
  localparam integer SHORT_PERIOD_W = $clog2(RESAMPLE_DEN);

  // word buffer and readiness
  localparam integer BUFFER_WORDS = 8;
  localparam integer READY_WORDS = 4;
  localparam integer COUNT_W = $clog2(BUFFER_WORDS + 1);
  localparam integer READY_W = $clog2(READY_WORDS + 1);

  // start to first sample: start register, walk, window, pair sums, output
  localparam integer NATURAL_LATENCY = 5;
  localparam integer START_STAGES = RESAMPLER_LATENCY - NATURAL_LATENCY + 1;

  localparam integer LAST_BANK_WORD_INDEX = BANK_WORDS - 1;
  localparam integer LAST_CODE_WORD_INDEX = CODE_WORDS_PER_SLOT - 1;
  localparam integer LAST_OUTPUT_INDEX = FFT_N - 1;
  localparam integer SHORT_OUTPUT_INDEX = RESAMPLE_DEN - 1;
  localparam integer BEFORE_SHORT_INDEX = RESAMPLE_DEN - 2;
  localparam integer SHORT_WINDOW_SAMPLES = WINDOW_SAMPLES - 1;
  localparam [BANK_ADDR_W-1:0] LAST_BANK_WORD = LAST_BANK_WORD_INDEX[BANK_ADDR_W-1:0];
  localparam [CODE_ADDR_W-1:0] LAST_CODE_WORD = LAST_CODE_WORD_INDEX[CODE_ADDR_W-1:0];
  localparam [FFT_LOG2-1:0] LAST_OUTPUT = LAST_OUTPUT_INDEX[FFT_LOG2-1:0];
  localparam [SHORT_PERIOD_W-1:0] SHORT_OUTPUT = SHORT_OUTPUT_INDEX[SHORT_PERIOD_W-1:0];
  localparam [SHORT_PERIOD_W-1:0] BEFORE_SHORT = BEFORE_SHORT_INDEX[SHORT_PERIOD_W-1:0];
  localparam [SAMPLE_INDEX_W-1:0] LONG_ADVANCE = WINDOW_SAMPLES[SAMPLE_INDEX_W-1:0];
  localparam [SAMPLE_INDEX_W-1:0] SHORT_ADVANCE = SHORT_WINDOW_SAMPLES[SAMPLE_INDEX_W-1:0];
  localparam [COUNT_W-1:0] BUFFER_FULL = BUFFER_WORDS[COUNT_W-1:0];
  localparam [READY_W-1:0] READY_COUNT = READY_WORDS[READY_W-1:0];

  // command register
  reg cmd_valid_reg;
  reg cmd_fetched_reg;
  reg cmd_started_reg;
  reg cmd_code_reg;
  reg [CODE_SLOT_W-1:0] cmd_slot_reg;
  reg [BANK_INDEX_W-1:0] cmd_block_reg;
  reg cmd_restart_reg;

  wire cmd_accept = s_cmd_valid && s_cmd_ready;
  wire start = frame_start && !flush;
  wire init;
  wire fetch_take;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      cmd_valid_reg   <= 1'b0;
      cmd_fetched_reg <= 1'b0;
      cmd_started_reg <= 1'b0;
    end else begin
      if (cmd_accept) begin
        cmd_valid_reg <= 1'b1;
      end else if (init) begin
        cmd_valid_reg <= 1'b0;
      end

      if (fetch_take) begin
        cmd_fetched_reg <= 1'b1;
      end else if (init) begin
        cmd_fetched_reg <= 1'b0;
      end

      if (init) begin
        cmd_started_reg <= 1'b0;
      end else if (start) begin
        cmd_started_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (cmd_accept) begin
      cmd_code_reg <= s_cmd_code;
      cmd_slot_reg <= s_cmd_slot;
      cmd_block_reg <= s_cmd_block;
      cmd_restart_reg <= s_cmd_block == {BANK_INDEX_W{1'b0}};
    end
  end

  assign s_cmd_ready = !cmd_valid_reg && !flush;

  // word fetch
  // The fetcher moves to the next command only once every read of the
  // previous one has returned, so each returned word belongs to it. It also
  // waits for buffer room, so the first read goes out with the new address.
  reg fetch_active_reg;
  reg fetch_code_reg;
  reg [BANK_INDEX_W-1:0] snap_bank_reg;
  reg [BANK_ADDR_W-1:0] snap_addr_reg;
  reg [CODE_SLOT_W-1:0] code_slot_reg;
  reg [CODE_ADDR_W-1:0] code_word_reg;
  reg [COUNT_W-1:0] reserved_reg;
  reg [COUNT_W-1:0] outstanding_reg;
  reg [COUNT_W-1:0] drop_reg;
  reg [READY_W-1:0] received_reg;

  wire buffer_pop;
  wire room = reserved_reg != BUFFER_FULL;
  wire request = fetch_active_reg && room && !flush;
  wire snap_grant = m_snap_valid && m_snap_ready;
  wire code_grant = m_code_valid && m_code_ready;
  wire grant = snap_grant || code_grant;
  wire returned = s_snap_rvalid || s_code_rvalid;
  wire dropped = returned && (drop_reg != {COUNT_W{1'b0}});
  wire buffer_push = returned && !dropped && !flush;
  wire fetch_last = fetch_code_reg ? (code_word_reg == LAST_CODE_WORD) :
      (snap_addr_reg == LAST_BANK_WORD);

  assign fetch_take = cmd_valid_reg && !cmd_fetched_reg && !fetch_active_reg &&
      (outstanding_reg == {COUNT_W{1'b0}}) && room && !flush;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      fetch_active_reg <= 1'b0;
    end else if (fetch_take) begin
      fetch_active_reg <= 1'b1;
    end else if (grant && fetch_last) begin
      fetch_active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (fetch_take) begin
      fetch_code_reg <= cmd_code_reg;
    end
  end

  // read addresses, held between requests
  always @(posedge clk) begin
    if (!rst_n) begin
      snap_bank_reg <= {BANK_INDEX_W{1'b0}};
      snap_addr_reg <= {BANK_ADDR_W{1'b0}};
      code_slot_reg <= {CODE_SLOT_W{1'b0}};
      code_word_reg <= {CODE_ADDR_W{1'b0}};
    end else begin
      if (fetch_take && !cmd_code_reg) begin
        snap_bank_reg <= cmd_block_reg;
        snap_addr_reg <= {BANK_ADDR_W{1'b0}};
      end else if (snap_grant && !fetch_last) begin
        snap_addr_reg <= snap_addr_reg + 1'b1;
      end

      if (fetch_take && cmd_code_reg) begin
        code_slot_reg <= cmd_slot_reg;
        code_word_reg <= {CODE_ADDR_W{1'b0}};
      end else if (code_grant && !fetch_last) begin
        code_word_reg <= code_word_reg + 1'b1;
      end
    end
  end

  assign m_snap_valid = request && !fetch_code_reg;
  assign m_snap_bank  = snap_bank_reg;
  assign m_snap_addr  = snap_addr_reg;
  assign m_code_valid = request && fetch_code_reg;
  assign m_code_slot  = code_slot_reg;
  assign m_code_word  = code_word_reg;

  // buffer accounting
  // Reserved counts buffered words plus reads in flight, so a read is only
  // issued when its word will fit. Reads in flight at a flush are dropped.
  always @(posedge clk) begin
    if (!rst_n) begin
      reserved_reg    <= {COUNT_W{1'b0}};
      outstanding_reg <= {COUNT_W{1'b0}};
      drop_reg        <= {COUNT_W{1'b0}};
      received_reg    <= {READY_W{1'b0}};
    end else begin
      if (flush) begin
        reserved_reg <= {COUNT_W{1'b0}};
      end else begin
        reserved_reg <= reserved_reg + grant - buffer_pop;
      end

      outstanding_reg <= outstanding_reg + grant - returned;

      if (flush) begin
        drop_reg <= outstanding_reg - returned;
      end else if (dropped) begin
        drop_reg <= drop_reg - 1'b1;
      end

      if (flush || fetch_take) begin
        received_reg <= {READY_W{1'b0}};
      end else if (buffer_push && (received_reg != READY_COUNT)) begin
        received_reg <= received_reg + 1'b1;
      end
    end
  end

  wire [BANK_WORD_W-1:0] push_word = s_code_rvalid ?
      {{(BANK_WORD_W - CODE_WORD_W) {1'b0}}, s_code_rdata} : s_snap_rdata;
  wire [BANK_WORD_W-1:0] head_word;

  // the reserved count keeps the buffer from overflowing and the window walk
  // pops only words it has counted in, so the buffer's flags are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire buffer_ready;
  wire buffer_valid;
  wire [COUNT_W-1:0] buffer_level;
  /* verilator lint_on UNUSEDSIGNAL */

  sacq_fifo #(
      .WIDTH(BANK_WORD_W),
      .DEPTH(BUFFER_WORDS)
  ) u_buffer (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(buffer_push),
      .s_ready(buffer_ready),
      .s_data (push_word),
      .m_valid(buffer_valid),
      .m_ready(buffer_pop),
      .m_data (head_word),
      .level  (buffer_level)
  );

  assign frame_ready = cmd_valid_reg && cmd_fetched_reg && !cmd_started_reg &&
      (received_reg == READY_COUNT) && !flush;

  // frame descriptors
  reg [TAG_W-1:0] tag_a_reg;
  reg [TAG_W-1:0] tag_b_reg;
  reg [SCHEDULE_W-1:0] schedule_reg;

  always @(posedge clk) begin
    if (start) begin
      tag_a_reg    <= frame_tag_a;
      tag_b_reg    <= frame_tag_b;
      schedule_reg <= frame_schedule;
    end
  end

  // start register and delay
  // The start is always registered before the window walk, because it loads
  // every walk register and all carrier phases.
  reg [START_STAGES-1:0] start_delay_reg;
  integer stage;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      start_delay_reg <= {START_STAGES{1'b0}};
    end else begin
      start_delay_reg[0] <= start;
      for (stage = 1; stage < START_STAGES; stage = stage + 1) begin
        start_delay_reg[stage] <= start_delay_reg[stage-1];
      end
    end
  end

  assign init = start_delay_reg[START_STAGES-1];
  wire start_pending = |start_delay_reg;

  generate
    if (START_STAGES < 1) begin : g_latency_too_short
      // RESAMPLER_LATENCY is below what the pipeline needs
      sacq_resampler_latency_too_short u_latency_too_short ();
    end
  endgenerate

  // window walk
  reg run_reg;
  reg code_reg;
  reg [FFT_LOG2-1:0] output_reg;
  reg [SAMPLE_INDEX_W-1:0] sample_reg;
  reg [BANK_WORD_W-1:0] cur_word_reg;

  wire short_window = output_reg[SHORT_PERIOD_W-1:0] == SHORT_OUTPUT;
  wire last_output = output_reg == LAST_OUTPUT;
  wire [SAMPLE_INDEX_W-1:0] advance = short_window ? SHORT_ADVANCE : LONG_ADVANCE;
  wire [SAMPLE_INDEX_W-1:0] sample_next = sample_reg + advance;
  wire bank_word_cross = sample_next[SAMPLE_INDEX_W-1:BANK_WORD_SHIFT] !=
      sample_reg[SAMPLE_INDEX_W-1:BANK_WORD_SHIFT];
  wire code_word_cross = sample_next[SAMPLE_INDEX_W-1:CODE_WORD_SHIFT] !=
      sample_reg[SAMPLE_INDEX_W-1:CODE_WORD_SHIFT];
  wire word_cross = code_reg ? code_word_cross : bank_word_cross;

  assign buffer_pop = init || (run_reg && word_cross);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      run_reg    <= 1'b0;
      output_reg <= {FFT_LOG2{1'b0}};
      sample_reg <= {SAMPLE_INDEX_W{1'b0}};
    end else if (init) begin
      run_reg    <= 1'b1;
      output_reg <= {FFT_LOG2{1'b0}};
      sample_reg <= {SAMPLE_INDEX_W{1'b0}};
    end else if (run_reg) begin
      run_reg    <= !last_output;
      output_reg <= output_reg + 1'b1;
      sample_reg <= sample_next;
    end
  end

  always @(posedge clk) begin
    if (init) begin
      code_reg <= cmd_code_reg;
    end
  end

  always @(posedge clk) begin
    if (buffer_pop) begin
      cur_word_reg <= head_word;
    end
  end

  wire [WINDOW_W-1:0] window_samples;

  sacq_resample_window u_window (
      .code         (code_reg),
      .sample_offset(sample_reg[CODE_WORD_SHIFT-1:0]),
      .cur_word     (cur_word_reg),
      .next_word    (head_word),
      .samples      (window_samples)
  );

  // carrier phases
  // The NCOs take their steps with the command and the walk's state of the
  // next cycle.
  wire nco_load = init && !cmd_code_reg;
  wire nco_restart = cmd_restart_reg;
  wire run_next = init || (run_reg && !last_output);
  wire code_next = init ? cmd_code_reg : code_reg;
  wire nco_advance_next = run_next && !code_next;
  wire nco_short_next = !init && (output_reg[SHORT_PERIOD_W-1:0] == BEFORE_SHORT);
  wire [PHASE_MSB_W-1:0] phase_msbs_a;
  wire [PHASE_MSB_W-1:0] phase_msbs_b;

  sacq_carrier_nco u_nco_a (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .capture     (cmd_accept),
      .load        (nco_load),
      .restart     (nco_restart),
      .advance_next(nco_advance_next),
      .short_next  (nco_short_next),
      .step        (s_cmd_step_a),
      .phase_msbs  (phase_msbs_a)
  );

  // window stage
  reg window_valid_reg;
  reg window_first_reg;
  reg window_last_reg;
  reg window_short_reg;
  reg window_code_reg;
  reg [WINDOW_W-1:0] window_samples_reg;
  reg [PHASE_MSB_W-1:0] window_phase_a_reg;
  reg [PHASE_MSB_W-1:0] window_phase_b_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      window_valid_reg <= 1'b0;
    end else begin
      window_valid_reg <= run_reg;
    end
  end

  always @(posedge clk) begin
    if (run_reg) begin
      window_first_reg   <= output_reg == {FFT_LOG2{1'b0}};
      window_last_reg    <= last_output;
      window_short_reg   <= short_window;
      window_code_reg    <= code_reg;
      window_samples_reg <= window_samples;
      window_phase_a_reg <= phase_msbs_a;
      window_phase_b_reg <= phase_msbs_b;
    end
  end

  // mixers
  wire [SUM_W-1:0] re_sum_a;
  wire [SUM_W-1:0] im_sum_a;
  wire [SUM_W-1:0] re_sum_b;
  wire [SUM_W-1:0] im_sum_b;

  sacq_nco_mix u_mix_a (
      .clk         (clk),
      .enable      (window_valid_reg),
      .code        (window_code_reg),
      .short_window(window_short_reg),
      .samples     (window_samples_reg),
      .phase_msbs  (window_phase_a_reg),
      .re_sum      (re_sum_a),
      .im_sum      (im_sum_a)
  );

  generate
    if (LANES > 1) begin : g_lane_b
      sacq_carrier_nco u_nco_b (
          .clk         (clk),
          .rst_n       (rst_n),
          .flush       (flush),
          .capture     (cmd_accept),
          .load        (nco_load),
          .restart     (nco_restart),
          .advance_next(nco_advance_next),
          .short_next  (nco_short_next),
          .step        (s_cmd_step_b),
          .phase_msbs  (phase_msbs_b)
      );

      sacq_nco_mix u_mix_b (
          .clk         (clk),
          .enable      (window_valid_reg && !window_code_reg),
          .code        (1'b0),
          .short_window(window_short_reg),
          .samples     (window_samples_reg),
          .phase_msbs  (window_phase_b_reg),
          .re_sum      (re_sum_b),
          .im_sum      (im_sum_b)
      );
    end else begin : g_no_lane_b
      // without lane B its step and window phase are unused
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_lane_b = ^{s_cmd_step_b, window_phase_b_reg};
      /* verilator lint_on UNUSEDSIGNAL */

      assign phase_msbs_b = {PHASE_MSB_W{1'b0}};
      assign re_sum_b = {SUM_W{1'b0}};
      assign im_sum_b = {SUM_W{1'b0}};
    end
  endgenerate

  // pair stage
  reg pair_valid_reg;
  reg pair_first_reg;
  reg pair_last_reg;
  reg pair_code_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      pair_valid_reg <= 1'b0;
    end else begin
      pair_valid_reg <= window_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (window_valid_reg) begin
      pair_first_reg <= window_first_reg;
      pair_last_reg  <= window_last_reg;
      pair_code_reg  <= window_code_reg;
    end
  end

  // output register
  // Samples and descriptors keep their last values between frames, so the
  // transform input does not toggle while the resampler is idle.
  reg out_valid_reg;
  reg out_first_reg;
  reg out_last_reg;
  reg [DATA_W-1:0] out_re_a_reg;
  reg [DATA_W-1:0] out_im_a_reg;
  reg [DATA_W-1:0] out_re_b_reg;
  reg [DATA_W-1:0] out_im_b_reg;
  reg [TAG_W-1:0] out_tag_a_reg;
  reg [TAG_W-1:0] out_tag_b_reg;
  reg [SCHEDULE_W-1:0] out_schedule_reg;

  wire lane_b_live = (LANES > 1) && pair_valid_reg && !pair_code_reg;
  wire descriptor_live = pair_valid_reg && pair_first_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      out_valid_reg <= 1'b0;
      out_first_reg <= 1'b0;
      out_last_reg  <= 1'b0;
    end else begin
      out_valid_reg <= pair_valid_reg;
      out_first_reg <= descriptor_live;
      out_last_reg  <= pair_valid_reg && pair_last_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_re_a_reg     <= {DATA_W{1'b0}};
      out_im_a_reg     <= {DATA_W{1'b0}};
      out_re_b_reg     <= {DATA_W{1'b0}};
      out_im_b_reg     <= {DATA_W{1'b0}};
      out_tag_a_reg    <= {TAG_W{1'b0}};
      out_tag_b_reg    <= {TAG_W{1'b0}};
      out_schedule_reg <= {SCHEDULE_W{1'b0}};
    end else begin
      if (pair_valid_reg) begin
        out_re_a_reg <= {{(DATA_W - SUM_W) {re_sum_a[SUM_W-1]}}, re_sum_a};
        out_im_a_reg <= {{(DATA_W - SUM_W) {im_sum_a[SUM_W-1]}}, im_sum_a};
      end
      if (lane_b_live) begin
        out_re_b_reg <= {{(DATA_W - SUM_W) {re_sum_b[SUM_W-1]}}, re_sum_b};
        out_im_b_reg <= {{(DATA_W - SUM_W) {im_sum_b[SUM_W-1]}}, im_sum_b};
      end
      if (descriptor_live) begin
        out_tag_a_reg    <= tag_a_reg;
        out_schedule_reg <= schedule_reg;
      end
      if (lane_b_live && pair_first_reg) begin
        out_tag_b_reg <= tag_b_reg;
      end
    end
  end

  assign m_valid = out_valid_reg;
  assign m_first = out_first_reg;
  assign m_last = out_last_reg;
  assign m_re_a = out_re_a_reg;
  assign m_im_a = out_im_a_reg;
  assign m_re_b = out_re_b_reg;
  assign m_im_b = out_im_b_reg;
  assign m_tag_a = out_tag_a_reg;
  assign m_tag_b = out_tag_b_reg;
  assign m_schedule = out_schedule_reg;

  assign busy = cmd_valid_reg || fetch_active_reg || (outstanding_reg != {COUNT_W{1'b0}}) ||
      (reserved_reg != {COUNT_W{1'b0}}) || start_pending || run_reg || window_valid_reg ||
      pair_valid_reg || out_valid_reg;

  // Work that moves on without a new input. Everything else waits for a
  // command, a start, a grant or read data, and needs no clock until then.
  assign active = fetch_take || start_pending || run_reg || window_valid_reg || pair_valid_reg ||
      out_valid_reg;

endmodule
