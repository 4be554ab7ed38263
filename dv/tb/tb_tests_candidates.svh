// the model's record of a job shows the fine step with the given RANK, so the job tests what it should
task expect_rank(input int job, input int rank, input string what);
  int unsigned w0, w1, w2, w3;
  void'(tb_job_record(job, w0, w1, w2, w3));
  check(!w0[17] && record_kind(w0) <= int'(KIND_MISS) && int'(w0[19:18]) == rank, $sformatf(
        "%s: the model's record %08h of job %0d has COARSE %0b and RANK %0d, the test needs the fine step and RANK %0d",
        what, w0, job, w0[17], w0[19:18], rank));
endtask

// the model's second peak of the best row lies within one bin of a code delay in samples
task expect_second(input int job, input int delay, input string what);
  int unsigned w0, w1, w2, w3, w4;
  int lag;
  int distance;
  void'(tb_job_record(job, w0, w1, w2, w3));
  w4 = tb_job_record_word4(job);
  lag = int'($floor(real'(delay) * 2048.0 / real'(SAMPLES_PER_MS) + 0.5)) % 2048;
  distance = (int'(w4[REC_SECOND_LAG_LSB+:REC_SECOND_LAG_W]) - lag + 2048) % 2048;
  if (distance > 1024) distance = 2048 - distance;
  check(record_kind(w0) <= int'(KIND_MISS) && w4[REC_SECOND_LSB+:REC_SECOND_W] != 0 && distance <= 1,
        $sformatf("%s: the model's record of job %0d has word 4 %08h (second peak lag %0d), the test needs lag %0d",
                  what, job, w4, w4[REC_SECOND_LAG_LSB+:REC_SECOND_LAG_W], lag));
endtask

// reset value, every value, and refused writes; the range check looks at bits [2:0] only
task check_candidates_register();
  int unsigned refused[7] = '{0, 5, 6, 7, 8, 32'hffff_fff8, 32'hffff_fffd};
  apb_expect(REG_CANDIDATES, CANDIDATES_RESET);
  for (int value = 1; value <= CANDIDATES_MAX; value++) begin
    apb_write(REG_CANDIDATES, value);
    apb_expect(REG_CANDIDATES, value);
  end
  apb_write(REG_CANDIDATES, 9);
  apb_expect(REG_CANDIDATES, 1);
  apb_write(REG_CANDIDATES, 12);
  apb_expect(REG_CANDIDATES, 4);
  apb_write(REG_CANDIDATES, 32'hffff_fffa);
  apb_expect(REG_CANDIDATES, 2);
  foreach (refused[i]) begin
    apb_write(REG_CANDIDATES, refused[i], 1'b1);
    apb_expect(REG_CANDIDATES, 2);
  end
  apb_write(REG_CANDIDATES, CANDIDATES_RESET);
  apb_expect(REG_CANDIDATES, CANDIDATES_RESET);
endtask

// the register on its own, then its value after a second core reset
task test_candidates_register();
  reset_all();
  first_access();
  check_reset_values();
  check_candidates_register();
  apb_write(REG_CANDIDATES, 1);
  core_reset(3);
  shadow_reset();
  first_access();
  check_reset_values();
  apb_expect(REG_ERROR_FLAGS, 0);
endtask

// jobs of the case's PRN in slot 0, whose third candidate is the signal
int candidate_rows = 9;

task push_candidates_job(output int job);
  push_job(0, tb_case_value("prn", 1), 0, candidate_rows, 1, 'h0800, job);
endtask

// the next job waits in the queue behind the one in the coarse step
task wait_queued(input string what);
  wait_status(32'h0000_3f00, 32'h0000_0100, 64'd200_000, what);
endtask

// CANDIDATES is sampled when a job starts: written during the coarse step of job A while job B waits in
// the queue, it applies to B and not to A; written after a start or refused it does not apply; each
// job's RANK tells the values apart
task test_candidates_config();
  int jobs[4];
  reset_all();
  first_access();
  setup_steps();
  set_port_enable(1'b1);
  capture(2, CAPTURE_BACKDOOR);

  push_candidates_job(jobs[0]);
  expect_rank(jobs[0], 2, "CANDIDATES at reset");
  wait_queue_empty();

  cfg_candidates = 1;
  push_candidates_job(jobs[1]);
  expect_rank(jobs[1], 0, "CANDIDATES 1 written while the job is queued");
  wait_queued("second job queued behind the first");
  apb_write(REG_CANDIDATES, 1);
  wait_queue_empty();

  write_config(REG_CANDIDATES, 2);
  push_candidates_job(jobs[2]);
  expect_rank(jobs[2], 1, "CANDIDATES 2, then 3 written after the start");
  wait_queue_empty();
  apb_write(REG_CANDIDATES, 3);
  write_config(REG_CANDIDATES, 2);

  push_candidates_job(jobs[3]);
  expect_rank(jobs[3], 1, "CANDIDATES 2 with refused writes while the job is queued");
  wait_queued("fourth job queued behind the third");
  apb_write(REG_CANDIDATES, 0, 1'b1);
  apb_write(REG_CANDIDATES, 5, 1'b1);
  apb_expect(REG_CANDIDATES, 2);

  drain_records(4, 3_000_000);
  expect_idle(1_000_000);
endtask

// aborts between two candidates of a job, timed from the fine bank's command and result handshakes
task test_abort_candidates();
  int job;
  int base;
  longint handshake;
  string what;
  int results[8] = '{0, 0, 0, 1, 0, 2, 0, 3};
  int commands[8] = '{2, 2, 2, 0, 3, 0, 4, 0};
  int delays[8] = '{0, 1, 150, 0, 1, 0, 0, 0};
  reset_all();
  first_access();
  setup_steps();
  set_port_enable(1'b1);
  apb_write(REG_IRQ_ENABLE, 32'h7f);
  capture(2, CAPTURE_BACKDOOR);

  foreach (delays[point]) begin
    clear_sticky();
    push_candidates_job(job);
    expect_rank(job, 2, "job to abort");
    handshake = vif.cycle;
    if (commands[point] > 0) begin
      what = $sformatf("%0d cycles after candidate %0d was accepted", delays[point], commands[point] - 1);
      base = tb_pkg::fine_commands;
      while (tb_pkg::fine_commands < base + commands[point] && vif.cycle - handshake < 1_000_000)
        @(negedge vif.clk);
      check(tb_pkg::fine_commands >= base + commands[point], $sformatf(
            "%0d of %0d fine commands of the job after %0d cycles", tb_pkg::fine_commands - base,
            commands[point], vif.cycle - handshake));
    end else begin
      what = $sformatf("%0d cycles after the result of candidate %0d was taken", delays[point], results[point] - 1);
      base = tb_pkg::fine_results;
      while (tb_pkg::fine_results < base + results[point] && vif.cycle - handshake < 1_000_000)
        @(negedge vif.clk);
      check(tb_pkg::fine_results >= base + results[point], $sformatf(
            "%0d of %0d fine results of the job after %0d cycles", tb_pkg::fine_results - base, results[point],
            vif.cycle - handshake));
    end
    handshake = vif.cycle;
    clocks(delays[point]);
    abort_now();
    $display("tb: abort %0d cycles after the handshake, %s", vif.cycle - handshake, what);
    abort_wait_done(8192 + 4 + 64, what);
    drain_aborted(1, 100_000, what);
    expect_idle(100_000);
    abort_pin_low();
    rearm();
  end

  // the next job runs all its candidates
  clear_sticky();
  push_candidates_job(job);
  expect_rank(job, 2, "job after the aborts");
  drain_records(1, 1_500_000);
  expect_idle(500_000);
endtask

// one detection trial of the model's trial run, through the design
task test_trial();
  int index;
  int prn;
  int job;
  int m;
  int rows;
  int unsigned w[5];
  int unsigned e[4];
  int unsigned t[4];
  logic [31:0] level;
  real delay;
  real doppler;
  real distance;
  real code_error;
  real doppler_error;
  string verdict;
  if (!$value$plusargs("trial=%d", index)) begin
    fail("the trial test needs +trial=N");
    return;
  end
  m = tb_case_value("trial_m", 4);
  rows = tb_case_value("trial_rows", 21);
  prn = tb_trial_select(index, longint'(tb_case_value("trial_seed", 1000)), m);
  reset_all();
  first_access();
  set_port_enable(1'b1);
  load_slot(prn - 1, prn);
  capture(m, CAPTURE_BACKDOOR);
  push_job(prn - 1, prn, 0, rows, m, 0, job);

  // the job's model record is the trial run's record but for SEQ, so the registers hold the model's defaults
  void'(tb_job_record(job, e[0], e[1], e[2], e[3]));
  void'(tb_trial_record(rows, m, t[0], t[1], t[2], t[3]));
  check(e[0][23:0] == t[0][23:0] && e[1] == t[1] && e[2] == t[2] && e[3] == t[3], $sformatf(
        "trial %0d: the job's model record %08h %08h %08h %08h differs from the trial run's %08h %08h %08h %08h",
        index, e[0], e[1], e[2], e[3], t[0], t[1], t[2], t[3]));

  do begin
    clocks(500);
    apb_read(REG_RESULT_LEVEL, level);
  end while (level == 0 && vif.cycle < 3_000_000);
  read_record(w[0], w[1], w[2], w[3], w[4]);
  check_record(w[0], w[1], w[2], w[3], w[4], 1'b0);
  expect_idle(500_000);

  // detection as the trial run counts it: a hit within 3 samples and 250 Hz of the truth
  tb_trial_truth(delay, doppler);
  distance = real'(w[1][13:0]) - delay;
  distance = distance - real'(SAMPLES_PER_MS) * $floor(distance / real'(SAMPLES_PER_MS));
  code_error = $ceil((distance < real'(SAMPLES_PER_MS) - distance ? distance : real'(SAMPLES_PER_MS) - distance) -
                     1e-9);
  doppler_error = real'($signed(w[1][31:16])) * 250.0 - doppler;
  if (doppler_error < 0.0) doppler_error = -doppler_error;
  verdict = record_kind(w[0]) == int'(KIND_HIT) && code_error <= 3.0 && doppler_error <= 250.0 ? "detected" : "missed";
  $display("tb: trial %0d prn %0d delay %.2f doppler %.1f: record %08h %08h %08h %08h, kind %0d rank %0d, code phase off %0d, doppler off %0.0f Hz, %s",
           index, prn, delay, doppler, w[0], w[1], w[2], w[3], record_kind(w[0]), w[0][19:18], int'(code_error),
           doppler_error, verdict);
endtask

task run_candidates_test(input string name);
  string how;
  if ($value$plusargs("abort=%s", how)) abort_by_pin = how == "pin";
  case (name)
    "candidates_register": test_candidates_register();
    "candidates_config": test_candidates_config();
    "abort_candidates": test_abort_candidates();
    "trial": test_trial();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
