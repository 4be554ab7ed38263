package tb_pkg;

  import tb_check_pkg::*;
  import tb_regs_pkg::*;

  // figures of the specification
  localparam int SAMPLES_PER_MS = 16368;
  localparam int FFT_N = 2048;
  localparam int FFT_LATENCY = 2095;
  localparam int ROW_W = 28;
  localparam int ROW_SUM_W = 39;
  localparam int FINE_PARALLEL = 4;
  localparam int FINE_SUM_W = 40;
  localparam int NCO_W = 32;
  localparam int M_W = 5;
  localparam int CODE_PHASE_SAMPLE_W = 14;
  localparam int DOPPLER_W = 16;

  // The bound monitors decode the frame descriptor and the fine bank's tap, and the power monitor
  // counts the capture's internal words, so these follow the design's own layout.
  localparam int TAG_TYPE_LSB = tb_design_pkg::TAG_TYPE_LSB;
  localparam int TAG_BLOCK_LSB = tb_design_pkg::TAG_BLOCK_LSB;
  localparam int TAG_ROW_LSB = tb_design_pkg::TAG_ROW_LSB;
  localparam int TAG_LAST_BLOCK = tb_design_pkg::TAG_LAST_BLOCK;
  localparam int TAG_LAST_ROW = tb_design_pkg::TAG_LAST_ROW;
  localparam int TAG_PSHIFT_LSB = tb_design_pkg::TAG_PSHIFT_LSB;
  localparam int TAG_JOB = tb_design_pkg::TAG_JOB;
  localparam int TAG_W = tb_design_pkg::TAG_W;
  localparam logic [1:0] FRAME_INVERSE = tb_design_pkg::FRAME_INVERSE;
  localparam int FINE_TAP_W = tb_design_pkg::FINE_TAP_W;
  localparam int FIFO_WORD_SAMPLES = tb_design_pkg::FIFO_WORD_SAMPLES;
  localparam int FIFO_WORDS_PER_MS = tb_design_pkg::FIFO_WORDS_PER_MS;
  localparam int BANK_WORDS = tb_design_pkg::BANK_WORDS;
  localparam int BANK_WORD_SAMPLES = tb_design_pkg::BANK_WORD_SAMPLES;
  localparam int BANK_LAST_WORD_SAMPLES = tb_design_pkg::BANK_LAST_WORD_SAMPLES;

  import "DPI-C" function int tb_simulator_errors(input int limit);

  // case files and stimulus
  import "DPI-C" function int tb_case_open(input string path);
  import "DPI-C" function int tb_case_value(
    input string key,
    input int fallback
  );
  import "DPI-C" function int tb_case_steps();
  import "DPI-C" function int tb_case_step(
    input  int index,
    output int arg0,
    output int arg1,
    output int arg2,
    output int arg3,
    output int arg4,
    output int arg5
  );
  import "DPI-C" function void tb_code_set(
    input int slot,
    input int prn,
    input int spare
  );
  import "DPI-C" function int unsigned tb_code_word(
    input int slot,
    input int word
  );
  import "DPI-C" function int tb_stream_sample(input longint index);
  import "DPI-C" function int tb_stream_lead();

  // captured image, snapshot placement and backdoor image
  import "DPI-C" function void tb_capture_begin();
  import "DPI-C" function void tb_capture_word(
    input int bank,
    input int addr,
    input longint low,
    input longint high
  );
  import "DPI-C" function int tb_capture_locate(input int banks);
  import "DPI-C" function int tb_capture_compare(
    input int offset,
    input int banks
  );
  import "DPI-C" function void tb_snapshot_place(
    input int offset,
    input int banks
  );
  import "DPI-C" function longint tb_snapshot_word(
    input int bank,
    input int addr,
    input int half
  );

  // detection trials of the model's trial run
  import "DPI-C" function int tb_trial_select(
    input int index,
    input longint base,
    input int m
  );
  import "DPI-C" function void tb_trial_truth(
    output real delay,
    output real doppler
  );
  import "DPI-C" function int tb_trial_record(
    input int rows,
    input int m,
    output int unsigned word0,
    output int unsigned word1,
    output int unsigned word2,
    output int unsigned word3
  );

  // expected results
  import "DPI-C" function void tb_set_build(
    input int banks,
    input int lanes
  );
  import "DPI-C" function int tb_job_new(
    input int seq,
    input int slot,
    input int prn,
    input int center,
    input int rows,
    input int m,
    input int threshold,
    input int unsigned if_step,
    input int scale_code,
    input int scale_signal,
    input int scale_inverse,
    input int shifts,
    input int fine_threshold,
    input int candidates
  );
  import "DPI-C" function int tb_job_frames(
    input int job,
    input int lane
  );
  import "DPI-C" function int tb_job_rows(
    input int job,
    input int lane
  );
  import "DPI-C" function int tb_job_frame(
    input  int job,
    input  int lane,
    input  int frame,
    output int kind,
    output int block,
    output int row,
    output int inverse,
    output int sat
  );
  import "DPI-C" function void tb_job_sample(
    input  int job,
    input  int lane,
    input  int frame,
    input  int index,
    output int re,
    output int im
  );
  import "DPI-C" function int tb_job_row(
    input int job,
    input int lane,
    input int row,
    output int index,
    output int peak,
    output int lag,
    output int second,
    output int second_lag,
    output longint sum,
    output int sat
  );
  import "DPI-C" function int tb_job_record(
    input int job,
    output int unsigned word0,
    output int unsigned word1,
    output int unsigned word2,
    output int unsigned word3
  );
  import "DPI-C" function int unsigned tb_job_record_word4(input int job);
  import "DPI-C" function int tb_job_sat_flags(input int job);
  import "DPI-C" function real tb_job_true_phase(input int job);
  import "DPI-C" function int tb_job_fine_window(input int job);
  import "DPI-C" function int tb_job_record_fields(
    input int job,
    output int unsigned word0
  );
  import "DPI-C" function int tb_job_candidates(input int job);
  import "DPI-C" function int tb_job_candidate(
    input int job,
    input int rank,
    output int slot,
    output int m,
    output int start,
    output int doppler,
    output int unsigned if_step,
    output longint peak,
    output int tap,
    output int row
  );
  import "DPI-C" function void tb_job_capture_error(input int job);
  import "DPI-C" function void tb_job_describe(input int job);

  // case steps
  localparam int STEP_REG = 1;
  localparam int STEP_SLOT = 2;
  localparam int STEP_CAPTURE = 3;
  localparam int STEP_JOB = 4;
  localparam int STEP_DRAIN = 5;
  localparam int STEP_PORT = 6;
  localparam int STEP_READY = 7;
  localparam int STEP_STARTED = 8;
  localparam int STEP_RANK = 9;
  localparam int STEP_CANDIDATES = 10;
  localparam int STEP_SECOND = 11;
  localparam int STEP_WAIT = 12;
  localparam int STEP_PHASE = 13;
  localparam int STEP_WINDOW = 14;
  localparam int STEP_SAT = 15;
  localparam int STEP_SAT_FLAGS = 16;
  localparam int STEP_COARSE = 17;

  // capture modes: the front end at 16.368 MHz, the front end at a fast rate, or the fast front end
  // followed by the snapshot written by backdoor
  localparam int CAPTURE_FRONT_END = 0;
  localparam int CAPTURE_FAST = 1;
  localparam int CAPTURE_BACKDOOR = 2;

  // snapshot bank probes
  localparam int PROBE_READ = 1;
  localparam int PROBE_WRITE = 2;

  string probe_paths[$];
  int probe_banks[$];
  int probe_request = 0;
  int probe_epoch = 0;
  int probe_served = 0;
  int probe_write_banks = 0;

  // the bank index is the last bracketed index of a scope whose name holds "bank"
  function automatic int path_bank(string path);
    int found;
    int value;
    int scale;
    int open;
    found = -1;
    for (int i = path.len() - 1; i >= 0 && found < 0; i--) begin
      if (path[i] == "]") begin
        value = 0;
        scale = 1;
        open  = i - 1;
        while (open >= 0 && path[open] != "[") begin
          value += (int'(path[open]) - 48) * scale;
          scale *= 10;
          open--;
        end
        for (int j = open - 1; j >= 0 && path[j] != "."; j--) begin
          if (j + 3 < path.len() && path.substr(j, j + 3) == "bank") found = value;
        end
      end
    end
    return found < 0 ? path_index(path, 0) : found;
  endfunction

  // record fields
  function automatic int record_kind(int unsigned word0);
    return int'(word0[REC_KIND_LSB+:REC_KIND_W]);
  endfunction

  // scoreboard
  typedef struct {
    int job;
    int item;
  } item_t;

  localparam int MAX_LANES = 2;

  int sb_lanes = 1;
  bit armed = 1'b1;
  item_t frame_queue[MAX_LANES][$];
  item_t row_queue[MAX_LANES][$];
  int record_queue[$];
  int port_queue[$];
  bit port_skipped[int];

  // drop a job from the result port watch, wherever it stands
  function automatic void port_forget(int job);
    foreach (port_queue[i]) begin
      if (port_queue[i] == job) begin
        port_queue.delete(i);
        break;
      end
    end
    if (port_skipped.exists(job)) port_skipped.delete(job);
  endfunction
  int frames_checked = 0;
  int rows_checked = 0;
  int records_checked = 0;
  int hits_checked = 0;
  int samples_checked = 0;

  // fine bank: jobs in order, each with one command and one result per candidate; the candidates of
  // a job are known once its snapshot is placed, so they are counted when its first command arrives
  int fine_jobs[$];
  int fine_rank = 0;
  item_t fine_result_queue[$];
  int fine_commands = 0;
  int fine_results = 0;
  int fine_checked = 0;

  function automatic void expect_job(int job, bit port_enable);
    for (int lane = 0; lane < sb_lanes; lane++) begin
      for (int f = 0; f < tb_job_frames(job, lane); f++) frame_queue[lane].push_back('{job, f});
      for (int r = 0; r < tb_job_rows(job, lane); r++) row_queue[lane].push_back('{job, r});
    end
    fine_jobs.push_back(job);
    record_queue.push_back(job);
    if (port_enable) port_queue.push_back(job);
  endfunction

  // candidates still expected at the fine bank
  function automatic int fine_outstanding();
    int count = 0;
    foreach (fine_jobs[i]) count += tb_job_candidates(fine_jobs[i]) - (i == 0 ? fine_rank : 0);
    return count;
  endfunction

  function automatic void fine_command(int slot, int m, int start, int doppler, int unsigned if_step, time now);
    int exp_slot, exp_m, exp_start, exp_doppler, exp_tap, exp_row;
    int unsigned exp_if_step;
    longint exp_peak;
    fine_commands++;
    if (!armed) return;
    while (fine_jobs.size() > 0 && fine_rank >= tb_job_candidates(fine_jobs[0])) begin
      void'(fine_jobs.pop_front());
      fine_rank = 0;
    end
    if (fine_jobs.size() == 0) begin
      fail($sformatf("unexpected fine command: slot %0d M %0d s0 %0d dc %0d (t=%0t)", slot, m, start, doppler, now));
      return;
    end
    void'(tb_job_candidate(fine_jobs[0], fine_rank, exp_slot, exp_m, exp_start, exp_doppler, exp_if_step, exp_peak,
                           exp_tap, exp_row));
    check(slot == exp_slot && m == exp_m && start == exp_start && doppler == exp_doppler && if_step == exp_if_step,
          $sformatf("job %0d candidate %0d: fine command slot %0d M %0d s0 %0d dc %0d IF step 0x%08h; model slot %0d M %0d s0 %0d dc %0d IF step 0x%08h (t=%0t)",
                    fine_jobs[0], fine_rank, slot, m, start, doppler, if_step, exp_slot, exp_m, exp_start,
                    exp_doppler, exp_if_step, now));
    fine_result_queue.push_back('{fine_jobs[0], fine_rank});
    fine_rank++;
  endfunction

  function automatic void fine_result(longint peak, int tap, int row, time now);
    int exp_slot, exp_m, exp_start, exp_doppler, exp_tap, exp_row;
    int unsigned exp_if_step;
    longint exp_peak;
    item_t next;
    fine_results++;
    if (!armed) return;
    if (fine_result_queue.size() == 0) begin
      fail($sformatf("unexpected fine result: peak %0d row %0d tap %0d (t=%0t)", peak, row, tap, now));
      return;
    end
    next = fine_result_queue.pop_front();
    void'(tb_job_candidate(next.job, next.item, exp_slot, exp_m, exp_start, exp_doppler, exp_if_step, exp_peak,
                           exp_tap, exp_row));
    fine_checked++;
    check(peak == exp_peak && tap == exp_tap && row == exp_row, $sformatf(
          "job %0d candidate %0d: fine result peak %0d row %0d tap %0d; model peak %0d row %0d tap %0d (t=%0t)",
          next.job, next.item, peak, row, tap, exp_peak, exp_row, exp_tap, now));
  endfunction

  // drop unit-level expectations after an abort or core reset
  function automatic void disarm();
    armed = 1'b0;
    for (int lane = 0; lane < MAX_LANES; lane++) begin
      frame_queue[lane].delete();
      row_queue[lane].delete();
    end
    fine_jobs.delete();
    fine_rank = 0;
    fine_result_queue.delete();
  endfunction

  function automatic void rearm();
    armed = 1'b1;
  endfunction

  // transform output per lane
  typedef struct {
    bit in_frame;
    int job;
    int frame;
    int index;
    int mismatches;
    int sat;
  } frame_state_t;

  frame_state_t frame_state[MAX_LANES];

  function automatic string tag_text(logic [TAG_W-1:0] tag);
    return $sformatf(
        "type %0d block %0d row %0d last_block %0d last_row %0d pshift %0d job %0d",
        tag[TAG_TYPE_LSB+:2],
        tag[TAG_BLOCK_LSB+:4],
        tag[TAG_ROW_LSB+:5],
        tag[TAG_LAST_BLOCK],
        tag[TAG_LAST_ROW],
        tag[TAG_PSHIFT_LSB+:5],
        tag[TAG_JOB]
    );
  endfunction

  function automatic void fft_flush(int lane);
    frame_state[lane].in_frame = 1'b0;
  endfunction

  function automatic void fft_idle(int lane, time now);
    if (frame_state[lane].in_frame && armed)
      fail($sformatf(
           "lane %0d transform output stopped at index %0d of frame %0d of job %0d (t=%0t)",
           lane,
           frame_state[lane].index,
           frame_state[lane].frame,
           frame_state[lane].job,
           now
           ));
    frame_state[lane].in_frame = 1'b0;
  endfunction

  function automatic void fft_sample(int lane, logic first, logic last, logic [10:0] index,
                                     logic [15:0] re, logic [15:0] im, logic [TAG_W-1:0] tag,
                                     logic inverse, logic sat, time now);
    int kind, block, row, exp_inverse, exp_sat, exp_re, exp_im;
    item_t next;

    if (first) begin
      if (frame_state[lane].in_frame && armed)
        fail($sformatf(
             "lane %0d transform frame %0d of job %0d cut at index %0d by a new first (t=%0t)",
             lane,
             frame_state[lane].frame,
             frame_state[lane].job,
             frame_state[lane].index,
             now
             ));
      frame_state[lane].in_frame = 1'b0;
      if (!armed) return;
      if (frame_queue[lane].size() == 0) begin
        fail($sformatf("lane %0d unexpected transform frame, %s (t=%0t)", lane, tag_text(tag), now
             ));
        return;
      end
      next = frame_queue[lane].pop_front();
      frame_state[lane] = '{1'b1, next.job, next.item, 0, 0, 0};
      void'(tb_job_frame(next.job, lane, next.item, kind, block, row, exp_inverse, exp_sat));
      frame_state[lane].sat = exp_sat;
      check(
          tag[TAG_TYPE_LSB+:2] == kind[1:0] && tag[TAG_BLOCK_LSB+:4] == block[3:0] &&
            (kind != int'(FRAME_INVERSE) || tag[TAG_ROW_LSB+:5] == row[4:0]),
          $sformatf(
          "lane %0d job %0d frame %0d: tag %s, expected type %0d block %0d row %0d (t=%0t)",
          lane,
          next.job,
          next.item,
          tag_text(
              tag
          ),
          kind,
          block,
          row,
          now
          ));
      check(inverse == exp_inverse[0], $sformatf(
            "lane %0d job %0d frame %0d: m_inverse %0b, expected %0d",
            lane,
            next.job,
            next.item,
            inverse,
            exp_inverse
            ));
    end

    if (!frame_state[lane].in_frame) begin
      if (armed)
        fail($sformatf(
             "lane %0d transform sample outside a frame (index %0d, t=%0t)", lane, index, now));
      return;
    end

    checks++;
    if (index != 11'(frame_state[lane].index))
      fail($sformatf(
           "lane %0d job %0d frame %0d: m_index %0d, expected %0d (t=%0t)",
           lane,
           frame_state[lane].job,
           frame_state[lane].frame,
           index,
           frame_state[lane].index,
           now
           ));
    tb_job_sample(frame_state[lane].job, lane, frame_state[lane].frame, frame_state[lane].index,
                  exp_re, exp_im);
    samples_checked++;
    checks++;
    if (int'($signed(re)) != exp_re || int'($signed(im)) != exp_im) begin
      frame_state[lane].mismatches++;
      if (frame_state[lane].mismatches <= 4)
        fail($sformatf(
             "lane %0d job %0d frame %0d sample %0d: (%0d, %0d), model (%0d, %0d) (t=%0t)",
             lane,
             frame_state[lane].job,
             frame_state[lane].frame,
             frame_state[lane].index,
             $signed(
                 re
             ),
             $signed(
                 im
             ),
             exp_re,
             exp_im,
             now
             ));
      else errors++;
    end
    checks++;
    if (last != (frame_state[lane].index == FFT_N - 1))
      fail($sformatf(
           "lane %0d job %0d frame %0d: m_last %0b at index %0d",
           lane,
           frame_state[lane].job,
           frame_state[lane].frame,
           last,
           frame_state[lane].index
           ));

    if (frame_state[lane].index == FFT_N - 1) begin
      check(sat == frame_state[lane].sat[0], $sformatf(
            "lane %0d job %0d frame %0d: m_sat %0b, model %0d",
            lane,
            frame_state[lane].job,
            frame_state[lane].frame,
            sat,
            frame_state[lane].sat
            ));
      if (frame_state[lane].mismatches > 4)
        $display(
            "tb: lane %0d job %0d frame %0d had %0d sample mismatches in all",
            lane,
            frame_state[lane].job,
            frame_state[lane].frame,
            frame_state[lane].mismatches
        );
      frame_state[lane].in_frame = 1'b0;
      frames_checked++;
    end
    frame_state[lane].index++;
  endfunction

  // detector rows per lane
  function automatic void row_result(int lane, logic [4:0] index, logic [ROW_W-1:0] peak,
                                     logic [10:0] lag, logic [ROW_W-1:0] second,
                                     logic [10:0] second_lag, logic [ROW_SUM_W-1:0] sum, logic sat,
                                     time now);
    int exp_index, exp_peak, exp_lag, exp_second, exp_second_lag, exp_sat;
    longint exp_sum;
    item_t  next;
    if (!armed) return;
    if (row_queue[lane].size() == 0) begin
      fail($sformatf("lane %0d unexpected row result, index %0d (t=%0t)", lane, index, now));
      return;
    end
    next = row_queue[lane].pop_front();
    void'(tb_job_row(
        next.job,
        lane,
        next.item,
        exp_index,
        exp_peak,
        exp_lag,
        exp_second,
        exp_second_lag,
        exp_sum,
        exp_sat
    ));
    rows_checked++;
    check(
        index == 5'(exp_index) && peak == ROW_W'(exp_peak) && lag == 11'(exp_lag) &&
          second == ROW_W'(exp_second) && second_lag == 11'(exp_second_lag) &&
          sum == ROW_SUM_W'(exp_sum) && sat == exp_sat[0],
        $sformatf(
        "lane %0d job %0d row %0d: index %0d peak %0d lag %0d second %0d lag %0d sum %0d sat %0b; model index %0d peak %0d lag %0d second %0d lag %0d sum %0d sat %0d (t=%0t)",
        lane,
        next.job,
        next.item,
        index,
        peak,
        lag,
        second,
        second_lag,
        sum,
        sat,
        exp_index,
        exp_peak,
        exp_lag,
        exp_second,
        exp_second_lag,
        exp_sum,
        exp_sat,
        now
        ));
  endfunction

  // what was still expected when the test ended
  function automatic void report_outstanding();
    for (int lane = 0; lane < MAX_LANES; lane++) begin
      if (frame_queue[lane].size() != 0 || row_queue[lane].size() != 0)
        $display(
            "tb: lane %0d still expects %0d transform frames and %0d row results",
            lane,
            frame_queue[lane].size(),
            row_queue[lane].size()
        );
    end
    if (record_queue.size() != 0) $display("tb: %0d records still expected", record_queue.size());
    if (fine_jobs.size() != 0 || fine_result_queue.size() != 0)
      $display("tb: %0d fine commands and %0d fine results still expected", fine_outstanding(),
               fine_result_queue.size());
    if (port_queue.size() != 0)
      $display("tb: %0d jobs still watched on the result port", port_queue.size());
  endfunction

  // summary line, and a failing exit on any error
  function automatic void finish(string test, string build, longint cycles);
    int counted;
    counted = tb_simulator_errors(0);
    if (counted > reported) begin
      $display("tb: %0d assertion failures outside the testbench", counted - reported);
      errors += counted - reported;
    end
    if (errors != 0) report_outstanding();
    if (counted < 0)
      $display("tb: this simulator reports assertion failures of the design in its exit status");
    $display(
        "tb: %s %s on %s: %0d checks, %0d errors, %0d frames, %0d samples, %0d rows, %0d fine results, %0d records, %0d hits, %0d cycles",
        test, errors == 0 ? "PASSED" : "FAILED", build, checks, errors, frames_checked,
        samples_checked, rows_checked, fine_checked, records_checked, hits_checked, cycles);
    if (errors != 0) $fatal(1, "tb: %s failed with %0d errors", test, errors);
    $finish;
  endfunction

endpackage
