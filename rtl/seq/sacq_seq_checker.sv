module sacq_seq_checker #(
    parameter BANKS = 4,
    parameter LANES = 1
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   s_job_valid,
    input wire                   s_job_ready,
    input wire [            7:0] s_job_seq,
    input wire [            7:0] s_job_prn,
    input wire [            5:0] s_job_slot,
    input wire                   abort_req,
    input wire                   aborting,
    input wire                   abort_done,
    input wire                   flush,
    input wire                   busy,
    input wire                   unit_busy,
    input wire                   m_rec_valid,
    input wire                   m_rec_ready,
    input wire [           31:0] m_rec_word0,
    input wire [           31:0] m_rec_word1,
    input wire [           31:0] m_rec_word2,
    input wire [           31:0] m_rec_word3,
    input wire                   m_rs_cmd_valid,
    input wire                   m_rs_cmd_ready,
    input wire                   m_rs_cmd_code,
    input wire [            3:0] m_rs_cmd_block,
    input wire [           31:0] m_rs_cmd_step_a,
    input wire                   rs_frame_ready,
    input wire                   rs_frame_start,
    input wire                   sp_frame_start,
    input wire [      LANES-1:0] sp_frame_active,
    input wire [            3:0] sp_frame_block,
    input wire [LANES*BANKS-1:0] sp_bank_written,
    input wire                   sp_code_written,
    input wire                   m_fine_valid,
    input wire                   m_fine_ready,
    input wire [           13:0] m_fine_start,
    input wire [           15:0] m_fine_doppler,
    input wire [      LANES-1:0] det_row_valid,
    input wire [    LANES*5-1:0] det_row_index,
    input wire [      LANES-1:0] det_row_job,
    input wire [   LANES*28-1:0] det_row_peak,
    input wire [   LANES*11-1:0] det_row_lag,
    input wire [   LANES*39-1:0] det_row_sum,
    input wire [            1:0] handoff_level,
    input wire                   handoff_take,
    input wire                   alloc_valid,
    input wire                   alloc_capture_error,
    input wire                   alloc_parity,
    input wire [            7:0] alloc_center,
    input wire [            4:0] alloc_rows,
    input wire [           15:0] alloc_threshold
);

  /* verilator lint_off UNUSEDPARAM */
  `include "sacq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam longint FRAME_CYCLES = longint'(FFT_N);
  localparam longint RESAMPLER_DELAY = longint'(RESAMPLER_LATENCY);
  localparam longint SPECTRUM_DELAY = longint'(SPECTRUM_LATENCY);
  localparam int FLUSH_MIN = 16;
  localparam int PHASE_WRAP = SAMPLES_PER_MS;
  localparam int WINDOW_BACK = FINE_HALF_WINDOW;

  wire stop = abort_req || aborting;

  // job order: popped jobs against records
  typedef struct packed {
    logic [7:0] seq;
    logic [7:0] prn;
    logic [5:0] slot;
  } job_id_t;

  // The reference models below update their state in place, so they use
  // blocking assignments inside clocked blocks.
  /* verilator lint_off BLKSEQ */
  job_id_t       started_jobs   [$];
  job_id_t       expected_job;
  logic    [7:0] last_seq;
  logic          last_seq_valid;
  int            reserved;

  always @(posedge clk) begin
    if (!rst_n) begin
      started_jobs.delete();
      last_seq_valid <= 1'b0;
      reserved = 0;
    end else begin
      if (m_rec_valid && m_rec_ready) begin
        if (started_jobs.size() == 0) begin
          $error("record %h retired with no job started", m_rec_word0);
        end else begin
          expected_job = started_jobs.pop_front();
          if (m_rec_word0[31:24] !== expected_job.seq || m_rec_word0[7:0] !== expected_job.prn ||
              m_rec_word0[13:8] !== expected_job.slot) begin
            $error("record seq %0d prn %0d slot %0d, expected seq %0d prn %0d slot %0d",
                   m_rec_word0[31:24], m_rec_word0[7:0], m_rec_word0[13:8], expected_job.seq,
                   expected_job.prn, expected_job.slot);
          end
        end
        if (last_seq_valid && m_rec_word0[31:24] !== last_seq + 8'd1) begin
          $error("record seq %0d does not follow %0d", m_rec_word0[31:24], last_seq);
        end
        last_seq <= m_rec_word0[31:24];
        last_seq_valid <= 1'b1;
      end
      if (!busy && started_jobs.size() != 0) begin
        $error("sequencer idle with %0d started jobs not retired", started_jobs.size());
      end
      if (handoff_level > 2 || int'(handoff_level) != reserved) begin
        $error("handoff level %0d, %0d jobs reserved", handoff_level, reserved);
      end
      if (s_job_valid && s_job_ready) begin
        started_jobs.push_back('{seq: s_job_seq, prn: s_job_prn, slot: s_job_slot});
        reserved = reserved + 1;
      end
      if (handoff_take) begin
        reserved = reserved - 1;
      end
      if (reserved > 2 || reserved < 0) begin
        $error("handoff holds %0d jobs", reserved);
      end
      if (abort_done && (started_jobs.size() != 0 || s_job_valid)) begin
        $error("abort done with %0d jobs not retired or a job queued", started_jobs.size());
      end
    end
  end

  // frame starts: producer ready and spacing at the transform input
  longint cycle;
  longint last_start;
  bit     last_start_spectrum;
  bit     start_seen;
  longint earliest;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle = 0;
      start_seen = 0;
    end else begin
      cycle = cycle + 1;
      if (rs_frame_start && sp_frame_start) begin
        $error("resampler and spectrum started together");
      end
      if (rs_frame_start && !rs_frame_ready) begin
        $error("resampler frame started while not ready");
      end
      if (sp_frame_start) begin
        if (!sp_code_written) begin
          $error("inverse frame started before the code spectrum was written");
        end
        for (int lane = 0; lane < LANES; lane++) begin
          if (sp_frame_active[lane] && !sp_bank_written[lane*BANKS+int'(sp_frame_block)]) begin
            $error("inverse frame started on lane %0d before bank %0d was written", lane,
                   sp_frame_block);
          end
        end
      end
      if (rs_frame_start || sp_frame_start) begin
        if (start_seen) begin
          earliest = last_start + FRAME_CYCLES +
              (last_start_spectrum ? SPECTRUM_DELAY : RESAMPLER_DELAY) -
              (sp_frame_start ? SPECTRUM_DELAY : RESAMPLER_DELAY);
          if (cycle < earliest) begin
            $error("frame start %0d cycles early", earliest - cycle);
          end
        end
        start_seen = 1;
        last_start = cycle;
        last_start_spectrum = sp_frame_start;
      end
      if (stop) begin
        start_seen = 0;
      end
    end
  end

  // Row collection keeps one row per lane, which holds because a lane
  // delivers at most one row per frame.
  longint last_row_cycle[LANES];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int lane = 0; lane < LANES; lane++) begin
        last_row_cycle[lane] = -FRAME_CYCLES;
      end
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (det_row_valid[lane]) begin
          if (cycle - last_row_cycle[lane] < FRAME_CYCLES) begin
            $error("lane %0d row results %0d cycles apart", lane, cycle - last_row_cycle[lane]);
          end
          last_row_cycle[lane] = cycle;
        end
      end
    end
  end

  // nothing issued during an abort
  a_no_start_aborting :
  assert property (@(posedge clk) disable iff (!rst_n)
      aborting |-> !rs_frame_start && !sp_frame_start && !m_fine_valid)
  else $error("frame or fine command issued during an abort");

  // flush length
  int flush_cycles;

  always @(posedge clk) begin
    if (!rst_n) begin
      flush_cycles <= 0;
    end else if (flush) begin
      flush_cycles <= flush_cycles + 1;
    end else begin
      if (flush_cycles != 0 && flush_cycles < FLUSH_MIN) begin
        $error("flush held for %0d cycles", flush_cycles);
      end
      flush_cycles <= 0;
    end
  end

  a_flush_until_idle :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(flush) |-> $past(!unit_busy))
  else $error("flush released while a unit was busy");

  a_abort_done_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) abort_done |-> !flush && !busy)
  else $error("abort done while flushing or busy");

  // handshakes
  a_job_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) s_job_ready |-> s_job_valid)
  else $error("job popped while the queue was empty");

  a_rec_held :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
      m_rec_valid && !m_rec_ready |=> m_rec_valid &&
      $stable(
      {m_rec_word0, m_rec_word1, m_rec_word2, m_rec_word3}
  ))
  else $error("record dropped or changed while waiting");

  a_rs_cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
      m_rs_cmd_valid && !m_rs_cmd_ready |=> m_rs_cmd_valid &&
      $stable(
      {m_rs_cmd_code, m_rs_cmd_block, m_rs_cmd_step_a}
  ))
  else $error("resampler command dropped or changed while waiting");

  a_fine_held :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
      m_fine_valid && !m_fine_ready |=> m_fine_valid && $stable(
      {m_fine_start, m_fine_doppler}
  ))
  else $error("fine command dropped or changed while waiting");

  a_rec_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(m_rec_valid))
  else $error("m_rec_valid unknown");

  // fine window against an independent best row
  typedef struct {
    bit active;
    int rows;
    int count;
    int center;
    longint unsigned threshold;
    int best_index;
    longint unsigned best_peak;
    longint unsigned best_sum;
    int best_lag;
  } coarse_t;

  coarse_t coarse[2];
  int expected_start[$];
  int expected_doppler[$];

  function automatic bit row_better(longint unsigned peak_a, longint unsigned sum_a, int index_a,
                                    longint unsigned peak_b, longint unsigned sum_b, int index_b);
    logic [127:0] left;
    logic [127:0] right;
    left  = 128'(peak_a) * 128'(sum_b);
    right = 128'(peak_b) * 128'(sum_a);
    return (left > right) || (left == right && index_a < index_b);
  endfunction

  always @(posedge clk) begin
    int p;
    int index;
    int coarse_phase;
    int coarse_doppler;
    int start;
    longint unsigned peak;
    longint unsigned sum;
    logic [127:0] scaled_peak;
    logic [127:0] scaled_sum;
    if (!rst_n || stop) begin
      coarse[0].active = 0;
      coarse[1].active = 0;
      expected_start.delete();
      expected_doppler.delete();
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (det_row_valid[lane]) begin
          p = int'(det_row_job[lane]);
          index = int'(det_row_index[lane*5+:5]);
          peak = longint'(det_row_peak[lane*28+:28]);
          sum = longint'(det_row_sum[lane*39+:39]);
          if (!coarse[p].active) begin
            $error("row result for job parity %0d with no job collecting rows", p);
          end else begin
            if (coarse[p].count == 0 || row_better(
                    peak, sum, index, coarse[p].best_peak, coarse[p].best_sum, coarse[p].best_index
                )) begin
              coarse[p].best_index = index;
              coarse[p].best_peak  = peak;
              coarse[p].best_sum   = sum;
              coarse[p].best_lag   = int'(det_row_lag[lane*11+:11]);
            end
            coarse[p].count++;
            if (coarse[p].count == coarse[p].rows) begin
              coarse[p].active = 0;
              scaled_peak = 128'(coarse[p].best_peak) << 19;
              scaled_sum = 128'(coarse[p].threshold) * 128'(coarse[p].best_sum);
              if (scaled_peak >= scaled_sum) begin
                coarse_phase = (1023 * coarse[p].best_lag + 64) >>> 7;
                start = (coarse_phase - WINDOW_BACK + PHASE_WRAP) % PHASE_WRAP;
                expected_start.push_back(start);
                expected_doppler.push_back(coarse[p].center + 2 * (coarse[p].best_index - 10));
              end
            end
          end
        end
      end
      if (alloc_valid && !alloc_capture_error) begin
        p = int'(alloc_parity);
        if (coarse[p].active) begin
          $error("job parity %0d reused while its rows were still expected", p);
        end
        coarse[p].active = 1;
        coarse[p].rows = int'(alloc_rows);
        coarse[p].count = 0;
        coarse[p].center = int'($signed(alloc_center));
        coarse[p].threshold = longint'(alloc_threshold);
      end
      if (m_fine_valid && m_fine_ready) begin
        if (expected_start.size() == 0) begin
          $error("fine command with no job past the coarse screen");
        end else begin
          start = expected_start.pop_front();
          coarse_doppler = expected_doppler.pop_front();
          if (int'(m_fine_start) != start || int'($signed(m_fine_doppler)) != coarse_doppler) begin
            $error("fine window start %0d doppler %0d, coarse cell gives %0d and %0d",
                   m_fine_start, $signed(m_fine_doppler), start, coarse_doppler);
          end
        end
      end
    end
  end

  /* verilator lint_on BLKSEQ */

endmodule

bind sacq_seq sacq_seq_checker #(
    .BANKS(BANKS),
    .LANES(LANES)
) u_seq_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_job_valid        (s_job_valid),
    .s_job_ready        (s_job_ready),
    .s_job_seq          (s_job_seq),
    .s_job_prn          (s_job_prn),
    .s_job_slot         (s_job_slot),
    .abort_req          (abort_req),
    .aborting           (aborting),
    .abort_done         (abort_done),
    .flush              (flush),
    .busy               (busy),
    .unit_busy          (unit_busy_reg),
    .m_rec_valid        (m_rec_valid),
    .m_rec_ready        (m_rec_ready),
    .m_rec_word0        (m_rec_word0),
    .m_rec_word1        (m_rec_word1),
    .m_rec_word2        (m_rec_word2),
    .m_rec_word3        (m_rec_word3),
    .m_rs_cmd_valid     (m_rs_cmd_valid),
    .m_rs_cmd_ready     (m_rs_cmd_ready),
    .m_rs_cmd_code      (m_rs_cmd_code),
    .m_rs_cmd_block     (m_rs_cmd_block),
    .m_rs_cmd_step_a    (m_rs_cmd_step_a),
    .rs_frame_ready     (rs_frame_ready),
    .rs_frame_start     (rs_frame_start),
    .sp_frame_start     (sp_frame_start),
    .sp_frame_active    (sp_frame_active),
    .sp_frame_block     (sp_frame_block),
    .sp_bank_written    (sp_bank_written),
    .sp_code_written    (sp_code_written),
    .m_fine_valid       (m_fine_valid),
    .m_fine_ready       (m_fine_ready),
    .m_fine_start       (m_fine_start),
    .m_fine_doppler     (m_fine_doppler),
    .det_row_valid      (det_row_valid),
    .det_row_index      (det_row_index),
    .det_row_job        (det_row_job),
    .det_row_peak       (det_row_peak),
    .det_row_lag        (det_row_lag),
    .det_row_sum        (det_row_sum),
    .handoff_level      (handoff_level),
    .handoff_take       (handoff_take),
    .alloc_valid        (alloc_valid),
    .alloc_capture_error(alloc_capture_error),
    .alloc_parity       (alloc_parity),
    .alloc_center       (alloc_center),
    .alloc_rows         (alloc_rows),
    .alloc_threshold    (alloc_threshold)
);
