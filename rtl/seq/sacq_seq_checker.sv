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
    input wire [           31:0] m_rec_word4,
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
    input wire                   s_fine_valid,
    input wire                   s_fine_ready,
    input wire [           39:0] s_fine_peak,
    input wire [            2:0] cfg_candidates,
    input wire [      LANES-1:0] det_row_valid,
    input wire [    LANES*5-1:0] det_row_index,
    input wire [      LANES-1:0] det_row_job,
    input wire [   LANES*28-1:0] det_row_peak,
    input wire [   LANES*11-1:0] det_row_lag,
    input wire [   LANES*39-1:0] det_row_sum,
    input wire [            1:0] handoff_level,
    input wire                   handoff_take,
    input wire                   alloc_valid,
    input wire                   alloc_entry,
    input wire                   alloc_capture_error,
    input wire                   alloc_parity,
    input wire [            7:0] alloc_center,
    input wire [            4:0] alloc_rows,
    input wire [           15:0] alloc_threshold,
    input wire                   list_idle,
    input wire [            1:0] list_queue_valid,
    input wire [            2:0] list_listed        [2],
    input wire [            4:0] list_index         [8],
    input wire [           27:0] list_peak          [8],
    input wire [           38:0] list_sum           [8]
);

  `include "sacq_defs.vh"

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

  // A lane delivers at most one row per frame, and the collector's queue
  // holds two rows, so both lanes' rows of a round always find a free slot.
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

  wire [1:0] rows_arriving = 2'($countones(det_row_valid));
  wire [1:0] queue_room = 2'd2 - 2'($countones(list_queue_valid));

  a_row_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) rows_arriving <= queue_room)
  else $error("row result with the collector's queue full");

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
      {m_rec_word0, m_rec_word1, m_rec_word2, m_rec_word3, m_rec_word4}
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

  // candidates against an independent ranking of every row
  typedef struct {
    int index;
    longint unsigned peak;
    longint unsigned sum;
    longint unsigned scale;
    int lag;
  } cell_t;

  typedef struct {
    bit active;
    logic [7:0] seq;
    int rows;
    int count;
    int center;
    int candidates;
    longint unsigned threshold;
  } coarse_t;

  typedef struct {
    logic [7:0] seq;
    int count;
    int issued;
    int results;
    int start[FINE_CANDIDATES];
    int doppler[FINE_CANDIDATES];
    int best_phase;
    longint unsigned best_peak;
    int best_rank;
  } fine_job_t;

  coarse_t coarse[2];
  cell_t ranked[2][$];
  fine_job_t fine_jobs[$];
  logic [7:0] started_seq;
  int started_candidates;

  // x ranks above y when x S_y > y S_x, or equal with the lower row
  function automatic bit ranks_above(longint unsigned peak_x, longint unsigned scale_x, int index_x,
                                     longint unsigned peak_y, longint unsigned scale_y,
                                     int index_y);
    logic [127:0] left;
    logic [127:0] right;
    left  = 128'(peak_x) * 128'(scale_y);
    right = 128'(peak_y) * 128'(scale_x);
    return (left > right) || (left == right && index_x < index_y);
  endfunction

  function automatic int cell_phase(int lag);
    return (1023 * lag + 64) >>> 7;
  endfunction

  function automatic int first_open(bit results);
    foreach (fine_jobs[job]) begin
      if ((results ? fine_jobs[job].results : fine_jobs[job].issued) < fine_jobs[job].count) begin
        return job;
      end
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    int p;
    int job;
    int rank;
    int place;
    int fine_kind;
    int command_start;
    int command_doppler;
    int centre_phase;
    cell_t row_cell;
    fine_job_t fine_job;
    logic [127:0] scaled_peak;
    logic [127:0] scaled_sum;
    if (!rst_n || stop) begin
      coarse[0].active = 0;
      coarse[1].active = 0;
      fine_jobs.delete();
    end else begin
      if (s_job_valid && s_job_ready) begin
        started_seq = s_job_seq;
        started_candidates = int'(cfg_candidates);
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (det_row_valid[lane]) begin
          p = int'(det_row_job[lane]);
          row_cell.index = int'(det_row_index[lane*5+:5]);
          row_cell.peak = longint'(det_row_peak[lane*28+:28]);
          row_cell.sum = longint'(det_row_sum[lane*39+:39]);
          row_cell.scale = (row_cell.sum == 0) ? 1 : row_cell.sum;
          row_cell.lag = int'(det_row_lag[lane*11+:11]);
          if (!coarse[p].active) begin
            $error("row result for job parity %0d with no job collecting rows", p);
          end else begin
            place = ranked[p].size();
            while (place > 0 && ranks_above(
                row_cell.peak,
                row_cell.scale,
                row_cell.index,
                ranked[p][place-1].peak,
                ranked[p][place-1].scale,
                ranked[p][place-1].index
            )) begin
              place--;
            end
            ranked[p].insert(place, row_cell);
            coarse[p].count++;
            if (coarse[p].count == coarse[p].rows) begin
              coarse[p].active = 0;
              scaled_peak = 128'(ranked[p][0].peak) << 19;
              scaled_sum = 128'(coarse[p].threshold) * 128'(ranked[p][0].scale);
              if (scaled_peak >= scaled_sum) begin
                fine_job.seq = coarse[p].seq;
                fine_job.count = (coarse[p].rows < coarse[p].candidates) ? coarse[p].rows :
                    coarse[p].candidates;
                fine_job.issued = 0;
                fine_job.results = 0;
                fine_job.best_phase = cell_phase(ranked[p][0].lag);
                fine_job.best_peak = 0;
                fine_job.best_rank = 0;
                for (rank = 0; rank < FINE_CANDIDATES; rank++) begin
                  fine_job.start[rank]   = 0;
                  fine_job.doppler[rank] = 0;
                  if (rank < fine_job.count) begin
                    fine_job.start[rank] = (cell_phase(ranked[p][rank].lag) - WINDOW_BACK +
                                            PHASE_WRAP) % PHASE_WRAP;
                    fine_job.doppler[rank] = coarse[p].center + 2 * (ranked[p][rank].index - 10);
                  end
                end
                fine_jobs.push_back(fine_job);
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
        coarse[p].seq = started_seq;
        coarse[p].rows = int'(alloc_rows);
        coarse[p].count = 0;
        coarse[p].center = int'($signed(alloc_center));
        coarse[p].candidates = started_candidates;
        coarse[p].threshold = longint'(alloc_threshold);
        ranked[p].delete();
        if (started_candidates < 1 || started_candidates > FINE_CANDIDATES) begin
          $error("job started with %0d candidates", started_candidates);
        end
      end

      // one command per candidate, in rank order, each window on its own cell
      if (m_fine_valid && m_fine_ready) begin
        job = first_open(0);
        if (job < 0) begin
          $error("fine command with no candidate left in any job past the coarse screen");
        end else begin
          rank = fine_jobs[job].issued;
          command_start = int'(m_fine_start);
          command_doppler = int'($signed(m_fine_doppler));
          if (command_start != fine_jobs[job].start[rank] ||
              command_doppler != fine_jobs[job].doppler[rank]) begin
            $error("job %0d rank %0d window start %0d doppler %0d, candidate gives %0d and %0d",
                   fine_jobs[job].seq, rank, command_start, command_doppler,
                   fine_jobs[job].start[rank], fine_jobs[job].doppler[rank]);
          end
          centre_phase = (command_start + WINDOW_BACK) % PHASE_WRAP;
          if (rank == 0 && centre_phase != fine_jobs[job].best_phase) begin
            $error("job %0d rank 0 window centre %0d is not the best row's cell %0d",
                   fine_jobs[job].seq, centre_phase, fine_jobs[job].best_phase);
          end
          fine_jobs[job].issued++;
        end
      end

      // the best result, the lowest rank among equal peaks
      if (s_fine_valid && s_fine_ready) begin
        job = first_open(1);
        if (job < 0 || fine_jobs[job].results >= fine_jobs[job].issued) begin
          $error("fine result taken with no command outstanding");
        end else begin
          rank = fine_jobs[job].results;
          if (rank == 0 || longint'(s_fine_peak) > fine_jobs[job].best_peak) begin
            fine_jobs[job].best_peak = longint'(s_fine_peak);
            fine_jobs[job].best_rank = rank;
          end
          fine_jobs[job].results++;
        end
      end

      // one record per job, the fine ones with every candidate done
      if (m_rec_valid && m_rec_ready) begin
        fine_kind = int'(m_rec_word0[15:14]);
        if (m_rec_word0[17] && m_rec_word0[19:18] != 2'd0) begin
          $error("record seq %0d without a fine step has rank %0d", m_rec_word0[31:24],
                 m_rec_word0[19:18]);
        end
        if (!m_rec_word0[17]) begin
          if (fine_jobs.size() == 0 || fine_jobs[0].seq != m_rec_word0[31:24]) begin
            $error("fine record seq %0d for a job that fails the screen", m_rec_word0[31:24]);
          end else begin
            fine_job = fine_jobs.pop_front();
            if (fine_job.issued != fine_job.count || fine_job.results != fine_job.count) begin
              $error("record seq %0d after %0d commands and %0d results for %0d candidates",
                     fine_job.seq, fine_job.issued, fine_job.results, fine_job.count);
            end
            if (int'(m_rec_word0[19:18]) != fine_job.best_rank ||
                longint'(m_rec_word2) != ((fine_job.best_peak > 64'hFFFF_FFFF) ? 64'hFFFF_FFFF :
                                          fine_job.best_peak)) begin
              $error("record seq %0d rank %0d peak %0d, results give rank %0d peak %0d",
                     fine_job.seq, m_rec_word0[19:18], m_rec_word2, fine_job.best_rank,
                     fine_job.best_peak);
            end
          end
        end else if (fine_kind == int'(KIND_MISS) && fine_jobs.size() != 0 &&
                     fine_jobs[0].seq == m_rec_word0[31:24]) begin
          $error("record seq %0d failed the screen, which its rows pass", m_rec_word0[31:24]);
        end
      end
    end
  end

  // candidate lists in the collector, strictly in rank order between rows
  bit list_live[2];

  always @(posedge clk) begin
    int base;
    int listed;
    longint unsigned scale_above;
    longint unsigned scale_below;
    if (!rst_n || stop) begin
      list_live[0] <= 1'b0;
      list_live[1] <= 1'b0;
    end else begin
      if (alloc_valid) begin
        list_live[alloc_entry] <= !alloc_capture_error;
      end
      for (int entry = 0; entry < 2; entry++) begin
        base = entry * FINE_CANDIDATES;
        if (list_live[entry] && list_idle) begin
          if (int'(list_listed[entry]) > FINE_CANDIDATES) begin
            $error("entry %0d lists %0d candidates", entry, list_listed[entry]);
          end
          listed = (int'(list_listed[entry]) < FINE_CANDIDATES) ? int'(list_listed[entry]) :
              FINE_CANDIDATES;
          for (int slot = base + 1; slot < base + listed; slot++) begin
            scale_above = (list_sum[slot-1] == 0) ? 1 : longint'(list_sum[slot-1]);
            scale_below = (list_sum[slot] == 0) ? 1 : longint'(list_sum[slot]);
            if (!ranks_above(
                    longint'(list_peak[slot-1]),
                    scale_above,
                    int'(list_index[slot-1]),
                    longint'(list_peak[slot]),
                    scale_below,
                    int'(list_index[slot])
                )) begin
              $error("entry %0d rank %0d (row %0d) does not rank above rank %0d (row %0d)", entry,
                     slot - base - 1, list_index[slot-1], slot - base, list_index[slot]);
            end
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
    .m_rec_word4        (m_rec_word4),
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
    .s_fine_valid       (s_fine_valid),
    .s_fine_ready       (s_fine_ready),
    .s_fine_peak        (s_fine_peak),
    .cfg_candidates     (cfg_candidates),
    .det_row_valid      (det_row_valid),
    .det_row_index      (det_row_index),
    .det_row_job        (det_row_job),
    .det_row_peak       (det_row_peak),
    .det_row_lag        (det_row_lag),
    .det_row_sum        (det_row_sum),
    .handoff_level      (handoff_level),
    .handoff_take       (handoff_take),
    .alloc_valid        (alloc_valid),
    .alloc_entry        (alloc_entry),
    .alloc_capture_error(alloc_capture_error),
    .alloc_parity       (alloc_parity),
    .alloc_center       (alloc_center),
    .alloc_rows         (alloc_rows),
    .alloc_threshold    (alloc_threshold),
    .list_idle          (u_row_collect.engine_idle),
    .list_queue_valid   (u_row_collect.queue_valid_reg),
    .list_listed        (u_row_collect.listed_reg),
    .list_index         (u_row_collect.list_index_reg),
    .list_peak          (u_row_collect.list_peak_reg),
    .list_sum           (u_row_collect.list_sum_reg)
);
