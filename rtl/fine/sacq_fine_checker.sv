module sacq_fine_checker (
    clk,
    rst_n,
    flush,
    busy,
    s_cmd_valid,
    s_cmd_ready,
    s_cmd_slot,
    s_cmd_m,
    s_cmd_start,
    s_cmd_doppler,
    s_cmd_if_step,
    m_res_valid,
    m_res_ready,
    m_res_peak,
    m_res_tap,
    m_res_row,
    m_snap_valid,
    m_snap_ready,
    m_snap_bank,
    m_snap_addr,
    s_snap_rvalid,
    m_code_valid,
    m_code_ready,
    m_code_slot,
    m_code_word,
    s_code_rvalid,
    s_code_rdata,
    load,
    start,
    doppler,
    step,
    chip,
    phase_frac,
    crossing,
    rate,
    total_valid,
    total_whole,
    correlate_valid,
    line,
    i_pos,
    q_pos,
    dump,
    drain_valid,
    max_valid,
    acc_i,
    acc_q,
    sum_valid,
    sum_base,
    energy,
    snap_push,
    snap_fifo_ready,
    snap_outstanding,
    code_push,
    code_fifo_ready,
    code_outstanding
);

  `include "sacq_defs.vh"

  localparam SLOT_W = 6;
  localparam BANK_W = 4;
  localparam WORD_INDEX_W = 5;
  localparam CHIP_W = CODE_PHASE_W - CODE_PHASE_FRAC_W;
  localparam BIT_W = CHIP_W - WORD_INDEX_W;
  localparam MIX_W = 4;
  localparam LANE_W = FINE_ROWS * FINE_PARALLEL * MIX_W;
  localparam CELLS = FINE_ROWS * FINE_TAPS;
  localparam integer PREROLL_CHIPS = FINE_PREROLL * FINE_PARALLEL;
  localparam longint GROUP_SAMPLES = longint'(FINE_PARALLEL);
  localparam integer TOTAL_WHOLE_W = 12;
  localparam integer SNAP_RETURN = BANK_READ_LATENCY + 1;
  localparam integer FLUSH_CYCLES = 16;
  localparam longint CODE_PERIOD = longint'(CODE_CHIPS) << CODE_PHASE_FRAC_W;
  localparam longint CHIP_ONE = longint'(1) << CODE_PHASE_FRAC_W;
  localparam longint ACC_LIMIT = longint'(1) << (FINE_ACC_W - 1);

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire busy;
  input wire s_cmd_valid;
  input wire s_cmd_ready;
  input wire [SLOT_W-1:0] s_cmd_slot;
  input wire [M_W-1:0] s_cmd_m;
  input wire [CODE_PHASE_SAMPLE_W-1:0] s_cmd_start;
  input wire [DOPPLER_W-1:0] s_cmd_doppler;
  input wire [NCO_W-1:0] s_cmd_if_step;
  input wire m_res_valid;
  input wire m_res_ready;
  input wire [FINE_SUM_W-1:0] m_res_peak;
  input wire [FINE_TAP_W-1:0] m_res_tap;
  input wire [FINE_ROW_W-1:0] m_res_row;
  input wire m_snap_valid;
  input wire m_snap_ready;
  input wire [BANK_W-1:0] m_snap_bank;
  input wire [BANK_ADDR_W-1:0] m_snap_addr;
  input wire s_snap_rvalid;
  input wire m_code_valid;
  input wire m_code_ready;
  input wire [SLOT_W-1:0] m_code_slot;
  input wire [WORD_INDEX_W-1:0] m_code_word;
  input wire s_code_rvalid;
  input wire [CODE_WORD_W-1:0] s_code_rdata;
  input wire load;
  input wire [CODE_PHASE_SAMPLE_W-1:0] start;
  input wire [DOPPLER_W-1:0] doppler;
  input wire step;
  input wire [CHIP_W-1:0] chip;
  input wire [CODE_PHASE_FRAC_W-1:0] phase_frac;
  input wire [FINE_PARALLEL-1:0] crossing;
  input wire [NCO_W-1:0] rate;
  input wire total_valid;
  input wire [TOTAL_WHOLE_W-1:0] total_whole;
  input wire correlate_valid;
  input wire [FINE_LINE-1:0] line;
  input wire [LANE_W-1:0] i_pos;
  input wire [LANE_W-1:0] q_pos;
  input wire dump;
  input wire drain_valid;
  input wire max_valid;
  input wire [CELLS*FINE_ACC_W-1:0] acc_i;
  input wire [CELLS*FINE_ACC_W-1:0] acc_q;
  input wire sum_valid;
  input wire [FINE_SUM_W-1:0] sum_base;
  input wire [FINE_POWER_W-1:0] energy;
  input wire snap_push;
  input wire snap_fifo_ready;
  input wire [2:0] snap_outstanding;
  input wire code_push;
  input wire code_fifo_ready;
  input wire [2:0] code_outstanding;

  // command
  // a flush may withdraw a waiting command in its first cycle
  a_cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      s_cmd_valid && !s_cmd_ready |=> s_cmd_valid &&
      $stable(
      {s_cmd_slot, s_cmd_m, s_cmd_start, s_cmd_doppler, s_cmd_if_step}
  ))
  else $error("fine command dropped or changed while waiting");

  a_cmd_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_cmd_valid && s_cmd_ready |-> s_cmd_m != 0 && s_cmd_m <= 16 && 32'(s_cmd_start) < SAMPLES_PER_MS)
  else $error("fine command with M %0d, start %0d", s_cmd_m, s_cmd_start);

  // result
  a_res_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      m_res_valid && !m_res_ready |=> m_res_valid && $stable(
      {m_res_peak, m_res_tap, m_res_row}
  ))
  else $error("fine result dropped or changed while waiting");

  a_res_cell :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_res_valid |-> 32'(m_res_tap) < FINE_TAPS && 32'(m_res_row) < FINE_ROWS)
  else $error("fine result cell row %0d tap %0d", m_res_row, m_res_tap);

  // read ports
  a_snap_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      m_snap_valid && !m_snap_ready |=> m_snap_valid && $stable(
      {m_snap_bank, m_snap_addr}
  ))
  else $error("fine snapshot request dropped or changed while waiting");

  a_code_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      m_code_valid && !m_code_ready |=> m_code_valid && $stable(
      {m_code_slot, m_code_word}
  ))
  else $error("fine code request dropped or changed while waiting");

  // operands hold while their port or stage has nothing valid
  a_snap_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      !m_snap_valid |-> {m_snap_bank, m_snap_addr} === $past({m_snap_bank, m_snap_addr}))
  else $error("fine snapshot address moved with no request valid");

  a_code_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      !m_code_valid |-> {m_code_slot, m_code_word} === $past({m_code_slot, m_code_word}))
  else $error("fine code address moved with no request valid");

  a_res_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      !m_res_valid |-> {m_res_peak, m_res_tap, m_res_row} === $past({m_res_peak, m_res_tap, m_res_row}))
  else $error("fine result data moved with no result valid");

  a_cells_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      !correlate_valid |-> {line, i_pos, q_pos} === $past({line, i_pos, q_pos}))
  else $error("fine cell operands moved with no group valid");

  // the sequencer takes a result before the next command reaches its own
  a_res_taken :
  assert property (@(posedge clk) disable iff (!rst_n || flush) max_valid |-> !m_res_valid || m_res_ready)
  else $error("fine result of a command overwritten before it was taken");

  a_snap_return :
  assert property (@(posedge clk) disable iff (!rst_n) s_snap_rvalid |-> $past(
      m_snap_valid && m_snap_ready, SNAP_RETURN
  ))
  else $error("fine snapshot data without a request %0d cycles before", SNAP_RETURN);

  a_snap_expected :
  assert property (@(posedge clk) disable iff (!rst_n) s_snap_rvalid |-> snap_outstanding != 0)
  else $error("fine snapshot data with no read outstanding");

  a_code_expected :
  assert property (@(posedge clk) disable iff (!rst_n) s_code_rvalid |-> code_outstanding != 0)
  else $error("fine code data with no read outstanding");

  a_snap_fifo_space :
  assert property (@(posedge clk) disable iff (!rst_n) snap_push |-> snap_fifo_ready)
  else $error("fine snapshot word arrived at a full fifo");

  a_code_fifo_space :
  assert property (@(posedge clk) disable iff (!rst_n) code_push |-> code_fifo_ready)
  else $error("fine code word arrived at a full fifo");

  // code rate and phase, from the formula at every step
  longint model_rate;
  longint model_steps;
  longint model_start;
  logic   model_job;

  function automatic longint phase_at(longint m, longint code_rate);
    longint remainder;
    remainder = (m * code_rate) % CODE_PERIOD;
    if (remainder < 0) remainder += CODE_PERIOD;
    return remainder;
  endfunction

  function automatic longint rate_of(logic [DOPPLER_W-1:0] dc);
    longint product;
    product = longint'($signed(dc)) * CODE_DOPPLER_K + 128;
    return longint'(CODE_RATE_NOMINAL) + (product >>> 8);
  endfunction

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      model_job <= 1'b0;
    end else if (load) begin
      model_job   <= 1'b1;
      model_rate  <= rate_of(doppler);
      model_start <= longint'(start);
      model_steps <= 0;
    end else if (step) begin
      model_steps <= model_steps + 1;
    end
  end

  longint step_phase;

  always_comb begin
    step_phase = phase_at(GROUP_SAMPLES * model_steps - longint'(PREROLL_CHIPS) - model_start,
                          model_rate);
  end

  a_rate :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      model_job && step |-> longint'(rate) == model_rate)
  else $error("fine code rate %0d, expected %0d", rate, model_rate);

  a_start_reduced :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      total_valid |-> 32'(total_whole) < 2 * CODE_CHIPS)
  else $error("fine start phase needs more than one reduction (%0d chips)", total_whole);

  a_code_phase :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      model_job && step |-> {chip, phase_frac} == step_phase[CODE_PHASE_W-1:0])
  else
    $error(
        "fine code phase at step %0d is %0d.%h, expected %0d.%h",
        model_steps,
        chip,
        phase_frac,
        step_phase >> CODE_PHASE_FRAC_W,
        step_phase[CODE_PHASE_FRAC_W-1:0]
    );

  // chip edges within a step, bit k where the phase plus k + 1 rates crosses one
  logic [FINE_PARALLEL-1:0] model_crossing;

  always_comb begin
    for (int k = 0; k < FINE_PARALLEL; k++) begin
      model_crossing[k] = longint'(step_phase[CODE_PHASE_FRAC_W-1:0]) +
          (longint'(k) + 64'sd1) * model_rate >= CHIP_ONE;
    end
  end

  a_code_crossing :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      model_job && step |-> crossing == model_crossing)
  else $error("fine chip crossings at step %0d are %b, expected %b", model_steps, crossing, model_crossing);

  // code words as they were read, for the taps below
  int unsigned                           word_queue [                      $];
  logic        [        CODE_WORD_W-1:0] word_seen  [0:CODE_WORDS_PER_SLOT-1];
  logic        [CODE_WORDS_PER_SLOT-1:0] word_known;

  always @(posedge clk) begin
    if (!rst_n) begin
      word_queue.delete();
      word_known <= '0;
    end else begin
      if (load) begin
        word_known <= '0;
      end
      if (s_code_rvalid && word_queue.size() != 0) begin
        word_seen[word_queue[0]]  <= s_code_rdata;
        word_known[word_queue[0]] <= 1'b1;
        void'(word_queue.pop_front());
      end
      if (m_code_valid && m_code_ready) begin
        word_queue.push_back(32'(m_code_word));
      end
    end
  end

  // The window is centered: at sample n, tap 17 carries the chip of
  // n - s0 - 17, that is of the commanded coarse cell s0 + 17. Taps 0 and
  // 34 pin the ends of the delay line. Sample k of a group meets tap j at
  // line bit FINE_PARALLEL - 1 - k + j.
  longint sample_index;

  always @(posedge clk) begin
    if (load) begin
      sample_index <= 0;
    end else if (correlate_valid) begin
      sample_index <= sample_index + GROUP_SAMPLES;
    end
  end

  function automatic logic tap_ok(int sample, int tap);
    logic [CHIP_W-1:0] chip_index;
    chip_index = CHIP_W'(phase_at(sample_index + longint'(sample) - model_start - longint'(tap), model_rate) >>
                         CODE_PHASE_FRAC_W);
    return word_known[chip_index[CHIP_W-1:BIT_W]] &&
        line[FINE_PARALLEL-1-sample+tap] == word_seen[chip_index[CHIP_W-1:BIT_W]][chip_index[BIT_W-1:0]];
  endfunction

  logic tap_first_ok;
  logic tap_center_ok;
  logic tap_last_ok;

  always_comb begin
    tap_first_ok  = 1'b1;
    tap_center_ok = 1'b1;
    tap_last_ok   = 1'b1;
    for (int sample = 0; sample < FINE_PARALLEL; sample++) begin
      tap_first_ok  = tap_first_ok && tap_ok(sample, 0);
      tap_center_ok = tap_center_ok && tap_ok(sample, FINE_HALF_WINDOW);
      tap_last_ok   = tap_last_ok && tap_ok(sample, FINE_TAPS - 1);
    end
  end

  a_window_centered :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      model_job && correlate_valid |-> tap_center_ok)
  else
    $error(
        "fine tap 17 at samples %0d to %0d is not the chip of the coarse cell %0d",
        sample_index,
        sample_index + GROUP_SAMPLES - 1,
        model_start + longint'(FINE_HALF_WINDOW)
    );

  a_window_first_tap :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      model_job && correlate_valid |-> tap_first_ok)
  else $error("fine tap 0 at samples %0d to %0d has the wrong chip", sample_index, sample_index + GROUP_SAMPLES - 1);

  a_window_last_tap :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      model_job && correlate_valid |-> tap_last_ok)
  else $error("fine tap 34 at samples %0d to %0d has the wrong chip", sample_index, sample_index + GROUP_SAMPLES - 1);

  // Accumulators, modelled without wrap a cycle behind the correlate stage
  // as the cells add, and compared at every dump. Milliseconds are counted
  // here from the groups alone and run on across chained commands.
  logic                 model_valid;
  logic [FINE_LINE-1:0] model_line;
  logic [   LANE_W-1:0] model_i_mix;
  logic [   LANE_W-1:0] model_q_mix;
  int                   group_count;
  longint               model_i     [CELLS];
  longint               model_q     [CELLS];

  always @(posedge clk) begin
    model_valid <= rst_n && !flush && correlate_valid;
    model_line  <= line;
    model_i_mix <= i_pos;
    model_q_mix <= q_pos;
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      group_count <= 0;
    end else if (model_valid) begin
      group_count <= (group_count == FINE_GROUPS_PER_MS - 1) ? 0 : group_count + 1;
    end
  end

  always @(posedge clk) begin
    for (int cell_index = 0; cell_index < CELLS; cell_index++) begin
      longint sum_i;
      longint sum_q;
      longint chip_sign;
      int row;
      int tap;
      row = cell_index / FINE_TAPS;
      tap = cell_index % FINE_TAPS;
      sum_i = group_count == 0 ? 0 : model_i[cell_index];
      sum_q = group_count == 0 ? 0 : model_q[cell_index];
      for (int sample = 0; sample < FINE_PARALLEL; sample++) begin
        chip_sign = model_line[FINE_PARALLEL-1-sample+tap] ? -1 : 1;
        sum_i += chip_sign * longint'($signed(model_i_mix[(row*FINE_PARALLEL+sample)*MIX_W+:MIX_W]));
        sum_q += chip_sign * longint'($signed(model_q_mix[(row*FINE_PARALLEL+sample)*MIX_W+:MIX_W]));
      end
      if (model_valid) begin
        model_i[cell_index] <= sum_i;
        model_q[cell_index] <= sum_q;
      end
    end
  end

  function automatic logic accumulators_match();
    for (int cell_index = 0; cell_index < CELLS; cell_index++) begin
      if (model_i[cell_index] >= ACC_LIMIT || model_i[cell_index] < -ACC_LIMIT ||
          model_q[cell_index] >= ACC_LIMIT || model_q[cell_index] < -ACC_LIMIT) begin
        return 1'b0;
      end
      if (longint'($signed(
              acc_i[cell_index*FINE_ACC_W+:FINE_ACC_W]
          )) != model_i[cell_index] || longint'($signed(
              acc_q[cell_index*FINE_ACC_W+:FINE_ACC_W]
          )) != model_q[cell_index]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  logic accumulators_ok;

  always_comb begin
    accumulators_ok = accumulators_match();
  end

  a_accumulators_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n || flush) dump |-> accumulators_ok)
  else $error("fine accumulator wrapped or differs from its sum at a dump");

  // dumps, each right after a millisecond's last group and clear of the
  // drain before it
  a_dump_after_ms :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      model_valid && group_count == FINE_GROUPS_PER_MS - 1 |=> dump)
  else $error("fine millisecond ended without a dump");

  a_dump_on_ms :
  assert property (@(posedge clk) disable iff (!rst_n || flush) dump |-> group_count == 0)
  else $error("fine dump after %0d groups of a millisecond", group_count);

  a_dump_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || flush) dump |-> !drain_valid)
  else $error("fine dump while the shadow chain still drains");

  // sums
  a_sum_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      sum_valid |-> (FINE_SUM_W + 1)'(sum_base) + (FINE_SUM_W + 1)'(energy) < (FINE_SUM_W + 1)'(1) << FINE_SUM_W)
  else $error("fine sum wraps");

  // flush
  a_flush_idle :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> ##[1:FLUSH_CYCLES] !busy)
  else $error("fine bank still busy %0d cycles after a flush", FLUSH_CYCLES);

endmodule

bind sacq_fine sacq_fine_checker u_fine_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .flush           (flush),
    .busy            (busy),
    .s_cmd_valid     (s_cmd_valid),
    .s_cmd_ready     (s_cmd_ready),
    .s_cmd_slot      (s_cmd_slot),
    .s_cmd_m         (s_cmd_m),
    .s_cmd_start     (s_cmd_start),
    .s_cmd_doppler   (s_cmd_doppler),
    .s_cmd_if_step   (s_cmd_if_step),
    .m_res_valid     (m_res_valid),
    .m_res_ready     (m_res_ready),
    .m_res_peak      (m_res_peak),
    .m_res_tap       (m_res_tap),
    .m_res_row       (m_res_row),
    .m_snap_valid    (m_snap_valid),
    .m_snap_ready    (m_snap_ready),
    .m_snap_bank     (m_snap_bank),
    .m_snap_addr     (m_snap_addr),
    .s_snap_rvalid   (s_snap_rvalid),
    .m_code_valid    (m_code_valid),
    .m_code_ready    (m_code_ready),
    .m_code_slot     (m_code_slot),
    .m_code_word     (m_code_word),
    .s_code_rvalid   (s_code_rvalid),
    .s_code_rdata    (s_code_rdata),
    .load            (load_reg),
    .start           (start_reg),
    .doppler         (doppler_reg),
    .step            (step),
    .chip            (u_code_nco.chip_reg),
    .phase_frac      (u_code_nco.phase_frac_reg),
    .crossing        (u_code_nco.crossing_reg),
    .rate            ({3'b000, u_code_nco.rate_reg}),
    .total_valid     (u_code_nco.setup_reg[4]),
    .total_whole     (u_code_nco.total_whole),
    .correlate_valid (correlate_valid_reg),
    .line            (correlate_line_reg),
    .i_pos           (mix_i_pos),
    .q_pos           (mix_q_pos),
    .dump            (dump_reg),
    .drain_valid     (drain_valid_reg),
    .max_valid       (max_valid),
    .acc_i           (u_cells.acc_i),
    .acc_q           (u_cells.acc_q),
    .sum_valid       (u_max.energy_valid_reg),
    .sum_base        (u_max.energy_first_reg ? '0 : u_max.ring_head),
    .energy          (u_max.energy_reg),
    .snap_push       (u_samples.s_snap_rvalid & u_samples.active & ~u_samples.flush),
    .snap_fifo_ready (u_samples.fifo_ready),
    .snap_outstanding(u_samples.outstanding_reg),
    .code_push       (u_code_nco.s_code_rvalid & u_code_nco.fetch & ~u_code_nco.flush),
    .code_fifo_ready (u_code_nco.fifo_ready),
    .code_outstanding(u_code_nco.outstanding_reg)
);
