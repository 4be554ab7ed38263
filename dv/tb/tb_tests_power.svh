// idle windows after reset, after a capture without a job, and after an abort
task test_power_idle();
  int job;
  longint waited;
  if (tb_measure_pkg::units == 0) begin
    fail("the measurement monitor is not bound into the design");
    return;
  end
  reset_all();
  first_access();
  wait_status(32'h2, 32'h2, 4000, "CAPTURE_IDLE after reset");
  idle_window("after reset");
  for (int i = 0; i < tb_case_steps(); i++) run_step(i);
  check(case_jobs.size() == 0, "the idle case must not queue a job");
  check(captures > 0, "the idle case must capture");
  if (capture_open_len > 0) begin
    capture_finish(capture_open_len, CAPTURE_FRONT_END);
    capture_open_len = 0;
  end
  idle_window("after a capture");

  // abort with the capture running and a job waiting for its bank
  capture_start(1, CAPTURE_FAST);
  push_job(0, tb_case_value("prn", 1), 0, 21, 1, 'h0200, job);
  clocks(rnd_range(2000, 6000));
  apb_write(REG_CTRL, {29'd0, port_enable, 2'b10});
  disarm();
  wait_irq(32'h20, 8192 + 64, "ABORT_DONE", waited);
  drain_records(1, 100_000, 1'b1);
  expect_idle(100_000);
  wait_status(32'h3, 32'h2, 2000, "capture not idle after the abort");
  fe_disarm();
  capture_open_len = 0;
  rearm();
  idle_window("after an abort");
endtask

// enable cycles of each gated unit against its data-valid cycles from the data ports; with +force
// every clock is forced on by POWER_FORCE, and every unit must then be seen above the limit
task test_power_job();
  bit forced;
  int len;
  longint enabled;
  longint valid;
  longint gated;
  real ratio;
  if (tb_measure_pkg::units == 0 || tb_power_pkg::fifo_monitors != 1) begin
    fail($sformatf("measurement monitor bound %0d units, crossing FIFO monitors %0d",
                   tb_measure_pkg::units, tb_power_pkg::fifo_monitors));
    return;
  end
  forced = $test$plusargs("force");
  reset_all();
  first_access();
  set_port_enable(1'b1);
  if (forced) apb_write(REG_POWER_FORCE, 32'h7f);
  tb_measure_pkg::clear_events();
  tb_power_pkg::clear_window();
  tb_power_pkg::window = 1'b1;
  len = 0;
  for (int i = 0; i < tb_case_steps(); i++) begin
    run_step(i);
    if (captures > 0 && len == 0) len = capture_len;
  end
  drain_all();
  clocks(1000);
  tb_power_pkg::window = 1'b0;
  void'(jobs_measured());
  foreach (case_jobs[i]) expect_fine_step(case_jobs[i]);
  check(captures == 1, $sformatf("the power case makes %0d captures, one expected", captures));

  // front-end half: every edge from the first captured sample to the last crossing write
  check(tb_power_pkg::fe_window_writes == longint'(len) * FIFO_WORDS_PER_MS, $sformatf(
        "%0d crossing writes for a %0d ms capture", tb_power_pkg::fe_window_writes, len));
  tb_power_pkg::valid[1] = tb_power_pkg::fe_last_write - capture_first_edge + 1;
  $display("tb: measure job power on %s: first sample at front-end edge %0d, first crossing write at %0d, last at %0d",
           build, capture_first_edge, tb_power_pkg::fe_first_write, tb_power_pkg::fe_last_write);
  $display("tb: measure job power on %s: transform latency %0d to %0d cycles, FFT_LATENCY %0d",
           build, tb_power_pkg::latency_low, tb_power_pkg::latency_high, FFT_LATENCY);
  check(tb_power_pkg::latency_low == FFT_LATENCY && tb_power_pkg::latency_high == FFT_LATENCY,
        $sformatf("transform latency %0d to %0d cycles, FFT_LATENCY is %0d",
                  tb_power_pkg::latency_low, tb_power_pkg::latency_high, FFT_LATENCY));

  $display("tb: measure job power on %s: %0d cycles from the first case step to idle", build,
           tb_power_pkg::window_cycles);
  for (int unit = 0; unit < tb_measure_pkg::units; unit++) begin
    enabled = tb_power_pkg::enabled[unit];
    valid = tb_power_pkg::valid[unit];
    gated = tb_power_pkg::valid_gated[unit];
    ratio = valid == 0 ? 0.0 : 100.0 * real'(enabled) / real'(valid);
    $display("tb: measure job power on %s: %s enable %0d, data-valid %0d, %.1f%%, limit %0d%%%s",
             build, tb_measure_pkg::unit_names[unit], enabled, valid, ratio, ENABLE_PERCENT,
             gated == 0 ? "" : $sformatf(", %0d data-valid cycles with the gate closed", gated));
    check(valid > 0, $sformatf(
          "%s: no data-valid cycle in the job window", tb_measure_pkg::unit_names[unit]));
    if (forced)
      check(enabled * 100 > valid * ENABLE_PERCENT, $sformatf(
            "%s: clock forced on, yet enable %0d is within %0d%% of %0d data-valid cycles",
            tb_measure_pkg::unit_names[unit], enabled, ENABLE_PERCENT, valid));
    else
      check(enabled * 100 <= valid * ENABLE_PERCENT, $sformatf(
            "%s: clock enable high in %0d cycles, %0d data-valid cycles, %.1f%%, above %0d%%",
            tb_measure_pkg::unit_names[unit],
            enabled,
            valid,
            ratio,
            ENABLE_PERCENT
            ));
  end
  // the front-end half sees the cleared force bit through its synchronizer
  if (forced) begin
    apb_write(REG_POWER_FORCE, 0);
    clocks(1000);
  end
  idle_window("after the job");
endtask
