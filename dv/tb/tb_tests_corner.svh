// APB access that completes at clock edge `target`, edges numbered as vif.cycle counts them; a
// code RAM access is set up at the same edge and completes when the RAM lets it
task apb_timed(input bit write, input logic [13:0] addr, input logic [31:0] wdata,
               input longint target, output logic [31:0] rdata, output bit error,
               output longint done);
  while (apb_busy) @(posedge vif.clk);
  apb_busy = 1'b1;
  @(negedge vif.clk);
  if (vif.cycle > target - 3)
    fail($sformatf("access to 0x%04h for edge %0d set up at edge %0d", addr, target, vif.cycle));
  while (vif.cycle < target - 3) @(negedge vif.clk);
  @(posedge vif.clk);
  vif.psel <= 1'b1;
  vif.penable <= 1'b0;
  vif.pwrite <= write;
  vif.paddr <= addr;
  vif.pwdata <= write ? wdata : 32'(rnd());
  vif.pstrb <= write ? 4'hf : 4'h0;
  @(posedge vif.clk);
  vif.penable <= 1'b1;
  forever begin
    @(negedge vif.clk);
    if (vif.pready === 1'b1) begin
      done = vif.cycle;
      rdata = vif.prdata;
      error = vif.pslverr;
      @(posedge vif.clk);
      break;
    end
    @(posedge vif.clk);
    if (vif.cycle > target + 1000) begin
      fail($sformatf("timed access to 0x%04h never completed", addr));
      finish_test();
    end
  end
  vif.psel <= 1'b0;
  vif.penable <= 1'b0;
  @(negedge vif.clk);
  check(tb_measure_pkg::apb_transfer == done, $sformatf(
        "access to 0x%04h completed at edge %0d by the testbench count, %0d at the ports", addr,
        done, tb_measure_pkg::apb_transfer));
  if (addr < CODE_RAM_BASE)
    check(done == target, $sformatf(
          "register access to 0x%04h completed at edge %0d, not %0d", addr, done, target));
  apb_busy = 1'b0;
endtask

// crossing FIFO overflow; the core clock of 2 MHz is below the 5.6 MHz word rate of the fast
// front end
localparam int SLOW_CLK_PERIOD = 500_000;

task test_overflow();
  int job;
  int bad;
  longint start;
  longint count;
  longint refused;
  logic [31:0] status;
  logic [31:0] data;
  reset_all();
  first_access();
  setup_steps();
  set_port_enable(1'b1);

  // bank 0 fills at the normal clock, then the core falls behind during bank 1
  capture_start(2, CAPTURE_FAST);
  capture_track(2, CAPTURE_FAST);
  apb_write(REG_IRQ_ENABLE, 32'h08);
  refused = tb_power_pkg::fifo_refused;
  vif.clk_period = SLOW_CLK_PERIOD;
  start = vif.cycle;
  do apb_read(REG_IRQ_STATUS, data); while (!data[3] && vif.cycle - start < 4000);
  $display("tb: overflow seen %0d cycles after the core clock fell to %0d ps, %0d crossing writes refused",
           vif.cycle - start, SLOW_CLK_PERIOD, tb_power_pkg::fifo_refused - refused);
  check(data[3], $sformatf("IRQ_STATUS 0x%02h with the core clock below the crossing word rate",
                           data));
  check(tb_power_pkg::fifo_refused > refused, "OVERFLOW without a crossing write to a full FIFO");
  @(negedge vif.clk);
  check(vif.irq === 1'b1, "irq low with IRQ_STATUS.OVERFLOW set and enabled");

  // the capture ends at the slow clock
  wait_status(32'h3, 32'h2, 4000, "capture not idle after the overflow");
  vif.clk_period = CLK_PERIOD;
  clocks(50_000);
  read_status(status);
  check(status[31:16] == 16'h1 && !status[0] && status[1], $sformatf(
        "STATUS 0x%08h after an overflow in bank 1, FILLED 0x1 and the capture idle expected",
        status));
  apb_expect(REG_ERROR_FLAGS, 32'h02);
  apb_expect(REG_IRQ_STATUS, 32'h18);
  read_start_count(count);
  check(count == start_count, $sformatf("START_COUNT %0d after the overflow, %0d before", count,
                                        start_count));
  check_irq();
  fe_disarm();
  probe_capture();
  bad = tb_capture_compare(stream_offset, 1);
  check(bad == 0, $sformatf("%0d words of bank 0 differ from the stream after the overflow", bad));
  capture_open_len = 0;

  // a job on bank 0 runs, a job that needs bank 1 retires as a capture error, in order
  clear_sticky();
  apb_write(REG_IRQ_ENABLE, 32'h10);
  push_hit(9, 1, job);
  push_job(0, control_prn, 6, 9, 2, 'h0800, job, 1'b0);
  push_job(2, 20, 0, 3, 1, 'hffff, job);
  drain_records(3, 1_000_000);
  expect_idle(200_000);
  apb_expect(REG_ERROR_FLAGS, 32'h20);
  apb_read(REG_IRQ_STATUS, data);
  check(data[4] && !data[3] && !data[2], $sformatf(
        "IRQ_STATUS 0x%02h after the capture error, ERROR without OVERFLOW expected", data));
  check_irq();

  // the next capture is whole
  clear_sticky();
  apb_write(REG_IRQ_ENABLE, 32'h0);
  capture(2, CAPTURE_FAST);
  push_hit(3, 2, job);
  drain_records(1, 1_000_000);
  expect_idle(200_000);
  apb_expect(REG_ERROR_FLAGS, 0);
  apb_expect(REG_IRQ_STATUS, 32'h04, 32'h1c);
endtask

// the stalled port lets one hit go at edge `target` + 1
task release_port(input longint target);
  @(negedge vif.clk);
  while (vif.cycle < target) @(negedge vif.clk);
  vif.ready_percent = 100;
  @(negedge vif.clk);
  vif.ready_percent = 0;
endtask

task wait_record_waiting(input string what);
  longint start;
  start = vif.cycle;
  while (!tb_measure_pkg::record_waiting && vif.cycle - start < 600_000) @(posedge vif.clk);
  check(tb_measure_pkg::record_waiting, $sformatf("%s: no record waiting for the port", what));
endtask

// cycles from the port transfer to the commit of the record that waited for the port
int commit_delay = -1;

// one hit leaves the port; returns the edge of the commit of the record behind it
task port_step(input longint transfer, input string what, output longint commit_edge);
  int commits;
  commits = tb_measure_pkg::commits.size();
  release_port(transfer);
  clocks(64);
  check(tb_measure_pkg::commits.size() == commits + 1, $sformatf(
        "%s: %0d records committed after the port let one hit go", what,
        tb_measure_pkg::commits.size() - commits));
  commit_edge = commits < tb_measure_pkg::commits.size() ? tb_measure_pkg::commits[commits].cycle : 0;
  commit_delay = int'(commit_edge - transfer - 1);
endtask

// an access completing `offset` cycles after the commit of the record behind the offered hit; the
// first call measures the delay from the port transfer to the commit on a hit of its own
task access_at_commit(input logic [13:0] addr, input int offset, input string what,
                      output longint access_edge, output longint commit_edge, output bit error);
  longint transfer;
  longint done;
  logic [31:0] rdata;
  if (commit_delay < 0) begin
    wait_record_waiting({what, ", calibration"});
    @(negedge vif.clk);
    port_step(vif.cycle + 16, {what, ", calibration"}, commit_edge);
    $display("tb: a record commits %0d cycles after the port transfer that frees it", commit_delay);
  end
  wait_record_waiting(what);
  @(negedge vif.clk);
  transfer = vif.cycle + 16;
  access_edge = transfer + 1 + commit_delay + offset;
  fork
    port_step(transfer, what, commit_edge);
    apb_timed(1'b1, addr, addr == REG_IRQ_STATUS ? 32'h1 : rnd(), access_edge, rdata, error, done);
  join
  $display("tb: %s: access at edge %0d, record committed at edge %0d (%0d)", what, access_edge,
           commit_edge, access_edge - commit_edge);
endtask

// a W1C write and a pop taking effect in the cycle of a record commit and in the cycle before
// it, or with +after in the cycle after it; an access takes effect at the end of the first cycle
// of its access phase, one edge before its transfer
task test_same_cycle();
  int job;
  int aim;
  int aimed;
  int offsets[$];
  longint access_edge;
  longint commit_edge;
  bit error;
  bit early;
  string what;
  string relation;
  logic [31:0] data;
  reset_all();
  first_access();
  setup_steps();
  capture(1, CAPTURE_BACKDOOR);
  set_port_enable(1'b1);
  vif.ready_percent = 0;
  for (int i = 0; i < 13; i++) begin
    push_hit(3, 1, job);
    expect_model_kind(job, int'(KIND_HIT), "hit of the chain");
  end
  wait_offer(400_000, "first hit");
  aim = $test$plusargs("after") ? 1 : 0;
  if (aim == 1) offsets = '{2, 2, 2, 2, 2};
  else offsets = '{1, 1, 0, 1, 0};
  relation = aim == 1 ? "in the cycle after" : "in the cycle of";

  // IRQ_STATUS.RESULT cleared around the commit that sets it
  aimed = 0;
  foreach (offsets[i]) begin
    what = $sformatf("W1C of RESULT, trial %0d", i);
    apb_write(REG_IRQ_STATUS, 32'h7f);
    apb_expect(REG_IRQ_STATUS, 0, 32'h1);
    access_at_commit(REG_IRQ_STATUS, offsets[i], what, access_edge, commit_edge, error);
    early = access_edge - 1 <= commit_edge;
    check(!error, $sformatf("%s: PSLVERR", what));
    apb_read(REG_IRQ_STATUS, data);
    check(data[0] == early, $sformatf("%s: IRQ_STATUS 0x%02h, RESULT %0s expected", what, data,
                                      early ? "set" : "clear"));
    if (access_edge - 1 - commit_edge == aim) aimed++;
  end
  check(aimed > 0, {"no W1C write of IRQ_STATUS completed ", relation, " a record commit"});

  // a pop of the empty FIFO around the commit of its next record
  aimed = 0;
  foreach (offsets[i]) begin
    what = $sformatf("pop of the empty FIFO, trial %0d", i);
    apb_read(REG_RESULT_LEVEL, data);
    drain_records(int'(data), 100_000);
    apb_write(REG_ERROR_FLAGS, 32'h10);
    access_at_commit(REG_RESULT_POP, offsets[i], what, access_edge, commit_edge, error);
    early = access_edge - 1 <= commit_edge;
    check(error == early, $sformatf("%s: PSLVERR %0b", what, error));
    apb_read(REG_ERROR_FLAGS, data);
    check(data[4] == early, $sformatf("%s: ERROR_FLAGS 0x%02h", what, data));
    apb_read(REG_RESULT_LEVEL, data);
    check(data == 32'(early), $sformatf("%s: RESULT_LEVEL %0d", what, data));
    // a pop after the commit took the record unread; its hit is still checked at the port
    if (!early && data == 0 && record_queue.size() > 0) void'(record_queue.pop_front());
    if (access_edge - 1 - commit_edge == aim) aimed++;
  end
  check(aimed > 0, {"no pop of the empty FIFO completed ", relation, " a record commit"});

  vif.ready_percent = 100;
  drain_records(record_queue.size(), 1_000_000);
  expect_idle(200_000);
  apb_write(REG_ERROR_FLAGS, 32'h10);
  apb_expect(REG_ERROR_FLAGS, 0);
endtask

// a code RAM write or a configuration write in the cycle of a job start

localparam int START_CALIBRATE = 0;
localparam int START_CODE_RAM = 1;
localparam int START_CONFIG = 2;

longint start_gap = -1;
longint start_duration = -1;

task start_trial(input int kind, input int offset, output bit same);
  int first;
  int job;
  int seq;
  int starts;
  int commits;
  int word;
  longint first_start;
  longint second_start;
  longint target;
  longint done;
  longint duration;
  int unsigned step;
  int unsigned value;
  logic [31:0] rdata;
  bit error;
  string what;
  if (kind == START_CODE_RAM) what = "code RAM write";
  else if (kind == START_CONFIG) what = "IF_STEP write";
  else what = "calibration";
  what = $sformatf("%s at job start offset %0d", what, offset);
  same = 1'b0;
  starts = tb_measure_pkg::starts.size();
  commits = tb_measure_pkg::commits.size();

  // the second job is modelled once its start shows which IF_STEP it sampled
  push_hit(3, 1, first);
  seq = next_seq;
  next_seq = (next_seq + 1) % 256;
  apb_write(REG_JOB_CODE, {16'd0, 8'(control_prn), 2'b00, 6'd0});
  apb_write(REG_JOB_SEARCH, {11'd0, 5'd1, 3'd0, 5'd3, 8'd4});
  apb_write(REG_JOB_THRESHOLD, 32'h0800);
  apb_write(REG_JOB_PUSH, rnd());
  while (tb_measure_pkg::starts.size() <= starts) @(posedge vif.clk);
  first_start = tb_measure_pkg::starts[starts].cycle;

  step = cfg_if_step;
  word = rnd_range(0, CODE_WORDS_PER_SLOT - 1);
  value = rnd();
  target = first_start + start_gap + offset;
  if (kind == START_CODE_RAM)
    apb_timed(1'b1, CODE_RAM_BASE + 14'((code_slots - 1) * CODE_SLOT_BYTES + word * 4), value,
              target, rdata, error, done);
  else if (kind == START_CONFIG)
    apb_timed(1'b1, REG_IF_STEP, cfg_if_step + 2 * DOPPLER_STEP_250HZ, target, rdata, error, done);
  if (kind != START_CALIBRATE) check(!error, $sformatf("%s: PSLVERR", what));
  while (tb_measure_pkg::starts.size() <= starts + 1) @(posedge vif.clk);
  second_start = tb_measure_pkg::starts[starts+1].cycle;

  // the job samples IF_STEP in its start cycle before that cycle's write takes effect, so a write
  // that takes effect in the start cycle (PREADY one cycle later) reaches the next job only
  if (kind == START_CONFIG) begin
    if (done <= second_start) step = cfg_if_step + 2 * DOPPLER_STEP_250HZ;
    cfg_if_step += 2 * DOPPLER_STEP_250HZ;
  end
  job = tb_job_new(seq, 0, control_prn, 4, 3, 1, 'h0800, step, cfg_scale_code, cfg_scale_signal,
                   cfg_scale_inverse, cfg_shifts, cfg_fine_threshold, cfg_candidates);
  expect_job(job, port_enable);
  drain_records(2, 1_000_000);
  expect_idle(200_000);
  duration = tb_measure_pkg::commits[commits+1].cycle - second_start;

  if (kind == START_CALIBRATE) begin
    start_gap = second_start - first_start;
    start_duration = duration;
    $display("tb: %s: the second job starts %0d cycles after the first and commits %0d cycles later",
             what, start_gap, start_duration);
    return;
  end
  $display("tb: %s: access set up for edge %0d, completed at %0d, job start at edge %0d", what,
           target, done, second_start);
  // a code RAM write counts when its access phase spans the start edge
  same = kind == START_CONFIG ? done == second_start + 1 :
      second_start >= target - 2 && second_start <= done;
  check(second_start - first_start == start_gap, $sformatf(
        "%s: the second job started %0d cycles after the first, %0d without the access", what,
        second_start - first_start, start_gap));
  if (kind == START_CODE_RAM) begin
    check(duration == start_duration, $sformatf(
          "%s: %0d cycles from the job start to its record, %0d without the access", what,
          duration, start_duration));
    apb_expect(CODE_RAM_BASE + 14'((code_slots - 1) * CODE_SLOT_BYTES + word * 4), value);
  end
endtask

task test_start_same_cycle();
  int code_offsets[$];
  int config_offsets[$];
  int same_code;
  int same_config;
  bit same;
  reset_all();
  first_access();
  setup_steps();
  capture(1, CAPTURE_BACKDOOR);
  set_port_enable(1'b0);
  load_slot(code_slots - 1, 31);

  start_trial(START_CALIBRATE, 0, same);
  code_offsets = '{0, -1, 1, -2};
  config_offsets = '{0, -1, 1};
  same_code = 0;
  same_config = 0;
  foreach (code_offsets[i]) begin
    start_trial(START_CODE_RAM, code_offsets[i], same);
    same_code += int'(same);
  end
  foreach (config_offsets[i]) begin
    start_trial(START_CONFIG, config_offsets[i], same);
    same_config += int'(same);
  end
  check(same_code > 0, "no code RAM write was in its access phase at a job start");
  check(same_config > 0, "no IF_STEP write took effect in a job start cycle");
  apb_expect(REG_ERROR_FLAGS, 0);
endtask

task run_corner_test(input string name);
  case (name)
    "overflow": test_overflow();
    "same_cycle": test_same_cycle();
    "start_same_cycle": test_start_same_cycle();
    default: run_random_test(name);
  endcase
endtask
