// random traffic on a fixed seed, every record against the model

// case value of a slot without a signal
localparam int NO_CENTER = 9999;

// capture state of the random test
bit random_captured = 1'b0;
bit random_running = 1'b0;
bit random_recapture = 1'b0;
bit random_cut = 1'b0;
bit random_error_pushed = 1'b0;
longint random_cut_cycle = 0;
int random_filled = 0;
int random_len = 0;
int random_need = 0;
int random_depth = 2;
int slot_prn[int];
int slot_center[int];
int actions[string];

// jobs whose records are still to come, in push order, and the outcomes so far
int random_jobs[$];
int random_normal = 0;
int random_hits = 0;
int random_aborted = 0;
int random_capture_errors = 0;
int random_lost = 0;
int random_recapture_at = 0;
int random_disrupt_at = 0;
int random_disruptions[$];
longint random_stall_end = 0;
longint random_stalls = 0;
longint random_overlaps = 0;

function void count_action(string name);
  if (!actions.exists(name)) actions[name] = 0;
  actions[name]++;
endfunction

function int counted(string name);
  return actions.exists(name) ? actions[name] : 0;
endfunction

// the records taken, in job order; the aborted ones come last in a drain
function void random_tally(int taken, int aborted);
  int job;
  int unsigned w0, w1, w2, w3;
  for (int i = 0; i < taken; i++) begin
    job = random_jobs.pop_front();
    if (i >= taken - aborted) begin
      random_aborted++;
      continue;
    end
    void'(tb_job_record(job, w0, w1, w2, w3));
    if (record_kind(w0) == int'(KIND_CAPTURE_ERROR)) random_capture_errors++;
    else random_normal++;
    if (record_kind(w0) == int'(KIND_HIT)) random_hits++;
  end
endfunction

task random_drain(input int count, input longint limit, input bit abort_allowed);
  int queued;
  int aborted;
  queued  = record_queue.size();
  aborted = records_aborted;
  drain_records(count, limit, abort_allowed);
  random_tally(queued - record_queue.size(), records_aborted - aborted);
endtask

// cycles in which a hit waits at the result port, and cycles in which the fine bank works on one
// job while lane 0 puts out a frame of a later job
task random_watch();
  forever begin
    @(negedge vif.clk);
    if (vif.res_valid === 1'b1 && !vif.res_ready) random_stalls++;
    if (fine_result_queue.size() > 0 && frame_state[0].in_frame &&
        frame_state[0].job > fine_result_queue[0].job)
      random_overlaps++;
  end
endtask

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
  random_cut = 1'b0;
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
  random_cut = 1'b0;
endtask

// mostly short captures; the first capture of the large build takes enough banks for most of its
// M range, and later ones sometimes do
function int random_length();
  int pick;
  pick = rnd_range(0, 9);
  if (banks > 8 && counted("capture") == 0) return rnd_range(9, banks);
  if (banks <= 4 || pick < 6) return rnd_range(1, banks < 4 ? banks : 4);
  if (pick < 9) return rnd_range(5, banks < 8 ? banks : 8);
  return rnd_range(9, banks);
endfunction

// a new capture once nothing is queued, in flight or on offer at the port
task random_capture();
  logic [31:0] status;
  read_status(status);
  if (status[2] || status[3] || !status[1] || random_running || port_queue.size() > 0) return;
  if (rnd_range(0, 1) == 0) begin
    write_config(REG_CANDIDATES, rnd_range(1, CANDIDATES_MAX));
    count_action("candidates write");
  end
  random_len = random_length();
  capture_start(random_len, CAPTURE_FAST);
  capture_track(random_len, CAPTURE_FAST);
  random_captured = 1'b1;
  random_running = 1'b1;
  random_recapture = 1'b0;
  random_filled = 0;
  random_need = 1;
  random_error_pushed = 1'b0;
  random_recapture_at = random_normal + rnd_range(6, 12);

  // half the captures of 2 to 8 banks are cut by a front-end reset at a random point, which takes
  // about 65,500 cycles a bank at the fast front-end clock
  random_cut = random_len > 1 && random_len <= 8 && rnd_range(0, 1) == 0;
  random_cut_cycle = vif.cycle + rnd_range(2_000,
                                            random_len > 1 ? (random_len - 1) * 65_000 : 2_000);
  count_action("capture");
endtask

// the reset waits until every job pushed during the capture has its banks, so that no job expected
// to run turns into a capture error
task random_cut_check();
  logic [31:0] status;
  if (!random_running || !random_cut || vif.cycle < random_cut_cycle) return;
  read_status(status);
  if ($countones(status[31:16]) < random_need) return;
  random_fe_reset();
endtask

// mostly M = 1, sometimes any M up to the limit
function int random_m(int limit);
  int pick;
  pick = rnd_range(0, 9);
  if (pick < 5) return 1;
  if (pick < 7) return rnd_range(1, limit < 2 ? limit : 2);
  return rnd_range(1, limit);
endfunction

function int random_threshold();
  int pick;
  pick = rnd_range(0, 9);
  if (pick < 4) return 'h0200;
  if (pick < 8) return 'h0800;
  if (pick < 9) return 'hffff;
  return rnd_range('h0100, 'h1000);
endfunction

task random_push();
  logic [31:0] status;
  int job;
  int slot;
  int m;
  int rows;
  int center;
  int filled;
  int pick;
  bit runs;
  if (!random_captured || random_recapture) return;
  read_status(status);
  if (status[3] || int'(status[13:8]) >= random_depth) return;
  filled = $countones(status[31:16]);
  slot = rnd_range(0, slot_prn.size() - 1);

  if (random_len < banks && rnd_range(0, 29) == 0) begin
    push_refused(slot, slot_prn[slot], 0, rnd_range(1, 21), random_len + 1, 'h0200,
                 "M above the capture");
    count_action("refused push");
    return;
  end

  // during a capture mostly on the banks filled so far, and otherwise on any bank, which the job
  // then waits for; after a capture that was cut short, once on a bank that stays empty
  runs = 1'b1;
  if (random_running) begin
    m = random_m(rnd_range(0, 3) == 0 ? random_len : filled);
    if (m > random_need) random_need = m;
  end else if (filled < random_len && !random_error_pushed && rnd_range(0, 3) == 0) begin
    m = rnd_range(filled + 1, random_len);
    runs = 1'b0;
    random_error_pushed = 1'b1;
  end else m = random_m(filled);

  // aimed at the slot's signal, the whole range, or anywhere
  pick = rnd_range(0, 9);
  if (pick < 4 && slot_center.exists(slot)) begin
    center = slot_center[slot] + rnd_range(-1, 1);
    rows = rnd_range(1, 7);
  end else if (pick < 6) begin
    center = 0;
    rows = 21;
  end else begin
    center = rnd_range(-20, 20);
    rows = rnd_range(0, 1) == 0 ? rnd_range(1, 5) : rnd_range(1, 21);
  end

  push_job(slot, slot_prn[slot], center, rows, m, random_threshold(), job, runs);
  random_jobs.push_back(job);
  count_action(runs ? "job" : "capture-error job");
endtask

task random_pop();
  logic [31:0] level;
  apb_read(REG_RESULT_LEVEL, level);
  if (level == 0) return;
  random_drain(rnd_range(1, int'(level)), 100_000, 1'b0);
  count_action("pop");
endtask

// queue depth and result port duty cycle; a stall holds m_res_ready low until random_stall_end
task random_pressure();
  random_depth = rnd_range(0, 5) == 0 ? rnd_range(4, 12) : rnd_range(1, 3);
  if (rnd_range(0, 2) == 0) begin
    vif.ready_percent = 0;
    random_stall_end = vif.cycle + rnd_range(2_000, 40_000);
    count_action("port stall");
  end else begin
    vif.ready_percent = rnd_range(1, 4) * 25;
    count_action("port ready");
  end
endtask

task random_abort();
  if (vif.ready_percent < 30) vif.ready_percent = 60;
  clear_sticky();
  abort_by_pin = rnd_range(0, 1) == 1;
  abort_now();
  random_drain(record_queue.size(), 4_000_000, 1'b1);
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
  random_lost += random_jobs.size();
  random_jobs.delete();
  shadow_reset();
  fe_disarm();
  capture_open_len = 0;
  first_access();
  rearm();
  wait_status(32'h2, 32'h2, 400_000, "capture not idle after a core reset");
  set_port_enable(1'b1);
  random_captured = 1'b0;
  random_running = 1'b0;
  random_recapture = 1'b0;
  random_cut = 1'b0;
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

// aborts and core resets take turns in a random order, each with a job in flight, and only after
// some jobs since the last one have finished normally; an abort waits for a short queue, so that
// it retires few aborted records
task random_disrupt();
  logic [31:0] status;
  read_status(status);
  if (random_disruptions.size() == 0) begin
    random_disruptions.push_back(rnd_range(0, 1));
    random_disruptions.push_back(1 - random_disruptions[0]);
  end
  if (!status[2] || status[3] || (random_disruptions[0] == 0 && status[13:8] > 6'd1)) return;
  if (random_disruptions.pop_front() == 0) random_abort();
  else random_core_reset();
  random_disrupt_at = random_normal + rnd_range(6, 10);
endtask

task test_random();
  int value;
  int kind;
  int arg[6];
  int budget;
  int pick;
  int aborts;
  int fe_resets;
  longint start;
  reset_all();
  first_access();
  if ($value$plusargs("random_seed=%d", value)) begin
    seed(longint'(value));
    $display("tb: random seed %0d", value);
  end
  budget = tb_case_value("traffic_kcycles", 1000);
  void'($value$plusargs("random_kcycles=%d", budget));

  // the case's slots, each loaded with its PRN, and the Doppler centre of each slot's signal
  for (int i = 0; i < tb_case_steps(); i++) begin
    kind = tb_case_step(i, arg[0], arg[1], arg[2], arg[3], arg[4], arg[5]);
    if (kind == STEP_SLOT) slot_prn[arg[0]] = arg[1];
    if (kind == STEP_SLOT || kind == STEP_REG) run_step(i);
  end
  check(slot_prn.size() > 0 && slot_prn.exists(slot_prn.size() - 1),
        "the random case must load code slots from 0 up without a gap");
  foreach (slot_prn[slot]) begin
    value = tb_case_value($sformatf("center_slot%0d", slot), NO_CENTER);
    if (value != NO_CENTER) slot_center[slot] = value;
  end
  set_port_enable(1'b1);
  fork
    random_watch();
  join_none

  start = vif.cycle;
  random_disrupt_at = rnd_range(6, 10);
  while (vif.cycle - start < longint'(budget) * 1000) begin
    if (vif.ready_percent == 0 && vif.cycle >= random_stall_end)
      vif.ready_percent = rnd_range(1, 4) * 25;
    random_capture_poll();
    random_cut_check();
    if (!random_captured || random_recapture) random_capture();
    else if (!random_running && random_normal >= random_recapture_at) random_recapture = 1'b1;
    else if (random_normal >= random_disrupt_at) random_disrupt();

    pick = rnd_range(0, 199);
    if (pick < 80) random_push();
    else if (pick < 110) random_pop();
    else if (pick < 120) random_pressure();
    else if (pick < 121) begin
      if (!random_running) random_fe_reset();
    end else clocks(rnd_range(100, 12_000));
  end

  // everything outstanding
  if (random_running) begin
    capture_finish(random_len, CAPTURE_FAST);
    random_running = 1'b0;
  end
  vif.ready_percent = 100;
  random_drain(record_queue.size(), 8_000_000, 1'b0);
  expect_idle(400_000);

  foreach (actions[action]) $display("tb: random: %0d %s", actions[action], action);
  aborts = counted("abort by pin") + counted("abort by CTRL");
  fe_resets = counted("front-end reset") + counted("front-end reset in a capture");
  $display("tb: random summary: %0d cycles, %0d records, %0d normal results, %0d hits, %0d aborted records, %0d capture-error records, %0d aborts, %0d core resets, %0d front-end resets (%0d in a capture), %0d capture restarts, %0d back-pressure cycles, %0d overlap cycles, %0d jobs lost to core resets",
           vif.cycle - start, records_checked, random_normal, random_hits, random_aborted,
           random_capture_errors, aborts, counted("core reset"), fe_resets,
           counted("front-end reset in a capture"), counted("capture") - 1, random_stalls,
           random_overlaps, random_lost);

  check(records_checked > 0, "the random test checked no record");
  check(random_jobs.size() == 0 && random_normal + random_aborted + random_capture_errors ==
        records_checked, "the random test lost count of its records");
  check(aborts > 0, "the random test made no abort");
  check(counted("core reset") > 0, "the random test made no core reset");
  check(fe_resets > 0, "the random test made no front-end reset");
  check(counted("capture") > 1, "the random test restarted no capture");
  check(random_stalls > 0, "the random test saw no back-pressure at the result port");
  check(random_overlaps > 0, "the random test saw no fine step overlap a later job's frames");
  check(random_normal * 5 >= records_checked * 4, $sformatf(
        "%0d of %0d records are normal results, fewer than 80%%", random_normal, records_checked));
endtask

task run_random_test(input string name);
  case (name)
    "random": test_random();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
