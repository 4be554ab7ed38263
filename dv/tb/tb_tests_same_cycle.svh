// a push to the full queue taking effect `offset` cycles after the cycle in which the head job
// starts; the start is placed by a calibration run of the first two jobs alone
longint head_start_gap = -1;

task queue_full_trial(input bit calibrate, input int offset);
  int job;
  int first;
  int head;
  int starts;
  int center;
  int relation;
  int level;
  bit refused;
  bit error;
  longint first_start;
  longint head_start;
  longint target;
  longint done;
  logic [31:0] rdata;
  logic [31:0] status;
  logic [31:0] flags;
  string what;
  what = calibrate ? "calibration" : $sformatf("push %0d cycles after the head start", offset);
  apb_write(REG_ERROR_FLAGS, 32'h3f);
  starts = tb_measure_pkg::starts.size();

  // a running job holds the head back while the queue fills
  push_job(2, 20, 0, 3, 1, 'hffff, first);
  while (tb_measure_pkg::starts.size() <= starts) @(posedge vif.clk);
  first_start = tb_measure_pkg::starts[starts].cycle;
  push_screened(-16, head);
  if (calibrate) begin
    while (tb_measure_pkg::starts.size() <= starts + 1) @(posedge vif.clk);
    head_start_gap = tb_measure_pkg::starts[starts+1].cycle - first_start;
    $display("tb: %s: the head job starts %0d cycles after the job before it", what,
             head_start_gap);
    drain_records(2, 200_000);
    expect_idle(100_000);
    return;
  end
  for (int i = 1; i < 32; i++) begin
    center = i - 16;
    push_screened(center, job);
  end
  read_status(status);
  check(status[13:8] == 6'd32 && tb_measure_pkg::starts.size() == starts + 1, $sformatf(
        "%s: STATUS 0x%08h and %0d job starts before the timed push, 32 queued and one start expected",
        what, status, tb_measure_pkg::starts.size() - starts));

  // the push, then where it landed against the start
  target = first_start + head_start_gap + 1 + offset;
  apb_timed(1'b1, REG_JOB_PUSH, rnd(), target, rdata, error, done);
  while (tb_measure_pkg::starts.size() <= starts + 1) @(posedge vif.clk);
  head_start = tb_measure_pkg::starts[starts+1].cycle;
  relation = int'(done - 1 - head_start);
  $display("tb: %s: push took effect at edge %0d, head job started at edge %0d, PSLVERR %0b",
           what, done - 1, head_start, error);
  check(head_start - first_start == head_start_gap, $sformatf(
        "%s: the head job started %0d cycles after the job before it, %0d in the calibration",
        what, head_start - first_start, head_start_gap));
  check(tb_measure_pkg::starts[starts+1].seq == model_seq(head), $sformatf(
        "%s: seq %0d started, the head job has seq %0d", what,
        tb_measure_pkg::starts[starts+1].seq, model_seq(head)));
  check(relation == offset, $sformatf(
        "%s: the push took effect %0d cycles after the head start, not %0d", what, relation,
        offset));

  // the queue counts as full up to and including the start cycle
  refused = relation <= 0;
  check(error == refused, $sformatf("%s: PSLVERR %0b, %0b expected", what, error, refused));
  apb_read(REG_ERROR_FLAGS, flags);
  check(flags[3] == refused, $sformatf("%s: ERROR_FLAGS 0x%02h, PUSH_REFUSED %0b expected", what,
                                       flags, refused));
  read_status(status);
  level = 32 - (tb_measure_pkg::starts.size() - starts - 1) + int'(!error);
  check(status[13:8] == 6'(level), $sformatf("%s: QUEUE_LEVEL %0d, %0d expected", what,
                                             status[13:8], level));

  // an accepted push queues the staged job under the next sequence number
  if (!error) begin
    job = tb_job_new(next_seq, 2, 20, center, 1, 1, 'hffff, cfg_if_step, cfg_scale_code,
                     cfg_scale_signal, cfg_scale_inverse, cfg_shifts, cfg_fine_threshold,
                     cfg_candidates);
    expect_job(job, port_enable);
    next_seq = (next_seq + 1) % 256;
  end
  drain_records(record_queue.size(), 2_000_000);
  expect_idle(200_000);
  apb_write(REG_ERROR_FLAGS, 32'h08);
  apb_expect(REG_ERROR_FLAGS, 0);
endtask

task test_push_full_start();
  reset_all();
  first_access();
  setup_steps();
  capture(1, CAPTURE_BACKDOOR);
  set_port_enable(1'b0);
  queue_full_trial(1'b1, 0);
  queue_full_trial(1'b0, 0);
  queue_full_trial(1'b0, 1);
endtask

// PORT_ENABLE cleared `lead` cycles after the commit of a hit that waited for the stalled port,
// the commit placed by the release of the hit before it
task port_disable_trial(input int lead);
  int jobs[$];
  int job;
  int commits;
  int relation;
  int seq;
  int taken;
  bit copied;
  bit error;
  longint transfer;
  longint access_edge;
  longint commit_edge;
  longint done;
  logic [31:0] rdata;
  string what;
  what = $sformatf("PORT_ENABLE cleared %0d cycles after a hit commit", lead);
  set_port_enable(1'b1);
  vif.ready_percent = 0;
  for (int i = 0; i < (commit_delay < 0 ? 4 : 3); i++) begin
    push_hit(3, 1, job);
    expect_model_kind(job, int'(KIND_HIT), what);
    jobs.push_back(job);
  end
  wait_offer(400_000, what);

  // the commit delay after a port transfer, on a hit of its own
  if (commit_delay < 0) begin
    wait_record_waiting({what, ", calibration"});
    @(negedge vif.clk);
    port_step(vif.cycle + 16, {what, ", calibration"}, commit_edge);
    $display("tb: a record commits %0d cycles after the port transfer that frees it",
             commit_delay);
    void'(jobs.pop_front());
  end

  // the write lands on the commit of the waiting hit
  wait_record_waiting(what);
  @(negedge vif.clk);
  transfer = vif.cycle + 16;
  access_edge = transfer + 2 + commit_delay + lead;
  commits = tb_measure_pkg::commits.size();
  fork
    port_step(transfer, what, commit_edge);
    apb_timed(1'b1, REG_CTRL, 32'h0, access_edge, rdata, error, done);
  join
  port_enable = 1'b0;
  check(!error, $sformatf("%s: PSLVERR", what));
  relation = int'(access_edge - 1 - commit_edge);
  $display("tb: %s: write took effect at edge %0d, record committed at edge %0d", what,
           access_edge - 1, commit_edge);
  check(relation == lead, $sformatf("%s: the write took effect %0d cycles after the commit", what,
                                    relation));
  seq = commits < tb_measure_pkg::commits.size() ?
      int'(tb_measure_pkg::commits[commits].word[0][31:24]) : -1;
  check(seq == model_seq(jobs[1]), $sformatf("%s: seq %0d committed, the waiting hit has seq %0d",
                                             what, seq, model_seq(jobs[1])));

  // the copy uses the enable of the cycle before the write takes effect
  copied = relation >= 0;
  if (!copied) port_forget(jobs[1]);
  port_forget(jobs[2]);
  @(negedge vif.clk);
  if (copied) begin
    check(vif.res_valid === 1'b1 && vif.res_seq == 8'(seq), $sformatf(
          "%s: m_res_valid %b seq %0d, the committed hit of seq %0d expected on the port", what,
          vif.res_valid, vif.res_seq, seq));
    offer_hold(seq);
  end else
    check(vif.res_valid === 1'b0, $sformatf(
          "%s: m_res_valid %b seq %0d, nothing expected on the port", what, vif.res_valid,
          vif.res_seq));

  // the later hit goes to the FIFO alone
  drain_records(record_queue.size(), 600_000);
  expect_idle_quiet(200_000);
  if (copied) begin
    offer_release();
    taken = hits_checked;
    vif.ready_percent = 100;
    wait_port_taken(1000);
    check(hits_checked == taken + 1, $sformatf("%s: %0d hits taken, one expected", what,
                                               hits_checked - taken));
  end
  vif.ready_percent = 100;
  clocks(200);
  check(vif.res_valid === 1'b0, $sformatf("%s: m_res_valid %b seq %0d with the port disabled",
                                          what, vif.res_valid, vif.res_seq));
  expect_idle(100_000);
endtask

task test_port_disable_commit();
  reset_all();
  first_access();
  setup_steps();
  capture(1, CAPTURE_BACKDOOR);
  port_disable_trial(0);
  port_disable_trial(-1);
  port_disable_trial(0);
  apb_expect(REG_ERROR_FLAGS, 0);
endtask

// abort pin at the end of a core reset
task check_no_abort(input string what);
  logic [31:0] status;
  read_status(status);
  check(!status[3], $sformatf("%s: STATUS 0x%08h, ABORTING set", what, status));
  apb_expect(REG_IRQ_STATUS, 0, 32'h20);
endtask

task abort_after_reset(input string what);
  int job;
  clear_sticky();
  setup_steps();
  capture(1, CAPTURE_BACKDOOR);
  set_port_enable(1'b1);
  push_hit(3, 1, job);
  drain_records(1, 600_000);
  expect_idle(200_000);
  check_no_abort(what);
  apb_expect(REG_ERROR_FLAGS, 0);
endtask

task test_abort_pin_held();
  int job;
  abort_by_pin = 1'b1;

  // high from power-up through the end of the reset
  vif.abort = 1'b1;
  reset_all();
  first_access();
  check_no_abort("pin high through the power-up reset");
  clocks(10_000);
  check_no_abort("pin high 10,000 cycles after the reset");
  abort_after_reset("job with the pin held high since the reset");

  // rising inside a core reset
  @(posedge vif.clk);
  vif.abort <= 1'b0;
  clocks(20);
  fork
    core_reset(rnd_range(6, 12));
    begin
      wait (vif.rst_n === 1'b0);
      clocks(3);
      vif.abort <= 1'b1;
    end
  join
  forget_jobs();
  rearm();
  shadow_reset();
  first_access();
  check_no_abort("pin rising inside a core reset");
  abort_after_reset("job with the pin high since a rise inside the reset");

  // a new rising edge aborts
  vif.abort <= 1'b0;
  clocks(rnd_range(2, 20));
  push_hit(21, 1, job);
  push_screened(3, job);
  clocks(rnd_range(5000, 20_000));
  abort_stage();
  abort_now();
  abort_refusals("pin edge after the held pin fell", 1'b0);
  abort_wait_done(8192 + 4 * 2 + 64, "pin edge after the held pin fell");
  drain_aborted(2, 100_000, "pin edge after the held pin fell");
  expect_idle(100_000);
  abort_pin_low();
  rearm();
  clear_sticky();
  push_hit(3, 1, job);
  drain_records(1, 600_000);
  expect_idle(200_000);
  apb_expect(REG_ERROR_FLAGS, 0);
endtask

task test_abort_pin_rise();
  int ready_cycle;
  int offset;
  int last;
  int missed;
  longint start;
  logic [31:0] data;
  logic [31:0] status;
  abort_by_pin = 1'b1;
  reset_all();
  first_access();
  pending_across_reset(ready_cycle);
  shadow_reset();
  last = ready_cycle + 2;

  // pin low in the reset, rising in each cycle after it; a rise before the first cycle in which
  // PREADY can be high counts as a pin held high through the reset
  missed = 0;
  for (offset = 1; offset <= last; offset++) begin
    @(posedge vif.clk);
    vif.abort <= 1'b0;
    clocks(4);
    core_reset(rnd_range(2, 6));
    repeat (offset) @(posedge vif.clk);
    vif.abort <= 1'b1;
    shadow_reset();
    first_access();
    start = vif.cycle;
    apb_read(REG_IRQ_STATUS, data);
    while (!data[5] && vif.cycle - start < 8192 + 64) apb_read(REG_IRQ_STATUS, data);
    $display("tb: pin rising in cycle %0d after the reset: %0s", offset, data[5] ? "aborted" :
                                                                          "no abort");
    if (!data[5]) missed++;
    check(data[5] == (offset >= ready_cycle), $sformatf(
          "pin rising in cycle %0d after the core reset, PREADY first possible in cycle %0d: %0s",
          offset, ready_cycle, data[5] ? "aborted" : "no abort"));
    if (data[5]) begin
      read_status(status);
      check(!status[3], $sformatf(
            "pin rising in cycle %0d after the reset: STATUS 0x%08h with ABORT_DONE set", offset,
            status));
    end
  end
  $display("tb: %0d of %0d pin rises after a core reset raised no abort", missed, last);
  check(missed == ready_cycle - 1, $sformatf("%0d pin rises raised no abort, expected %0d", missed,
                                             ready_cycle - 1));

  // normal operation once the pin falls
  abort_pin_low();
  abort_after_reset("job after the aborts at reset");
endtask

task run_same_cycle_test(input string name);
  case (name)
    "push_full_start": test_push_full_start();
    "port_disable_commit": test_port_disable_commit();
    "abort_pin_held": test_abort_pin_held();
    "abort_pin_rise": test_abort_pin_rise();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
