// random traffic on a fixed seed, every record against the model

// capture state of the random test
bit random_captured = 1'b0;
bit random_running = 1'b0;
int random_filled = 0;
int random_len = 0;
int slot_prn[int];
int actions[string];

function void count_action(string name);
  if (!actions.exists(name)) actions[name] = 0;
  actions[name]++;
endfunction

// a capture that ended early keeps its filled banks, which must hold the stream
task random_capture_end(input string what);
  logic [31:0] status;
  int bad;
  wait_status(32'h3, 32'h2, 400_000, {"capture not idle after ", what});
  read_status(status);
  random_filled = $countones(status[31:16]);
  check(status[31:16] == 16'((1 << random_filled) - 1) && random_filled <= random_len, $sformatf(
        "FILLED 0x%04h after %s during a %0d ms capture", status[31:16], what, random_len));
  fe_disarm();
  probe_capture();
  bad = tb_capture_compare(stream_offset, random_filled);
  check(bad == 0, $sformatf("%0d words of the filled banks differ after %s", bad, what));
  capture_open_len = 0;
  random_running = 1'b0;
endtask

// a running capture that has ended by itself is checked in full
task random_capture_poll();
  logic [31:0] status;
  if (!random_running) return;
  read_status(status);
  if (status[0]) return;
  capture_finish(random_len, CAPTURE_FAST);
  random_filled = random_len;
  random_running = 1'b0;
endtask

task random_capture();
  logic [31:0] status;
  read_status(status);
  if (status[2] || status[3] || !status[1] || random_running) return;
  random_len = rnd_range(1, banks < 4 ? banks : 4);
  capture_start(random_len, CAPTURE_FAST);
  capture_track(random_len, CAPTURE_FAST);
  random_captured = 1'b1;
  random_running = 1'b1;
  random_filled = 0;
  count_action("capture");
endtask

task random_push();
  logic [31:0] status;
  int job;
  int slot;
  int m;
  int rows;
  int threshold;
  int thresholds[5] = '{'h0200, 'h0800, 'h0800, 'hffff, 0};
  if (!random_captured || random_running) return;
  // a short queue mostly, so that most jobs retire before an abort or a reset
  read_status(status);
  if (status[13:8] >= (rnd_range(0, 9) == 0 ? 6'd31 : 6'd3) || status[3]) return;
  slot = rnd_range(0, slot_prn.size() - 1);
  rows = rnd_range(1, 21);
  thresholds[4] = rnd() & 'hffff;
  threshold = thresholds[rnd_range(0, 4)];
  if (random_len < banks && rnd_range(0, 19) == 0) begin
    push_refused(slot, slot_prn[slot], 0, rows, random_len + 1, threshold, "M above the capture");
    count_action("refused push");
    return;
  end
  // mostly short jobs on filled banks, some on banks a shortened capture left empty
  if (random_filled == 0 || rnd_range(0, 5) == 0) m = rnd_range(1, random_len);
  else if (rnd_range(0, 3) == 0) m = rnd_range(1, random_filled);
  else m = rnd_range(1, random_filled < 2 ? random_filled : 2);
  if (rnd_range(0, 3) == 0) push_job(slot, slot_prn[slot], 0, 21, m, threshold, job,
                                     m <= random_filled);
  else push_job(slot, slot_prn[slot], rnd_range(-20, 20), rows, m, threshold, job,
                m <= random_filled);
  count_action(m <= random_filled ? "job" : "capture-error job");
endtask

task random_pop();
  logic [31:0] level;
  apb_read(REG_RESULT_LEVEL, level);
  if (level == 0) return;
  drain_records(rnd_range(1, int'(level)), 100_000);
  count_action("pop");
endtask

task random_abort();
  if (vif.ready_percent < 30) vif.ready_percent = 60;
  clear_sticky();
  abort_by_pin = rnd_range(0, 1) == 1;
  abort_now();
  drain_aborted(-1, 4_000_000, "random abort");
  abort_wait_done(4_000_000, "random abort");
  expect_idle(400_000);
  abort_pin_low();
  rearm();
  if (random_running) random_capture_end("an abort");
  count_action(abort_by_pin ? "abort by pin" : "abort by CTRL");
endtask

task random_core_reset();
  core_reset(rnd_range(2, 12));
  forget_jobs();
  shadow_reset();
  fe_disarm();
  capture_open_len = 0;
  first_access();
  rearm();
  wait_status(32'h2, 32'h2, 400_000, "capture not idle after a core reset");
  set_port_enable(1'b1);
  random_captured = 1'b0;
  random_running = 1'b0;
  count_action("core reset");
endtask

task random_fe_reset();
  bit running;
  running = random_running;
  fe_reset(rnd_range(1, 4));
  if (running) random_capture_end("a front-end reset");
  apb_write(REG_ERROR_FLAGS, 32'h4);
  count_action(running ? "front-end reset in a capture" : "front-end reset");
endtask

task test_random();
  int value;
  int kind;
  int arg[6];
  int budget;
  int pick;
  longint start;
  reset_all();
  first_access();
  if ($value$plusargs("random_seed=%d", value)) begin
    seed(longint'(value));
    $display("tb: random seed %0d", value);
  end
  budget = 1000;
  void'($value$plusargs("random_kcycles=%d", budget));

  // the case's slots, each loaded with its PRN
  for (int i = 0; i < tb_case_steps(); i++) begin
    kind = tb_case_step(i, arg[0], arg[1], arg[2], arg[3], arg[4], arg[5]);
    if (kind == STEP_SLOT) slot_prn[arg[0]] = arg[1];
    if (kind == STEP_SLOT || kind == STEP_REG) run_step(i);
  end
  check(slot_prn.size() > 0 && slot_prn.exists(slot_prn.size() - 1),
        "the random case must load code slots from 0 up without a gap");
  set_port_enable(1'b1);

  start = vif.cycle;
  while (vif.cycle - start < longint'(budget) * 1000) begin
    random_capture_poll();
    pick = rnd_range(0, 399);
    if (!random_captured || (!random_running && pick < 24)) random_capture();
    else if (pick < 200) random_push();
    else if (pick < 256) random_pop();
    else if (pick < 284) begin
      vif.ready_percent = rnd_range(0, 4) * 25;
      count_action("port ready");
    end else if (pick < 386) clocks(rnd_range(100, 30_000));
    else if (pick < 392) random_abort();
    else if (pick < 398) random_fe_reset();
    else random_core_reset();
  end

  // everything outstanding
  if (random_running) begin
    capture_finish(random_len, CAPTURE_FAST);
    random_running = 1'b0;
  end
  vif.ready_percent = 100;
  drain_records(record_queue.size(), 8_000_000);
  expect_idle(400_000);
  foreach (actions[action]) $display("tb: random: %0d %s", actions[action], action);
  $display("tb: random: %0d cycles of traffic, %0d records checked, %0d aborted", vif.cycle - start,
           records_checked, records_aborted);
  check(records_checked > 0, "the random test checked no record");
endtask

task run_random_test(input string name);
  case (name)
    "random": test_random();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
