// register reset values of the build
function logic [31:0] id_value();
  return id_reset(banks, lanes, code_slots);
endfunction

task check_reset_values();
  wait_status(STATUS_IDLE_RESET, STATUS_IDLE_RESET, 4000, "CAPTURE_IDLE after reset");
  apb_expect(REG_ID, id_value());
  apb_expect(REG_CTRL, 0);
  apb_expect(REG_STATUS, STATUS_IDLE_RESET);
  apb_expect(REG_IRQ_STATUS, 0);
  apb_expect(REG_IRQ_ENABLE, 0);
  apb_expect(REG_CAPTURE_LEN, banks);
  apb_expect(REG_START_COUNT_LO, 0);
  apb_expect(REG_START_COUNT_HI, 0);
  apb_expect(REG_IF_STEP, IF_STEP_RESET);
  apb_expect(REG_SCALE_CODE, SCALE_CODE_RESET);
  apb_expect(REG_SCALE_SIGNAL, SCALE_SIGNAL_RESET);
  apb_expect(REG_SCALE_INVERSE, SCALE_INVERSE_RESET);
  apb_expect(REG_SHIFTS, SHIFTS_RESET);
  apb_expect(REG_FINE_THRESHOLD, FINE_THRESHOLD_RESET);
  apb_expect(REG_SAT_FLAGS, 0);
  apb_expect(REG_ERROR_FLAGS, 0);
  apb_expect(REG_POWER_FORCE, 0);
  apb_expect(REG_CANDIDATES, CANDIDATES_RESET);
  apb_expect(REG_JOB_CODE, 0);
  apb_expect(REG_JOB_SEARCH, 0);
  apb_expect(REG_JOB_THRESHOLD, 0);
  apb_expect(REG_JOB_PUSH, 0);
  apb_expect(REG_RESULT_LEVEL, 0);
  apb_expect(REG_RESULT_POP, 0);
endtask

// read-write registers: every writable bit, then the reset value back
task check_rw(input logic [13:0] addr, input logic [31:0] mask, input logic [31:0] reset);
  logic [31:0] value;
  for (int i = 0; i < 3; i++) begin
    value = (i == 0) ? 32'hffff_ffff : (i == 1) ? 32'h0 : rnd();
    apb_write(addr, value);
    apb_expect(addr, value & mask);
  end
  apb_write(addr, reset);
endtask

task test_smoke();
  logic [31:0] data;
  logic [31:0] flags;
  logic [13:0] unmapped [$];
  logic [13:0] read_only[$];
  reset_all();
  first_access();
  check_reset_values();
  check_irq();

  // read-write fields
  check_rw(REG_IRQ_ENABLE, IRQ_MASK, 0);
  check_rw(REG_IF_STEP, 32'hffff_ffff, IF_STEP_RESET);
  check_rw(REG_SCALE_CODE, SCALE_MASK, SCALE_CODE_RESET);
  check_rw(REG_SCALE_SIGNAL, SCALE_MASK, SCALE_SIGNAL_RESET);
  check_rw(REG_SCALE_INVERSE, SCALE_MASK, SCALE_INVERSE_RESET);
  check_rw(REG_SHIFTS, SHIFTS_MASK, SHIFTS_RESET);
  check_rw(REG_FINE_THRESHOLD, FINE_THRESHOLD_MASK, FINE_THRESHOLD_RESET);
  check_rw(REG_POWER_FORCE, POWER_FORCE_MASK, 0);
  check_rw(REG_JOB_CODE, JOB_CODE_MASK, 0);
  check_rw(REG_JOB_SEARCH, JOB_SEARCH_MASK, 0);
  check_rw(REG_JOB_THRESHOLD, JOB_THRESHOLD_MASK, 0);
  apb_write(REG_CTRL, 32'h4);
  apb_expect(REG_CTRL, 32'h4);
  apb_write(REG_CTRL, 32'h0);
  apb_expect(REG_CTRL, 32'h0);
  for (int len = 1; len <= banks; len++) begin
    apb_write(REG_CAPTURE_LEN, len);
    apb_expect(REG_CAPTURE_LEN, len);
  end

  // candidate count: 1 to 3, and a write of 0 is refused and ignored
  check_candidates_register();

  // capture length out of range is refused and ignored
  apb_write(REG_CAPTURE_LEN, 2);
  apb_write(REG_CAPTURE_LEN, 0, 1'b1);
  apb_expect(REG_CAPTURE_LEN, 2);
  apb_write(REG_CAPTURE_LEN, banks + 1, 1'b1);
  apb_expect(REG_CAPTURE_LEN, 2);
  apb_write(REG_CAPTURE_LEN, 32'h0000_001f, 1'b1);
  apb_expect(REG_CAPTURE_LEN, 2);
  apb_write(REG_CAPTURE_LEN, 32'hffff_ffe3);
  apb_expect(REG_CAPTURE_LEN, 3);
  apb_write(REG_CAPTURE_LEN, banks);

  // read-only registers ignore writes without an error
  read_only = '{REG_ID, REG_STATUS, REG_START_COUNT_LO, REG_START_COUNT_HI, REG_RESULT_LEVEL};
  foreach (read_only[i]) apb_write(read_only[i], 32'hffff_ffff);
  check_reset_values();

  // unmapped addresses and slots beyond the build: error, read data 0, writes ignored
  unmapped = '{
      14'h048,
      14'h04c,
      14'h068,
      14'h06c,
      14'h084,
      14'h0fc,
      14'h100,
      14'h800,
      14'h1000,
      14'h1ffc
  };
  for (int i = 0; i < 8; i++) unmapped.push_back(14'(rnd_range('h84 / 4, 'h1ffc / 4) * 4));
  if (code_slots < 64) begin
    unmapped.push_back(CODE_RAM_BASE + 14'(code_slots * CODE_SLOT_BYTES));
    unmapped.push_back(14'h3ffc);
    for (int i = 0; i < 4; i++) begin
      unmapped.push_back(CODE_RAM_BASE + 14'(rnd_range(code_slots * 32, 2047) * 4));
    end
  end
  foreach (unmapped[i]) begin
    apb_write(unmapped[i], rnd(), 1'b1);
    apb_expect(unmapped[i], 0, 32'hffff_ffff, 1'b1);
  end
  check_reset_values();

  // code RAM: first, last and a random slot
  load_slot(0, 1);
  load_slot(code_slots - 1, 32);
  load_slot(rnd_range(1, code_slots - 2), rnd_range(2, 31));
  check_slot(0);
  check_slot(code_slots - 1);

  // strobes other than all ones: error and no effect
  for (int strb = 0; strb < 15; strb++) begin
    apb_write_strobe(REG_IF_STEP, 32'hdead_beef, 4'(strb), 1'b1);
    apb_write_strobe(REG_JOB_THRESHOLD, 32'h0000_5555, 4'(strb), 1'b1);
  end
  apb_expect(REG_IF_STEP, 32'h4000_0000);
  apb_expect(REG_JOB_THRESHOLD, 0);
  apb_write_strobe(CODE_RAM_BASE + 14'd4, ~tb_code_word(0, 1), 4'h3, 1'b1);
  apb_write_strobe(REG_CAPTURE_LEN, 1, 4'h1, 1'b1);
  apb_expect(REG_CAPTURE_LEN, banks);
  apb_write_strobe(REG_CTRL, 32'h1, 4'he, 1'b1);
  apb_expect(REG_STATUS, 32'h0000_0002);
  check_slot(0);

  // push before any capture
  apb_write(REG_IRQ_ENABLE, 32'h10);
  check_irq();
  push_refused(0, 1, 0, 21, 1, 0, "no capture");
  apb_expect(REG_STATUS, 32'h0000_0002);
  apb_write(REG_ERROR_FLAGS, 32'h0000_0008);

  // result FIFO empty
  for (int word = 0; word < RESULT_WORDS; word++)
    apb_expect(REG_RESULT_WORD0 + 14'(4 * word), 0, 32'hffff_ffff, 1'b1);
  apb_write(REG_RESULT_POP, 0, 1'b1);
  apb_read(REG_ERROR_FLAGS, flags);
  check(flags == 32'h10, $sformatf(
        "ERROR_FLAGS 0x%08h after reads of an empty FIFO, expected 0x10", flags));
  apb_read(REG_IRQ_STATUS, data);
  check(data == 32'h10, $sformatf("IRQ_STATUS 0x%08h after error flags, expected 0x10", data));
  check_irq();
  apb_write(REG_ERROR_FLAGS, 32'hffff_ffff);
  apb_expect(REG_ERROR_FLAGS, 0);
  apb_write(REG_IRQ_STATUS, 32'hffff_ffff);
  apb_expect(REG_IRQ_STATUS, 0);
  check_irq();
  apb_write(REG_IRQ_ENABLE, 0);

  // a second core reset returns everything but the code RAM
  apb_write(REG_IF_STEP, 32'h1234_5678);
  core_reset(3);
  shadow_reset();
  first_access();
  check_reset_values();
  check_slot(0);
endtask

// a case file run step by step, then the flags of the whole run
int case_jobs[$];

task run_step(input int index);
  int kind;
  int arg  [6];
  int job;
  kind = tb_case_step(index, arg[0], arg[1], arg[2], arg[3], arg[4], arg[5]);
  case (kind)
    STEP_REG: write_config(14'(arg[0]), arg[1]);
    STEP_SLOT: load_slot(arg[0], arg[1]);
    STEP_CAPTURE: capture(arg[0], arg[1]);
    STEP_JOB: begin
      push_job(arg[0], arg[1], arg[2], arg[3], arg[4], arg[5], job);
      case_jobs.push_back(job);
    end
    STEP_DRAIN: drain_all();
    STEP_PORT: set_port_enable(arg[0] != 0);
    STEP_READY: vif.ready_percent = arg[0];
    STEP_STARTED: wait_queue_empty();
    STEP_RANK: expect_rank(case_jobs[case_jobs.size()-1], arg[0], "case job");
    STEP_SECOND: expect_second(case_jobs[case_jobs.size()-1], arg[0], "case job");
    STEP_CANDIDATES:
    check(tb_job_candidates(case_jobs[case_jobs.size()-1]) == arg[0], $sformatf(
          "the model verifies %0d candidates of case job %0d, the case needs %0d",
          tb_job_candidates(case_jobs[case_jobs.size()-1]), case_jobs[case_jobs.size()-1], arg[0]));
    STEP_WAIT: clocks(arg[0]);
    STEP_PHASE: expect_phase(case_jobs[case_jobs.size()-1], arg[0]);
    STEP_WINDOW: expect_window(case_jobs[case_jobs.size()-1], arg[0], arg[1]);
    STEP_SAT: expect_sat(case_jobs[case_jobs.size()-1], arg[0]);
    STEP_SAT_FLAGS: check_sat_flags();
    STEP_COARSE: expect_coarse(case_jobs[case_jobs.size()-1]);
    default: fail($sformatf("case step %0d has no meaning (%0d)", index, kind));
  endcase
endtask

// the model's record is a hit or a miss near the signal's code phase, and the design's record and
// port hit must be as near when they come
task expect_phase(input int job, input int tolerance);
  int unsigned w0, w1, w2, w3;
  int phase;
  real truth;
  truth = tb_job_true_phase(job);
  void'(tb_job_record(job, w0, w1, w2, w3));
  phase = int'(w1[REC_CODE_PHASE_LSB+:REC_CODE_PHASE_W]);
  check(truth >= 0.0 && record_kind(w0) <= int'(KIND_MISS) && phase_distance(phase, truth) <= tolerance,
        $sformatf({"case job %0d: the model's record %08h %08h, the signal's code phase %.2f, ",
                   "the test needs a hit or a miss within %0d samples"}, job, w0, w1, truth, tolerance));
  phase_truth[job] = truth;
  phase_tolerance[job] = tolerance;
  // a miss is never offered at the port
  phase_seen[job] = record_kind(w0) == int'(KIND_HIT) ? 0 : 2;
endtask

// the model's record is a miss of the coarse screen
task expect_coarse(input int job);
  int unsigned w0, w1, w2, w3;
  void'(tb_job_record(job, w0, w1, w2, w3));
  check(record_kind(w0) == int'(KIND_MISS) && w0[17], $sformatf(
        "case job %0d: the model's record %08h, the test needs a miss of the coarse screen", job, w0));
endtask

// the model's winning tap has s0 + j, before the reduction to a code period, in a range
task expect_window(input int job, input int low, input int high);
  int window;
  window = tb_job_fine_window(job);
  check(window >= low && window <= high, $sformatf(
        "case job %0d: the model's fine peak is at s0 + j = %0d, the test needs %0d to %0d",
        job, window, low, high));
endtask

// the model's saturation flags of a job, so that the case saturates where it should
task expect_sat(input int job, input int flags);
  int seen;
  seen = tb_job_sat_flags(job);
  check(seen == flags, $sformatf(
        "case job %0d: the model's saturation flags 0x%02h, the test needs 0x%02h", job, seen, flags));
endtask

// after a drain, SAT_FLAGS holds the flags of the jobs since the last check and IRQ_STATUS.SATURATION
// is set if any of them saturated. Both are then cleared, so a later check covers the later jobs only
int sat_first = 0;

function automatic int model_sat_since_check();
  int flags = 0;
  for (int i = sat_first; i < case_jobs.size(); i++) flags |= tb_job_sat_flags(case_jobs[i]);
  return flags;
endfunction

task check_sat_flags();
  int expected;
  logic [31:0] status;
  check(record_queue.size() == 0, $sformatf(
        "sat_flags with %0d records outstanding", record_queue.size()));
  expected = model_sat_since_check();
  apb_expect(REG_SAT_FLAGS, expected);
  apb_read(REG_IRQ_STATUS, status);
  check(status[6] === (expected != 0), $sformatf(
        "IRQ_STATUS 0x%02h at sat_flags, SAT_FLAGS expected 0x%02h", status, expected));

  apb_write(REG_SAT_FLAGS, 32'h3f);
  apb_write(REG_IRQ_STATUS, 32'h40);
  apb_expect(REG_SAT_FLAGS, 0);
  apb_read(REG_IRQ_STATUS, status);
  check(status[6] === 1'b0, $sformatf("IRQ_STATUS 0x%02h after W1C of SATURATION", status));
  sat_first = case_jobs.size();
endtask

// every record so far, then idle; the capture in flight ends first
task drain_all();
  int outstanding;
  if (capture_open_len > 0) begin
    capture_finish(capture_open_len, CAPTURE_FRONT_END);
    capture_open_len = 0;
  end
  outstanding = record_queue.size();
  drain_records(outstanding, longint'(outstanding) * 1_500_000 + 1_000_000);
  expect_idle(2_000_000);
endtask

task test_case();
  int sat_expected;
  int len;
  logic [31:0] data;
  reset_all();
  first_access();
  set_port_enable(1'b1);
  apb_write(REG_IRQ_ENABLE, 32'h7f);
  for (int i = 0; i < tb_case_steps(); i++) run_step(i);
  drain_all();

  sat_expected = model_sat_since_check();
  apb_expect(REG_SAT_FLAGS, sat_expected);
  apb_expect(REG_ERROR_FLAGS, 0);
  apb_read(REG_IRQ_STATUS, data);
  check(data[0] && data[1] && data[2] && !data[3] && !data[4] && !data[5] &&
          data[6] == (sat_expected != 0),
        $sformatf("IRQ_STATUS 0x%02h at the end, SAT_FLAGS expected 0x%02h", data, sat_expected));
  foreach (phase_seen[job])
    check(phase_seen[job] == 3, $sformatf(
          "case job %0d: its code phase was checked at %s", job,
          phase_seen[job] == 0 ? "neither the record nor the port" :
          phase_seen[job] == 1 ? "the record only" : "the port only"));
  check_irq();
  len = capture_len;
  apb_expect(REG_STATUS, {16'((1 << len) - 1), 16'h0012});
endtask

task run_test(string name);
  case (name)
    "smoke": test_smoke();
    "case": test_case();
    "invalid_push": test_invalid_push();
    "dr08": test_dr08();
    "dr09": test_dr09();
    "latency", "throughput", "power_idle", "power_job", "noise": run_measure_test(name);
    "candidates_register", "candidates_config", "abort_candidates", "trial": run_candidates_test(name);
    "push_full_start", "port_disable_commit", "abort_pin_held", "abort_pin_rise": run_same_cycle_test(name);
    default: run_control_test(name);
  endcase
endtask

// setup common to the procedural tests: the case's slots and registers, no capture or job
task setup_steps();
  int arg  [6];
  int kind;
  for (int i = 0; i < tb_case_steps(); i++) begin
    kind = tb_case_step(i, arg[0], arg[1], arg[2], arg[3], arg[4], arg[5]);
    if (kind == STEP_REG || kind == STEP_SLOT || kind == STEP_READY) run_step(i);
  end
endtask

// every refusal reason, a full queue, and a push during an abort
task test_invalid_push();
  int job;
  logic [31:0] status;
  logic [31:0] level;
  longint waited;
  longint start;
  reset_all();
  first_access();
  setup_steps();
  set_port_enable(1'b1);
  apb_write(REG_IRQ_ENABLE, 32'h7f);

  push_refused(0, 1, 0, 21, 1, 0, "no capture");

  // a 2 ms capture is started and left running
  capture_start(2, CAPTURE_FAST);
  push_refused(0, 1, 0, 21, 0, 0, "M = 0");
  push_refused(0, 1, 0, 21, 3, 0, "M above the capture length");
  push_refused(0, 1, 0, 21, banks + 1, 0, "M above banks");
  push_refused(0, 1, 0, 21, 31, 0, "M = 31");
  push_refused(0, 1, 0, 0, 1, 0, "ROWS = 0");
  push_refused(0, 1, 0, 22, 1, 0, "ROWS = 22");
  push_refused(0, 1, 0, 31, 1, 0, "ROWS = 31");
  if (code_slots < 64) begin
    push_refused(code_slots, 1, 0, 21, 1, 0, "SLOT = CODE_SLOTS");
    push_refused(63, 1, 0, 21, 1, 0, "SLOT = 63");
  end

  // the head waits for bank 0, so 32 jobs fill the queue; their screen threshold fails them early
  for (int i = 0; i < 32; i++) push_job(0, 1, i * 3, 1 + (i % 2) * 2, 1, 'hffff, job);
  read_status(status);
  check(status[13:8] == 6'd32 && status[2] && status[16] == 1'b0, $sformatf(
        "STATUS 0x%08h with 32 jobs waiting for bank 0", status));
  push_refused(0, 1, 0, 1, 1, 0, "full queue");
  capture_track(2, CAPTURE_FAST);
  capture_finish(2, CAPTURE_FAST);

  // the 32 records fill the result FIFO, so the jobs behind them stall at retirement
  start = vif.cycle;
  do begin
    clocks(500);
    apb_read(REG_RESULT_LEVEL, level);
  end while (level != 32 && vif.cycle - start < 2_000_000);
  check(level == 32, $sformatf("RESULT_LEVEL %0d, 32 expected from 32 jobs", level));
  for (int i = 0; i < 5; i++) push_job(0, 1, -5 + i, 21, 2, 'h0200, job);
  clocks(rnd_range(20000, 60000));

  // an abort cannot complete while its records wait for FIFO space
  apb_write(REG_CTRL, {29'd0, port_enable, 2'b10});
  disarm();
  read_status(status);
  check(status[3], $sformatf("STATUS 0x%08h right after an abort with a full result FIFO", status));
  push_refused(0, 1, 0, 1, 1, 0, "abort in progress");
  apb_write(REG_CTRL, {29'd0, port_enable, 2'b01});
  expect_flags(REG_ERROR_FLAGS, 32'h1, "capture start during an abort");
  clocks(3000);
  read_status(status);
  check(status[3], $sformatf("STATUS 0x%08h: the abort ended with its records still waiting", status
        ));
  drain_records(record_queue.size(), 200_000, 1'b1);
  wait_irq(32'h20, 100_000, "ABORT_DONE never set", waited);
  expect_idle(100_000);
  read_status(status);
  check(!status[3] && status[13:8] == 0, $sformatf("STATUS 0x%08h after the abort", status));
  rearm();

  // accepted again once the abort is done, with the SEQ run on from the refused pushes
  apb_write(REG_ERROR_FLAGS, 32'hffff_ffff);
  apb_write(REG_IRQ_STATUS, 32'hffff_ffff);
  push_job(0, 1, 3, 9, 2, 'h0200, job);
  drain_records(1, 2_000_000);
  expect_idle(1_000_000);
  apb_expect(REG_ERROR_FLAGS, 0);
endtask

// a reset of each domain alone in the middle of a capture
task test_dr08();
  int job;
  logic [31:0] status;
  logic [31:0] filled_before;
  reset_all();
  first_access();
  setup_steps();
  set_port_enable(1'b1);

  // core reset of 10 cycles with a job in flight and banks still filling
  capture(4, CAPTURE_FRONT_END);
  push_job(0, tb_case_value("prn", 1), 0, 21, 1, 'h0200, job);
  clocks(rnd_range(20000, 40000));
  core_reset(10);
  forget_jobs();
  capture_open_len = 0;
  shadow_reset();
  first_access();
  wait_status(32'h2, 32'h2, 200_000, "capture not idle after a core reset");
  check_reset_values();
  check_slot(0);
  rearm();

  // a new capture and job after the core reset
  setup_steps();
  set_port_enable(1'b1);
  capture(1, CAPTURE_FRONT_END);
  capture_finish(1, CAPTURE_FRONT_END);
  capture_open_len = 0;
  push_job(0, tb_case_value("prn", 1), 0, 21, 1, 'h0200, job);
  drain_records(1, 1_500_000);
  expect_idle(500_000);

  // front-end reset shorter than one fe_clk period, with bank 1 filling; M = 1 runs, M = 3 cannot
  capture(3, CAPTURE_FRONT_END);
  capture_open_len = 0;
  push_job(0, tb_case_value("prn", 1), 2, 9, 1, 'h0200, job);
  push_job(0, tb_case_value("prn", 1), 0, 3, 3, 'h0200, job, 1'b0);
  clocks(rnd_range(60000, 200000));
  read_status(status);
  filled_before = status[31:16];
  #(rnd_range(100, 1000));
  vif.fe_rst_n = 1'b0;
  #(rnd_range(5000, 40000));
  vif.fe_rst_n = 1'b1;
  fe_disarm();
  wait_status(32'h3, 32'h2, 200_000, "capture not idle after a front-end reset");
  read_status(status);
  check(status[31:16] == filled_before || status[31:16] == ((filled_before << 1) | 1), $sformatf(
        "FILLED 0x%04h after a front-end reset, 0x%04h before", status[31:16], filled_before));
  check(status[31:16] != 16'h7, $sformatf("FILLED 0x%04h: the partial bank was kept", status[31:16]
        ));
  drain_records(2, 3_000_000);
  expect_idle(500_000);
  expect_flags(REG_ERROR_FLAGS, 32'h24, "front-end reset and capture error");
  expect_flags(REG_IRQ_STATUS, 32'h10, "error interrupt");
  apb_write(REG_ERROR_FLAGS, 32'hffff_ffff);

  // the counter restarted; the lag measured at the first capture must hold again
  capture(2, CAPTURE_FRONT_END);
  push_job(0, tb_case_value("prn", 1), 0, 21, 2, 'h0200, job);
  capture_finish(2, CAPTURE_FRONT_END);
  capture_open_len = 0;
  drain_records(1, 2_000_000);
  expect_idle(500_000);
  apb_expect(REG_ERROR_FLAGS, 0);
endtask

// abort, then a capture start within one fe_clk period
task test_dr09();
  int job;
  logic [31:0] status;
  logic [31:0] count_low;
  longint waited;
  reset_all();
  first_access();
  setup_steps();
  set_port_enable(1'b1);
  apb_write(REG_IRQ_ENABLE, 32'h7f);

  // pin abort with a capture running and two jobs, the second waiting for bank 1
  capture(2, CAPTURE_FRONT_END);
  capture_open_len = 0;
  push_job(0, tb_case_value("prn", 1), 0, 21, 1, 'h0200, job);
  push_job(0, tb_case_value("prn", 1), 0, 21, 2, 'h0200, job);
  clocks(rnd_range(5000, 30000));
  @(posedge vif.clk);
  vif.abort <= 1'b1;
  disarm();
  clocks(rnd_range(1, 17));
  apb_write(REG_CTRL, {29'd0, port_enable, 2'b01});
  expect_flags(REG_ERROR_FLAGS, 32'h1, "capture start within one fe_clk period of an abort");
  wait_irq(32'h20, 8192 + 4 * 2 + 64, "ABORT_DONE", waited);
  $display("tb: abort done after about %0d cycles", waited);
  drain_records(2, 200_000, 1'b1);
  expect_idle(200_000);
  wait_status(32'h3, 32'h2, 200_000, "capture not idle after the abort");
  rearm();

  // the pin is still high: no second abort, and a start is accepted
  apb_write(REG_ERROR_FLAGS, 32'hffff_ffff);
  apb_write(REG_IRQ_STATUS, 32'hffff_ffff);
  capture(1, CAPTURE_FRONT_END);
  capture_finish(1, CAPTURE_FRONT_END);
  capture_open_len = 0;
  apb_expect(REG_ERROR_FLAGS, 0);
  push_job(0, tb_case_value("prn", 1), 0, 21, 1, 'h0200, job);
  drain_records(1, 1_500_000);
  expect_idle(500_000);
  vif.abort <= 1'b0;

  // abort and start in one write: the abort acts, the start is refused
  apb_write(REG_IRQ_STATUS, 32'hffff_ffff);
  apb_read(REG_START_COUNT_LO, count_low);
  apb_write(REG_CTRL, {29'd0, port_enable, 2'b11});
  disarm();
  wait_irq(32'h20, 8192 + 64, "ABORT_DONE after abort and start in one write", waited);
  expect_flags(REG_ERROR_FLAGS, 32'h1, "start in the abort write");
  apb_expect(REG_START_COUNT_LO, count_low);
  read_status(status);
  check(!status[0] && !status[3], $sformatf(
        "STATUS 0x%08h after abort and start in one write", status));
  rearm();

  // pin and register abort within a few cycles of each other, two jobs queued
  apb_write(REG_ERROR_FLAGS, 32'hffff_ffff);
  apb_write(REG_IRQ_STATUS, 32'hffff_ffff);
  push_job(0, tb_case_value("prn", 1), 0, 21, 1, 'h0200, job);
  push_job(0, tb_case_value("prn", 1), 4, 21, 1, 'h0200, job);
  clocks(rnd_range(2000, 6000));
  fork
    apb_write(REG_CTRL, {29'd0, port_enable, 2'b10});
    begin
      clocks(rnd_range(2, 5));
      vif.abort <= 1'b1;
    end
  join
  disarm();
  wait_irq(32'h20, 8192 + 64, "ABORT_DONE after pin and register abort", waited);
  drain_records(2, 200_000, 1'b1);
  expect_idle(200_000);
  vif.abort <= 1'b0;
  rearm();
  push_job(0, tb_case_value("prn", 1), 0, 9, 1, 'h0200, job);
  drain_records(1, 1_500_000);
  expect_idle(500_000);
endtask

`include "tb_tests_control.svh"
