// control jobs: a hit on PRN 6, a screen miss on the absent PRN 20
int control_prn = 6;

task push_hit(input int rows, input int m, output int job);
  push_job(0, control_prn, 6, rows, m, 'h0800, job);
endtask

// QUEUE_LEVEL below 32
task wait_queue_space();
  wait_status(32'h0000_2000, 32'h0, 64'd2_000_000, "no queue space");
endtask

task push_screened(input int center, output int job);
  push_job(2, 20, center, 1, 1, 'hffff, job);
endtask

function int model_kind(int job);
  int unsigned w0, w1, w2, w3;
  void'(tb_job_record(job, w0, w1, w2, w3));
  return record_kind(w0);
endfunction

function int model_seq(int job);
  int unsigned w0;
  void'(tb_job_record_fields(job, w0));
  return int'(w0[31:24]);
endfunction

task expect_model_kind(input int job, input int kind, input string what);
  check(model_kind(job) == kind, $sformatf(
        "%s: the model gives job %0d kind %0d, the test needs kind %0d", what, job, model_kind(job),
        kind));
endtask

task clear_sticky();
  apb_write(REG_ERROR_FLAGS, 32'hffff_ffff);
  apb_write(REG_SAT_FLAGS, 32'hffff_ffff);
  apb_write(REG_IRQ_STATUS, 32'hffff_ffff);
endtask

task wait_level(input int level, input longint limit, input string what);
  logic [31:0] data;
  longint start;
  start = vif.cycle;
  forever begin
    apb_read(REG_RESULT_LEVEL, data);
    if (data == level) break;
    if (vif.cycle - start > limit) begin
      fail($sformatf("%s: RESULT_LEVEL %0d after %0d cycles, %0d expected", what, data,
                     vif.cycle - start, level));
      break;
    end
    clocks(200);
  end
endtask

task wait_offer(input longint limit, input string what);
  longint start;
  start = vif.cycle;
  while (vif.res_valid !== 1'b1 && vif.cycle - start < limit) @(posedge vif.clk);
  check(vif.res_valid === 1'b1, $sformatf("%s: no hit offered after %0d cycles", what, limit));
endtask

// offered hit, watched every cycle
bit offer_watch = 1'b0;
int offer_seq = 0;
int offer_lost = 0;

task watch_offer();
  while (offer_watch) begin
    @(negedge vif.clk);
    if (offer_watch && (vif.res_valid !== 1'b1 || vif.res_seq != 8'(offer_seq))) begin
      if (offer_lost == 0)
        fail($sformatf("the hit of seq %0d left the result port untaken: valid %b seq %0d (t=%0t)",
                       offer_seq, vif.res_valid, vif.res_seq, $time));
      offer_lost++;
    end
  end
endtask

task offer_hold(input int seq);
  offer_seq = seq;
  offer_lost = 0;
  offer_watch = 1'b1;
  fork
    watch_offer();
  join_none
endtask

task offer_release();
  offer_watch = 1'b0;
  @(negedge vif.clk);
  check(offer_lost == 0, $sformatf("offered hit lost in %0d cycles", offer_lost));
endtask

// offered hit taken
task wait_port_taken(input longint limit);
  longint start;
  int taken;
  start = vif.cycle;
  taken = hits_checked;
  while (hits_checked == taken && vif.cycle - start < limit) @(posedge vif.clk);
  check(hits_checked > taken, $sformatf("the offered hit was not taken in %0d cycles", limit));
endtask

// aborts, by pin with +abort=pin
bit abort_by_pin = 1'b0;
longint abort_cycle = 0;

task abort_now();
  if (abort_by_pin) begin
    @(posedge vif.clk);
    vif.abort <= 1'b1;
    @(posedge vif.clk);
  end else apb_write(REG_CTRL, {29'd0, port_enable, 2'b10});
  abort_cycle = vif.cycle;
  disarm();
endtask

task abort_pin_low();
  if (abort_by_pin) begin
    @(posedge vif.clk);
    vif.abort <= 1'b0;
  end
endtask

// abort completion
task abort_wait_done(input longint limit, input string what);
  logic [31:0] irq_status;
  logic [31:0] status;
  forever begin
    apb_read(REG_IRQ_STATUS, irq_status);
    if (irq_status[5]) break;
    if (vif.cycle - abort_cycle > limit) begin
      fail($sformatf("%s: no ABORT_DONE %0d cycles after the abort", what,
                     vif.cycle - abort_cycle));
      break;
    end
  end
  apb_read(REG_STATUS, status);
  check(!status[3], $sformatf("%s: STATUS 0x%08h with ABORT_DONE set", what, status));
  $display("tb: %s: abort done %0d cycles after the request", what, vif.cycle - abort_cycle);
endtask

// refusals during an abort
task abort_stage();
  apb_write(REG_JOB_CODE, {16'd0, 8'(control_prn), 2'b00, 6'd0});
  apb_write(REG_JOB_SEARCH, {11'd0, 5'd1, 3'd0, 5'd1, 8'd6});
  apb_write(REG_JOB_THRESHOLD, 32'h0800);
  apb_write(REG_ERROR_FLAGS, 32'h9);
endtask

task abort_refusals(input string what, input bit with_start);
  logic [31:0] status;
  apb_write(REG_JOB_PUSH, rnd(), 1'b1);
  expect_flags(REG_ERROR_FLAGS, 32'h8, {what, ": push during an abort"});
  apb_write(REG_ERROR_FLAGS, 32'h8);
  if (!with_start) return;
  read_status(status);
  check(status[3], $sformatf("%s: STATUS 0x%08h after the abort", what, status));
  apb_write(REG_CTRL, {29'd0, port_enable, 2'b01});
  expect_flags(REG_ERROR_FLAGS, 32'h1, {what, ": capture start during an abort"});
  apb_write(REG_ERROR_FLAGS, 32'h1);
  read_status(status);
  check(!status[0], $sformatf("%s: STATUS 0x%08h, a capture started during the abort", what,
                              status));
endtask

// every outstanding record, counting aborted ones
task drain_aborted(input int expected, input longint limit, input string what);
  int aborted_before;
  int count;
  aborted_before = records_aborted;
  count = record_queue.size();
  drain_records(count, limit, 1'b1);
  if (expected >= 0)
    check(records_aborted - aborted_before == expected, $sformatf(
          "%s: %0d of %0d records aborted, %0d expected", what, records_aborted - aborted_before,
          count, expected));
endtask

task run_control_test(input string name);
  string how;
  if ($value$plusargs("abort=%s", how)) abort_by_pin = how == "pin";
  case (name)
    "dr07_port": test_dr07_port();
    "result_full": test_result_full();
    "config_change": test_config_change();
    "abort_transform": test_abort_transform();
    "capture_error": test_capture_error();
    "errors": test_errors();
    "irq": test_irq();
    "reset_first_cycle": test_reset_first_cycle();
    "hit_bar": test_hit_bar();
    default: run_corner_test(name);
  endcase
endtask

// result port stalled with a hit on offer
task test_dr07_port();
  int first, second, third, later;
  logic [31:0] status;
  reset_all();
  first_access();
  setup_steps();
  capture(2, CAPTURE_BACKDOOR);
  set_port_enable(1'b1);
  vif.ready_percent = 0;

  // hit on offer, record in the FIFO
  push_hit(3, 1, first);
  expect_model_kind(first, int'(KIND_HIT), "first job");
  wait_offer(400_000, "first hit");
  offer_hold(model_seq(first));
  drain_records(1, 100_000);
  check(port_queue.size() == 1, "the offered hit was taken with m_res_ready low");

  // port disabled, later hits to the FIFO only
  set_port_enable(1'b0);
  push_hit(1, 2, second);
  push_job(1, 13, -9, 3, 1, 'h0800, third);
  push_screened(4, later);
  expect_model_kind(second, int'(KIND_HIT), "second job");
  drain_records(3, 600_000);
  expect_idle_quiet(200_000);
  apb_expect(REG_RESULT_LEVEL, 0);
  offer_release();

  // hit taken, nothing else offered
  vif.ready_percent = 100;
  wait_port_taken(1000);
  clocks(20);
  check(vif.res_valid === 1'b0, $sformatf("m_res_valid %b after the only offered hit was taken",
                                          vif.res_valid));
  expect_idle(100_000);
  vif.ready_percent = 0;

  // abort with a hit on offer
  set_port_enable(1'b1);
  push_hit(1, 1, first);
  wait_offer(400_000, "hit before the abort");
  offer_hold(model_seq(first));
  push_hit(21, 2, second);
  push_hit(9, 1, third);
  clocks(rnd_range(20_000, 40_000));
  abort_stage();
  abort_now();
  abort_refusals("abort with a hit on offer", 1'b1);

  // retirement waits for the enabled port
  clocks(12_000);
  read_status(status);
  check(status[3], $sformatf(
        "STATUS 0x%08h: the abort ended while its records waited for the stalled port", status));
  apb_expect(REG_RESULT_LEVEL, 1);

  // port disabled, aborted records retire
  set_port_enable(1'b0);
  abort_cycle = vif.cycle;
  abort_wait_done(8192 + 4 * 2 + 64, "abort after the port is disabled");
  drain_aborted(2, 100_000, "abort with a hit on offer");
  expect_idle_quiet(100_000);
  offer_release();
  rearm();
  vif.ready_percent = 100;
  wait_port_taken(1000);
  expect_idle(100_000);
  abort_pin_low();

  // next hit
  clear_sticky();
  set_port_enable(1'b1);
  vif.ready_percent = 50;
  push_hit(5, 1, first);
  drain_records(1, 600_000);
  expect_idle(200_000);
  apb_expect(REG_ERROR_FLAGS, 0);
endtask

// full result FIFO
task test_result_full();
  int job;
  int count;
  logic [31:0] status;
  logic [31:0] data;
  reset_all();
  first_access();
  setup_steps();
  capture(1, CAPTURE_BACKDOOR);
  set_port_enable(1'b1);
  vif.ready_percent = 60;

  // every fourth job runs the fine step
  count = 0;
  for (int i = 0; i < 32; i++) begin
    if (i % 4 == 3) push_hit(1, 1, job);
    else push_screened(i - 16, job);
    count++;
  end
  wait_level(32, 1_500_000, "32 jobs");
  apb_write(REG_IRQ_STATUS, 32'h7f);
  for (int i = 0; i < 6; i++) begin
    if (i % 2 == 0) push_hit(1, 1, job);
    else push_screened(40 + i, job);
    count++;
  end
  clocks(rnd_range(40_000, 60_000));
  apb_expect(REG_RESULT_LEVEL, 32);
  read_status(status);
  check(status[2], $sformatf("STATUS 0x%08h with records waiting for FIFO space", status));
  apb_read(REG_IRQ_STATUS, data);
  check(!data[1], $sformatf("IRQ_STATUS 0x%02h: IDLE with records waiting", data));

  drain_records(count, 2_000_000);
  expect_idle(200_000);

  // empty FIFO
  for (int word = 0; word < RESULT_WORDS; word++)
    apb_expect(REG_RESULT_WORD0 + 14'(4 * word), 0, 32'hffff_ffff, 1'b1);
  expect_flags(REG_ERROR_FLAGS, 32'h10, "read of an empty FIFO");
  apb_write(REG_ERROR_FLAGS, 32'h10);
  apb_expect(REG_ERROR_FLAGS, 0);
  apb_write(REG_RESULT_POP, rnd(), 1'b1);
  expect_flags(REG_ERROR_FLAGS, 32'h10, "pop of an empty FIFO");
  apb_expect(REG_RESULT_LEVEL, 0);
  apb_write(REG_ERROR_FLAGS, 32'h10);
  apb_expect(REG_ERROR_FLAGS, 0);

  // FIFO after the errors
  push_hit(1, 1, job);
  drain_records(1, 300_000);
  expect_idle(100_000);
endtask

// configuration change between jobs; each job must start while the last inverse frames of the
// one before are in the transform
longint frame_first_out[int];
longint frame_last_out[int];
bit frame_watch = 1'b0;

task watch_frames();
  while (frame_watch) begin
    @(negedge vif.clk);
    if (frame_state[0].in_frame) begin
      if (!frame_first_out.exists(frame_state[0].job))
        frame_first_out[frame_state[0].job] = vif.cycle;
      frame_last_out[frame_state[0].job] = vif.cycle;
    end
  end
endtask

task test_config_change();
  frame_watch = 1'b1;
  fork
    watch_frames();
  join_none
  test_case();
  frame_watch = 1'b0;
  check(case_jobs.size() >= 2, "config_change needs two jobs in its case");
  for (int i = 1; i < case_jobs.size(); i++) begin
    if (frame_first_out.exists(case_jobs[i]) && frame_last_out.exists(case_jobs[i-1]))
      check(frame_first_out[case_jobs[i]] - frame_last_out[case_jobs[i-1]] <= 64, $sformatf(
            "job %0d: first transform output %0d cycles after the last of job %0d", case_jobs[i],
            frame_first_out[case_jobs[i]] - frame_last_out[case_jobs[i-1]], case_jobs[i-1]));
    else fail($sformatf("no transform output seen for job %0d or %0d", case_jobs[i-1],
                        case_jobs[i]));
  end
endtask

// abort with a transform frame in flight
task abort_in_flight(input int frames, input string what);
  int job;
  int start_frames;
  longint start;
  push_hit(21, 2, job);
  push_job(1, 13, -9, 9, 1, 'h0800, job);
  push_screened(3, job);
  abort_stage();
  start_frames = frames_checked;
  start = vif.cycle;
  while (frames_checked - start_frames < frames && vif.cycle - start < 1_000_000)
    @(posedge vif.clk);
  clocks(rnd_range(0, 1500));
  while (!frame_state[0].in_frame && vif.cycle - start < 1_000_000) @(posedge vif.clk);
  check(frame_state[0].in_frame, $sformatf("%s: no transform frame in flight", what));
  abort_now();
  abort_refusals(what, 1'b0);
  abort_wait_done(8192 + 4 * 3 + 64, what);
  drain_aborted(3, 100_000, what);
  expect_idle(100_000);
  abort_pin_low();
  rearm();
  clear_sticky();
endtask

task test_abort_transform();
  int job;
  logic [31:0] status;
  logic [31:0] filled;
  longint count;
  int bad;
  reset_all();
  first_access();
  setup_steps();
  if (abort_by_pin) $display("tb: aborts by the pin");
  else $display("tb: aborts by CTRL.ABORT");
  capture(2, CAPTURE_BACKDOOR);
  set_port_enable(1'b1);
  apb_write(REG_IRQ_ENABLE, 32'h7f);

  // code, forward and inverse frames
  abort_in_flight(0, "abort in the first frame");
  abort_in_flight(2, "abort in the forward frames");
  abort_in_flight(rnd_range(6, 16), "abort in the inverse frames");
  push_hit(9, 2, job);
  drain_records(1, 600_000);
  expect_idle(100_000);

  // FIFO full, hit on offer, three jobs behind
  clear_sticky();
  vif.ready_percent = 0;
  for (int i = 0; i < 31; i++) begin
    wait_queue_space();
    push_screened(i - 15, job);
  end
  wait_queue_space();
  push_hit(3, 1, job);
  expect_model_kind(job, int'(KIND_HIT), "hit that fills the FIFO");
  wait_queue_space();
  push_hit(9, 1, job);
  wait_queue_space();
  push_screened(20, job);
  wait_queue_space();
  push_job(1, 13, -9, 3, 1, 'h0800, job);
  wait_level(32, 1_500_000, "FIFO filled before the abort");
  wait_offer(100_000, "hit in the full FIFO");
  clocks(rnd_range(5000, 20_000));
  abort_stage();
  abort_now();
  abort_refusals("abort with the FIFO full", 1'b1);
  clocks(12_000);
  read_status(status);
  check(status[3], $sformatf("STATUS 0x%08h: the abort ended with the FIFO full", status));
  apb_expect(REG_IRQ_STATUS, 0, 32'h20);
  apb_expect(REG_RESULT_LEVEL, 32);

  // committed records, port still stalled
  drain_records(32, 100_000);
  clocks(12_000);
  read_status(status);
  check(status[3], $sformatf("STATUS 0x%08h: the abort ended with the port stalled", status));
  apb_expect(REG_RESULT_LEVEL, 0);
  vif.ready_percent = 100;
  wait_port_taken(1000);
  abort_cycle = vif.cycle;
  abort_wait_done(8192 + 4 * 3 + 64, "abort with the FIFO full");
  drain_aborted(3, 100_000, "abort with the FIFO full");
  expect_idle(100_000);
  abort_pin_low();
  rearm();
  clear_sticky();
  vif.ready_percent = 70;

  // abort during a capture
  capture_start(4, CAPTURE_FAST);
  capture_track(4, CAPTURE_FAST);
  push_hit(1, 1, job);
  push_hit(5, 3, job);
  wait_status(32'h0002_0000, 32'h0002_0000, 400_000, "bank 1 never filled");
  clocks(rnd_range(100, 20_000));
  abort_stage();
  abort_now();
  abort_refusals("abort during a capture", 1'b0);
  abort_wait_done(8192 + 4 * 2 + 64, "abort during a capture");
  drain_aborted(1, 100_000, "abort during a capture");
  expect_idle(100_000);
  wait_status(32'h3, 32'h2, 2000, "capture not idle after the abort");
  read_status(status);
  filled = status[31:16];
  check(filled == 32'h3, $sformatf("FILLED 0x%04h after an abort while bank 2 filled", filled));
  read_start_count(count);
  check(count == start_count, $sformatf("START_COUNT %0d after the abort, %0d before", count,
                                        start_count));
  apb_expect(REG_IRQ_STATUS, 0, 32'h04);
  fe_disarm();
  probe_capture();
  bad = tb_capture_compare(stream_offset, $countones(filled));
  check(bad == 0, $sformatf("%0d words of the banks filled before the abort differ", bad));
  capture_open_len = 0;
  abort_pin_low();
  rearm();

  // capture and job after the aborts
  clear_sticky();
  capture(1, CAPTURE_FAST);
  push_hit(5, 1, job);
  drain_records(1, 600_000);
  expect_idle(100_000);
  apb_expect(REG_ERROR_FLAGS, 0);
endtask

// capture stopped early
task test_capture_error();
  int job;
  int filled_banks;
  logic [31:0] status;
  logic [31:0] data;
  int bad;
  reset_all();
  first_access();
  setup_steps();
  set_port_enable(1'b1);

  capture_start(4, CAPTURE_FAST);
  capture_track(4, CAPTURE_FAST);
  wait_status(32'h0002_0000, 32'h0002_0000, 400_000, "bank 1 never filled");
  abort_now();
  abort_wait_done(8192 + 64, "abort of the capture");
  abort_pin_low();
  rearm();
  wait_status(32'h3, 32'h2, 2000, "capture not idle after the abort");
  read_status(status);
  filled_banks = $countones(status[31:16]);
  check(status[31:16] == 16'((1 << filled_banks) - 1) && filled_banks >= 2 && filled_banks < 4,
        $sformatf("FILLED 0x%04h after the capture was stopped", status[31:16]));
  fe_disarm();
  probe_capture();
  bad = tb_capture_compare(stream_offset, filled_banks);
  check(bad == 0, $sformatf("%0d words of the filled banks differ from the stream", bad));
  capture_open_len = 0;
  apb_read(REG_IRQ_STATUS, data);
  check(data == 32'h20, $sformatf("IRQ_STATUS 0x%02h after a stopped capture, 0x20 expected",
                                  data));
  clear_sticky();

  // jobs on missing and filled banks
  push_job(0, control_prn, 6, 3, 4, 'h0800, job, 1'b0);
  push_hit(3, 1, job);
  push_job(1, 13, -9, 5, 3, 'h0800, job, filled_banks >= 3);
  push_job(1, 13, -9, 5, 2, 'h0800, job);
  push_job(2, 20, 0, 1, 4, 'h0800, job, 1'b0);
  push_job(2, 20, 0, 1, 4, 'h0800, job, 1'b0);
  push_screened(0, job);
  drain_records(7, 1_500_000);
  expect_idle(100_000);
  apb_read(REG_ERROR_FLAGS, data);
  check(data == 32'h20, $sformatf("ERROR_FLAGS 0x%02h after capture errors, 0x20 expected", data));
  apb_read(REG_IRQ_STATUS, data);
  check(data[4] && data[0] && data[1], $sformatf(
        "IRQ_STATUS 0x%02h after capture errors, ERROR, RESULT and IDLE expected", data));
  push_refused(0, control_prn, 0, 1, 5, 0, "M above the capture length");

  // flag set again after W1C
  clear_sticky();
  push_job(0, control_prn, 6, 1, 4, 'h0800, job, 1'b0);
  push_hit(1, 2, job);
  drain_records(2, 600_000);
  expect_idle(100_000);
  apb_expect(REG_ERROR_FLAGS, 32'h20);

  // full capture
  clear_sticky();
  capture(4, CAPTURE_BACKDOOR);
  push_hit(3, 4, job);
  drain_records(1, 600_000);
  expect_idle(100_000);
  apb_expect(REG_ERROR_FLAGS, 0);
endtask

// software errors
task test_errors();
  int job;
  int first;
  int seq;
  int sat_expected;
  int writes;
  logic [31:0] status;
  logic [31:0] level;
  logic [31:0] flags;
  logic [31:0] irq_status;
  longint count;
  int unsigned w0, w1, w2, w3, w4;
  logic [13:0] misaligned[$];
  logic [13:0] unmapped[$];
  logic [13:0] addr;
  longint start;
  reset_all();
  first_access();
  setup_steps();
  set_port_enable(1'b0);

  // start while a capture runs
  capture_start(2, CAPTURE_FAST);
  apb_write(REG_CTRL, {29'd0, port_enable, 2'b01});
  expect_flags(REG_ERROR_FLAGS, 32'h1, "start while a capture runs");
  apb_write(REG_ERROR_FLAGS, 32'h1);
  apb_write(REG_CAPTURE_LEN, 0, 1'b1);
  apb_write(REG_CAPTURE_LEN, banks + 1, 1'b1);
  apb_write(REG_CAPTURE_LEN, 32'h0000_001f, 1'b1);
  apb_expect(REG_CAPTURE_LEN, 2);
  capture_track(2, CAPTURE_FAST);
  apb_write(REG_CTRL, {29'd0, port_enable, 2'b01});
  expect_flags(REG_ERROR_FLAGS, 32'h1, "start while bank 1 fills");
  apb_write(REG_ERROR_FLAGS, 32'h1);
  capture_finish(2, CAPTURE_FAST);

  // start with jobs queued or in flight
  push_hit(21, 2, job);
  push_job(1, 13, -9, 9, 1, 'h0800, job);
  read_status(status);
  check(status[13:8] != 0, $sformatf("STATUS 0x%08h: no job queued for the start test", status));
  apb_write(REG_CTRL, {29'd0, port_enable, 2'b01});
  expect_flags(REG_ERROR_FLAGS, 32'h1, "start with a job queued");
  apb_write(REG_ERROR_FLAGS, 32'h1);
  wait_queue_empty();
  apb_write(REG_CTRL, {29'd0, port_enable, 2'b01});
  expect_flags(REG_ERROR_FLAGS, 32'h1, "start with a job in flight");
  apb_write(REG_ERROR_FLAGS, 32'h1);
  read_status(status);
  check(!status[0] && status[31:16] == 16'h3, $sformatf("STATUS 0x%08h after refused starts",
                                                        status));
  read_start_count(count);
  check(count == start_count, $sformatf("START_COUNT %0d after refused starts, %0d before", count,
                                        start_count));
  drain_records(2, 1_000_000);
  expect_idle(100_000);
  apb_expect(REG_ERROR_FLAGS, 0);

  // misaligned and unmapped addresses
  push_hit(1, 1, first);
  wait_level(1, 300_000, "record for the address tests");
  misaligned = '{
      REG_ID,
      REG_CTRL,
      REG_IRQ_STATUS,
      REG_IRQ_ENABLE,
      REG_CAPTURE_LEN,
      REG_IF_STEP,
      REG_SHIFTS,
      REG_CANDIDATES,
      REG_ERROR_FLAGS,
      REG_JOB_CODE,
      REG_JOB_PUSH,
      REG_RESULT_LEVEL,
      REG_RESULT_POP,
      REG_RESULT_WORD0,
      REG_RESULT_WORD4
  };
  unmapped = '{
      14'h048,
      14'h04c,
      14'h068,
      14'h06c,
      14'h084,
      14'h088,
      14'h0fc,
      14'h1000,
      14'h1ffc
  };
  if (code_slots < 64) unmapped.push_back(CODE_RAM_BASE + 14'(code_slots * CODE_SLOT_BYTES + 4));
  apb_write(REG_IRQ_ENABLE, 32'h0);
  apb_read(REG_IRQ_STATUS, irq_status);
  foreach (misaligned[i]) begin
    for (int offset = 1; offset < 4; offset++) begin
      addr = misaligned[i] + 14'(offset);
      apb_write(addr, misaligned[i] == REG_CAPTURE_LEN ? 32'h1 : 32'hffff_ffff, 1'b1);
      apb_expect(addr, 0, 32'hffff_ffff, 1'b1);
    end
  end
  clocks(100);
  read_status(status);
  check(status[0] == 1'b0 && status[3] == 1'b0 && status[13:8] == 0 && status[2] == 1'b0,
        $sformatf("STATUS 0x%08h after misaligned writes", status));
  apb_expect(REG_CTRL, 0);
  apb_expect(REG_IRQ_ENABLE, 0);
  apb_expect(REG_CAPTURE_LEN, 2);
  apb_expect(REG_IF_STEP, cfg_if_step);
  apb_expect(REG_SHIFTS, cfg_shifts);
  apb_expect(REG_CANDIDATES, cfg_candidates);
  apb_expect(REG_JOB_CODE, {16'd0, 8'(control_prn), 2'b00, 6'd0});
  apb_expect(REG_RESULT_LEVEL, 1);
  apb_expect(REG_IRQ_STATUS, irq_status);
  apb_expect(REG_ERROR_FLAGS, 0);
  foreach (unmapped[i]) begin
    apb_write(unmapped[i], 32'hffff_ffff, 1'b1);
    apb_expect(unmapped[i], 0, 32'hffff_ffff, 1'b1);
  end
  apb_expect(REG_RESULT_LEVEL, 1);

  // partial strobes
  apb_read(REG_IRQ_STATUS, irq_status);
  for (int strb = 0; strb < 15; strb++) begin
    apb_write_strobe(REG_JOB_PUSH, rnd(), 4'(strb), 1'b1);
    apb_write_strobe(REG_RESULT_POP, rnd(), 4'(strb), 1'b1);
    apb_write_strobe(REG_CTRL, 32'h3, 4'(strb), 1'b1);
    apb_write_strobe(REG_IRQ_STATUS, 32'hffff_ffff, 4'(strb), 1'b1);
    apb_write_strobe(REG_IRQ_ENABLE, 32'hffff_ffff, 4'(strb), 1'b1);
  end
  clocks(100);
  read_status(status);
  check(status[0] == 1'b0 && status[3] == 1'b0 && status[13:8] == 0 && status[2] == 1'b0,
        $sformatf("STATUS 0x%08h after writes with partial strobes", status));
  apb_expect(REG_RESULT_LEVEL, 1);
  apb_expect(REG_IRQ_STATUS, irq_status);
  apb_expect(REG_IRQ_ENABLE, 0);
  apb_expect(REG_ERROR_FLAGS, 0);
  read_record(w0, w1, w2, w3, w4);
  check_record(w0, w1, w2, w3, w4, 1'b0);
  apb_expect(REG_ERROR_FLAGS, 0);

  // SEQ after the ignored writes
  push_hit(1, 1, job);
  drain_records(1, 300_000);
  expect_idle(100_000);

  // ERROR_FLAGS W1C
  clear_sticky();
  capture_start(2, CAPTURE_FAST);
  capture_track(2, CAPTURE_FAST);
  push_job(1, 13, -9, 3, 2, 'h0800, job, 1'b0);
  fe_reset(2);
  fe_disarm();
  capture_open_len = 0;
  wait_status(32'h3, 32'h2, 200_000, "capture not idle after a front-end reset");
  drain_records(1, 100_000);
  expect_idle(100_000);
  push_refused(0, control_prn, 0, 0, 1, 0, "ROWS = 0");
  apb_write(REG_JOB_PUSH, 0, 1'b1);
  apb_write(REG_RESULT_POP, 0, 1'b1);
  push_hit(9, 1, job);
  apb_write(REG_CTRL, {29'd0, port_enable, 2'b01});
  drain_records(1, 600_000);
  expect_idle(100_000);
  apb_read(REG_ERROR_FLAGS, flags);
  check(flags == 32'h3d, $sformatf("ERROR_FLAGS 0x%08h, 0x3d expected", flags));
  apb_write(REG_ERROR_FLAGS, 32'h0);
  apb_write(REG_ERROR_FLAGS, 32'hffff_ffc2);
  apb_expect(REG_ERROR_FLAGS, 32'h3d);
  for (int bit_index = 0; bit_index < 6; bit_index++) begin
    apb_write(REG_ERROR_FLAGS, 32'(1 << bit_index));
    flags &= ~(32'(1 << bit_index));
    apb_expect(REG_ERROR_FLAGS, flags);
  end

  // SAT_FLAGS W1C
  write_config(REG_SCALE_INVERSE, 0);
  write_config(REG_SHIFTS, 0);
  capture(1, CAPTURE_BACKDOOR);
  push_hit(3, 1, job);
  sat_expected = tb_job_sat_flags(job);
  check($countones(sat_expected) >= 2, $sformatf(
        "model SAT_FLAGS 0x%02h, the test needs two bits", sat_expected));
  wait_queue_empty();
  write_config(REG_SCALE_INVERSE, 'h3f);
  write_config(REG_SHIFTS, 'h0707);
  drain_records(1, 300_000);
  expect_idle(100_000);
  apb_expect(REG_SAT_FLAGS, sat_expected);
  apb_write(REG_SAT_FLAGS, 32'h0);
  apb_write(REG_SAT_FLAGS, ~32'(sat_expected));
  apb_expect(REG_SAT_FLAGS, sat_expected);
  for (int bit_index = 0; bit_index < 6; bit_index++) begin
    apb_write(REG_SAT_FLAGS, 32'(1 << bit_index));
    sat_expected &= ~(1 << bit_index);
    apb_expect(REG_SAT_FLAGS, sat_expected);
  end

  // IRQ_STATUS W1C
  apb_read(REG_IRQ_STATUS, irq_status);
  check(irq_status == 32'h57, $sformatf("IRQ_STATUS 0x%02h, 0x57 expected", irq_status));
  apb_write(REG_IRQ_STATUS, 32'h0);
  apb_write(REG_IRQ_STATUS, 32'hffff_ffa8);
  apb_expect(REG_IRQ_STATUS, irq_status);
  for (int bit_index = 0; bit_index < 7; bit_index++) begin
    apb_write(REG_IRQ_STATUS, 32'(1 << bit_index));
    irq_status &= ~(32'(1 << bit_index));
    apb_expect(REG_IRQ_STATUS, irq_status);
  end

  // code RAM writes under a running job
  disarm();
  push_job(0, control_prn, 6, 21, 1, 'h0800, job);
  seq = model_seq(job);
  writes = 0;
  start = vif.cycle;
  do begin
    for (int word = 0; word < CODE_WORDS_PER_SLOT; word++) begin
      apb_write(CODE_RAM_BASE + 14'(word * 4), rnd());
      writes++;
    end
    apb_read(REG_RESULT_LEVEL, level);
  end while (level == 0 && vif.cycle - start < 1_000_000);
  check(level == 1, $sformatf("RESULT_LEVEL %0d after %0d code RAM writes under a job", level,
                              writes));
  $display("tb: %0d code RAM writes to the slot of the running job in %0d cycles", writes,
           vif.cycle - start);
  expect_idle_quiet(200_000);
  apb_expect(REG_RESULT_LEVEL, 1);
  read_record(w0, w1, w2, w3, w4);
  $display("tb: record of the job whose code was overwritten: %08h %08h %08h %08h %08h", w0, w1,
           w2, w3, w4);
  check(w0[31:24] == 8'(seq), $sformatf(
        "record %08h of the job whose code was overwritten, seq %0d expected", w0, seq));
  void'(record_queue.pop_front());
  apb_expect(REG_RESULT_LEVEL, 0);
  disarm();
  rearm();
  load_slot(0, control_prn);
  push_hit(5, 1, job);
  drain_records(1, 300_000);
  expect_idle(100_000);
  apb_expect(REG_ERROR_FLAGS, 0);
endtask

// BUSY clear while the monitors are disarmed
task expect_idle_quiet(input longint limit);
  wait_status(32'h0000_0004, 32'h0000_0000, limit, "BUSY never cleared");
endtask

// interrupt bits
task irq_bit(input int bit_index, input string what);
  logic [31:0] status;
  logic [31:0] mask;
  mask = 32'(1 << bit_index);
  apb_read(REG_IRQ_STATUS, status);
  check(status[bit_index], $sformatf("%s: IRQ_STATUS 0x%02h", what, status));
  apb_write(REG_IRQ_ENABLE, 0);
  check_irq();
  apb_write(REG_IRQ_ENABLE, mask);
  check_irq();
  check(vif.irq === 1'b1, $sformatf("%s: irq low with the bit enabled", what));
  apb_write(REG_IRQ_ENABLE, 32'h7f & ~mask);
  check_irq();
  apb_write(REG_IRQ_ENABLE, 32'h7f);
  apb_write(REG_IRQ_STATUS, 0);
  apb_expect(REG_IRQ_STATUS, mask, mask);
  apb_write(REG_IRQ_STATUS, mask);
  apb_read(REG_IRQ_STATUS, status);
  check(!status[bit_index], $sformatf("%s: IRQ_STATUS 0x%02h after W1C", what, status));
  check_irq();
  apb_write(REG_IRQ_ENABLE, 0);
endtask

task expect_irq_status(input logic [31:0] value, input string what);
  logic [31:0] status;
  apb_read(REG_IRQ_STATUS, status);
  check(status == value, $sformatf("%s: IRQ_STATUS 0x%02h, 0x%02h expected", what, status, value));
endtask

task test_irq();
  int job;
  int second;
  logic [31:0] status;
  logic [31:0] irq_status;
  logic [31:0] all_set;
  longint start;
  reset_all();
  first_access();
  setup_steps();
  set_port_enable(1'b0);
  expect_irq_status(0, "after reset");
  check_irq();

  // CAPTURE_DONE
  capture(1, CAPTURE_FAST);
  expect_irq_status(32'h04, "capture done");
  irq_bit(2, "CAPTURE_DONE");

  // RESULT and IDLE
  push_hit(3, 1, job);
  push_hit(9, 1, second);
  wait_level(1, 300_000, "first record");
  apb_read(REG_IRQ_STATUS, irq_status);
  read_status(status);
  check(status[2], $sformatf("STATUS 0x%08h: the second job had already retired", status));
  check(irq_status == 32'h01, $sformatf(
        "IRQ_STATUS 0x%02h with the first record in and the second job running", irq_status));
  irq_bit(0, "RESULT");
  drain_records(1, 100_000);
  expect_irq_status(0, "after the first record was popped");
  start = vif.cycle;
  do begin
    apb_read(REG_IRQ_STATUS, irq_status);
    read_status(status);
    check(!(irq_status[1] && status[2]), $sformatf(
          "IDLE set, then STATUS reads 0x%08h with nothing pushed since", status));
  end while (!irq_status[1] && vif.cycle - start < 400_000);
  check(irq_status[0] && irq_status[1], $sformatf("IRQ_STATUS 0x%02h after the last record",
                                                  irq_status));
  irq_bit(1, "IDLE");
  irq_bit(0, "RESULT of the last record");
  drain_records(1, 100_000);
  expect_idle(100_000);
  expect_irq_status(0, "after the records were popped");

  // ERROR
  push_refused(0, control_prn, 0, 22, 1, 0, "ROWS = 22");
  expect_irq_status(32'h10, "refused push");
  apb_write(REG_IRQ_STATUS, 32'h10);
  apb_write(REG_RESULT_POP, 0, 1'b1);
  expect_irq_status(32'h10, "pop of an empty FIFO");
  apb_write(REG_IRQ_STATUS, 32'h10);
  expect_irq_status(0, "W1C of ERROR with POP_EMPTY still set");
  apb_write(REG_ERROR_FLAGS, 32'h10);
  push_hit(21, 1, job);
  apb_write(REG_CTRL, {29'd0, port_enable, 2'b01});
  expect_flags(REG_ERROR_FLAGS, 32'h1, "start with a job in flight");
  expect_irq_status(32'h10, "refused start");
  irq_bit(4, "ERROR");
  apb_write(REG_ERROR_FLAGS, 32'h1);
  drain_records(1, 600_000);
  expect_idle(100_000);
  apb_write(REG_IRQ_STATUS, 32'h03);

  // ABORT_DONE
  abort_now();
  abort_wait_done(8192 + 64, "abort with nothing to do");
  abort_pin_low();
  rearm();
  expect_irq_status(32'h20, "abort with nothing to do");
  irq_bit(5, "ABORT_DONE");

  // SATURATION
  write_config(REG_SCALE_INVERSE, 0);
  write_config(REG_SHIFTS, 0);
  push_hit(3, 1, job);
  check(tb_job_sat_flags(job) != 0, "the model does not saturate the saturation job");
  wait_queue_empty();
  write_config(REG_SCALE_INVERSE, 'h3f);
  write_config(REG_SHIFTS, 'h0707);
  drain_records(1, 300_000);
  expect_idle(100_000);
  expect_irq_status(32'h43, "saturating job");
  irq_bit(6, "SATURATION");
  apb_write(REG_SAT_FLAGS, 32'h3f);
  apb_write(REG_IRQ_STATUS, 32'h7f);

  // all bits, every enable pattern
  capture(1, CAPTURE_FAST);
  apb_write(REG_RESULT_POP, 0, 1'b1);
  write_config(REG_SHIFTS, 0);
  write_config(REG_SCALE_INVERSE, 0);
  push_hit(1, 1, job);
  wait_queue_empty();
  write_config(REG_SCALE_INVERSE, 'h3f);
  write_config(REG_SHIFTS, 'h0707);
  drain_records(1, 300_000);
  expect_idle(100_000);
  abort_now();
  abort_wait_done(8192 + 64, "abort after the saturating job");
  abort_pin_low();
  rearm();
  all_set = 32'h77;
  expect_irq_status(all_set, "every event");
  for (int enable = 0; enable < 128; enable++) begin
    apb_write(REG_IRQ_ENABLE, enable);
    @(negedge vif.clk);
    check(vif.irq === |(all_set & 32'(enable)), $sformatf(
          "irq %b with IRQ_STATUS 0x%02h and IRQ_ENABLE 0x%02h", vif.irq, all_set, enable));
  end
  apb_write(REG_IRQ_ENABLE, 32'h7f);
  for (int bit_index = 0; bit_index < 7; bit_index++) begin
    apb_write(REG_IRQ_STATUS, 32'(1 << bit_index));
    all_set &= ~(32'(1 << bit_index));
    expect_irq_status(all_set, "W1C one bit at a time");
    check_irq();
  end
  check(vif.irq === 1'b0, "irq high with IRQ_STATUS clear");
  apb_expect(REG_ERROR_FLAGS, 32'h10);
endtask

// outputs in a core reset
int reset_quiet_errors = 0;
bit reset_watch = 1'b0;

task watch_reset_quiet();
  int edges;
  edges = 0;
  while (reset_watch) begin
    @(posedge vif.clk);
    edges = vif.rst_n ? 0 : edges + 1;
    @(negedge vif.clk);
    if (edges >= 1 && !vif.rst_n &&
        (vif.pready !== 1'b0 || vif.res_valid !== 1'b0 || vif.irq !== 1'b0)) begin
      if (reset_quiet_errors == 0)
        fail($sformatf("core reset: PREADY %b m_res_valid %b irq %b after %0d clk edges (t=%0t)",
                       vif.pready, vif.res_valid, vif.irq, edges, $time));
      reset_quiet_errors++;
    end
  end
endtask

// access started during a core reset
task pending_across_reset(output int ready_cycle);
  logic [31:0] data;
  bit error;
  int waits;
  longint release_cycle;
  int early;
  early = 0;
  release_cycle = -1;
  fork
    begin
      core_reset(rnd_range(3, 12));
      @(posedge vif.clk);
      release_cycle = vif.cycle;
    end
    begin
      wait (vif.rst_n === 1'b0);
      apb_relaxed = 1'b1;
      apb_access(1'b0, REG_ID, 32'h0, 4'h0, data, error, waits);
    end
    begin
      wait (vif.rst_n === 1'b0);
      while (release_cycle < 0 || vif.pready !== 1'b1) begin
        @(negedge vif.clk);
        if (release_cycle >= 0 && vif.pready !== 1'b1 &&
            (vif.res_valid !== 1'b0 || vif.irq !== 1'b0))
          early++;
      end
      ready_cycle = int'(vif.cycle - release_cycle);
    end
  join
  check(!error && data == id_value(), $sformatf(
        "read of ID started during a core reset: 0x%08h, PSLVERR %0b", data, error));
  check(early == 0, $sformatf("m_res_valid or irq high in %0d release cycles", early));
  $display("tb: an access started during the reset completes in cycle %0d after the release edge",
           ready_cycle);
endtask

// capture starts until one is accepted
task start_until_idle(input string what, output int refused);
  logic [31:0] status_before;
  logic [31:0] after;
  logic [31:0] flags;
  longint start;
  refused = 0;
  write_config(REG_CAPTURE_LEN, 1);
  start = vif.cycle;
  forever begin
    apb_read(REG_STATUS, status_before);
    apb_write(REG_ERROR_FLAGS, 32'h1);
    apb_write(REG_CTRL, {29'd0, port_enable, 2'b01});
    apb_read(REG_ERROR_FLAGS, flags);
    if (!flags[0]) break;
    refused++;
    check(!status_before[1], $sformatf("%s: start refused with STATUS 0x%08h before it", what,
                                       status_before));
    if (vif.cycle - start > 20_000) begin
      fail($sformatf("%s: capture start still refused after %0d cycles", what, vif.cycle - start));
      return;
    end
  end
  vif.fe_fast = 1'b1;
  apb_read(REG_STATUS, after);
  check(after[0] && !after[1] && after[4], $sformatf(
        "%s: STATUS 0x%08h after the accepted start", what, after));
  tb_capture_begin();
  captures++;
  $display("tb: %s: %0d starts refused, then one accepted %0d cycles after the first", what,
           refused, vif.cycle - start);
endtask

bit fe_released = 1'b0;
time fe_release_at = 0;

task test_reset_first_cycle();
  int job;
  int ready_cycle;
  int ready_again;
  int waits;
  int refused;
  logic [31:0] data;
  logic [31:0] value;
  logic [31:0] status;
  bit error;
  reset_all();
  first_access();
  reset_watch = 1'b1;
  fork
    watch_reset_quiet();
  join_none
  setup_steps();

  // core reset with a hit on offer
  capture(1, CAPTURE_BACKDOOR);
  set_port_enable(1'b1);
  vif.ready_percent = 0;
  apb_write(REG_IRQ_ENABLE, 32'h7f);
  push_hit(3, 1, job);
  wait_offer(300_000, "hit before the core reset");
  check(vif.irq === 1'b1, "irq low before the core reset");
  pending_across_reset(ready_cycle);
  forget_jobs();
  rearm();
  shadow_reset();
  capture_open_len = 0;
  vif.ready_percent = 70;
  check(vif.res_valid === 1'b0, "m_res_valid after the core reset");
  pending_across_reset(ready_again);
  check(ready_again == ready_cycle, $sformatf(
        "an access started in a core reset completed in cycle %0d after the release, %0d before",
        ready_again, ready_cycle));

  // access in each cycle after the release
  for (int offset = 0; offset <= ready_cycle + 2; offset++) begin
    core_reset(rnd_range(2, 6));
    clocks(offset);
    value = rnd();
    apb_relaxed = 1'b1;
    apb_access(1'b1, REG_IF_STEP, value, 4'hf, data, error, waits);
    $display("tb: write with its setup phase in cycle %0d after the release: %0d wait states",
             offset + 1, waits);
    check(!error, $sformatf("write in cycle %0d after the release: PSLVERR", offset + 1));
    if (offset + 1 >= ready_cycle)
      check(waits == 1, $sformatf(
            "write with its setup phase in cycle %0d after the release: %0d wait states",
            offset + 1, waits));
    apb_relaxed = 1'b1;
    apb_access(1'b0, REG_IF_STEP, 32'h0, 4'h0, data, error, waits);
    check(!error && data == value, $sformatf(
          "IF_STEP 0x%08h after a write in cycle %0d after the release, 0x%08h written", data,
          offset + 1, value));
    core_reset(rnd_range(2, 6));
    clocks(offset);
    apb_relaxed = 1'b1;
    apb_access(1'b0, REG_ID, 32'h0, 4'h0, data, error, waits);
    check(!error && data == id_value(), $sformatf(
          "ID 0x%08h read in cycle %0d after the release", data, offset + 1));
    if (offset + 1 >= ready_cycle)
      check(waits == 1, $sformatf(
            "read with its setup phase in cycle %0d after the release: %0d wait states",
            offset + 1, waits));
  end
  shadow_reset();
  wait_status(32'h2, 32'h2, 4000, "CAPTURE_IDLE after the core resets");
  check_reset_values();

  // capture start after a core reset
  core_reset(rnd_range(3, 8));
  shadow_reset();
  first_access();
  fe_arm();
  start_until_idle("core reset", refused);
  capture_track(1, CAPTURE_FAST);
  capture_finish(1, CAPTURE_FAST);

  // front-end reset alone. It is released 1 ns after an fe_clk edge, so the front end sees no
  // edge for 60 ns and a start written in that time must be refused.
  write_config(REG_CAPTURE_LEN, 1);
  vif.fe_fast = 1'b0;
  fe_released = 1'b0;
  fork
    begin
      @(posedge vif.fe_clk);
      #(rnd_range(1000, 20_000));
      vif.fe_rst_n = 1'b0;
      vif.stream_base = 0;
      repeat (rnd_range(3, 6)) @(posedge vif.fe_clk);
      #(1000);
      vif.fe_rst_n = 1'b1;
      fe_released = 1'b1;
      fe_release_at = $time;
    end
    begin
      wait (vif.fe_rst_n === 1'b0);
      while (!fe_released) begin
        apb_write(REG_ERROR_FLAGS, 32'h1);
        apb_write(REG_CTRL, {29'd0, port_enable, 2'b01});
        if (!fe_released) begin
          expect_flags(REG_ERROR_FLAGS, 32'h1, "start during a front-end reset");
          apb_read(REG_STATUS, status);
          check(!status[1] && !status[0], $sformatf("STATUS 0x%08h during a front-end reset",
                                                     status));
        end
      end
    end
  join
  apb_write(REG_ERROR_FLAGS, 32'h1);
  apb_write(REG_CTRL, {29'd0, port_enable, 2'b01});
  $display("tb: start written %0d ps after the front-end reset release", $time - fe_release_at);
  check($time - fe_release_at < FE_PERIOD - 2000, "the start came too late after the release");
  expect_flags(REG_ERROR_FLAGS, 32'h1, "start right after a front-end reset");
  start_until_idle("front-end reset", refused);

  // capture after the front-end reset
  capture_track(1, CAPTURE_FAST);
  capture_finish(1, CAPTURE_FAST);
  set_port_enable(1'b1);
  push_hit(3, 1, job);
  drain_records(1, 300_000);
  expect_idle(100_000);
  reset_watch = 1'b0;
  check(reset_quiet_errors == 0, $sformatf("%0d cycles with outputs active in a core reset",
                                           reset_quiet_errors));
endtask

// FINE_THRESHOLD set exactly at a job's peak over noise, from the model, so
// that the job is a hit and one more threshold step would make it a miss
task test_hit_bar();
  int probe;
  int job;
  int bar_rows;
  int bar_m;
  int unsigned w0, w1, w2, w3;
  longint unsigned ratio;
  longint unsigned bar;
  bit found;
  reset_all();
  first_access();
  setup_steps();
  capture(2, CAPTURE_BACKDOOR);

  found = 1'b0;
  for (int rows = 1; rows <= 9 && !found; rows += 2) begin
    for (int m = 1; m <= 2 && !found; m++) begin
      probe = tb_job_new(next_seq, 0, control_prn, 6, rows, m, 'h0800, cfg_if_step, cfg_scale_code,
                         cfg_scale_signal, cfg_scale_inverse, cfg_shifts, cfg_fine_threshold, cfg_candidates);
      void'(tb_job_record(probe, w0, w1, w2, w3));
      if (record_kind(w0) <= int'(KIND_MISS) && !w0[17] && !w0[16] && w3 != 0) begin
        ratio = (longint'(w2) * 256) / longint'(w3);
        // an even bar, so that setting its lowest bit moves it past the ratio
        if (ratio % 2 == 0 && ratio > 0 && ratio < 'h10000) begin
          found = 1'b1;
          bar = ratio;
          bar_rows = rows;
          bar_m = m;
        end
      end
    end
  end
  check(found, "no job of the control case has an even peak over noise ratio below 256");
  if (!found) return;

  $display("tb: hit bar 0x%04h for %0d rows, M = %0d", bar, bar_rows, bar_m);
  write_config(REG_FINE_THRESHOLD, int'(bar));
  push_job(0, control_prn, 6, bar_rows, bar_m, 'h0800, job);
  expect_model_kind(job, int'(KIND_HIT), "job at the hit bar");
  drain_records(1, 600_000);
endtask
