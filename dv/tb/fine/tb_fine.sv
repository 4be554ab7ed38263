module tb_fine;

  `include "sacq_defs.vh"

  import "DPI-C" function void tb_fine_snapshot_noise(input int banks, input longint seed, input int uniform);
  import "DPI-C" function void tb_fine_snapshot_constant(input int banks, input int sample);
  import "DPI-C" function void tb_fine_snapshot_signal(input int banks, input longint seed, input int prn,
                                                       input int delay, input real doppler,
                                                       input real intermediate, input real cn0);
  import "DPI-C" function longint tb_fine_snap_half(input int bank, input int address, input int half);
  import "DPI-C" function void tb_fine_code_gold(input int slot, input int prn);
  import "DPI-C" function void tb_fine_code_fill(input int slot, input int pattern, input longint seed);
  import "DPI-C" function int tb_fine_code_word(input int slot, input int word);
  import "DPI-C" function int tb_fine_expect(input int slot, input int m, input int start, input int doppler,
                                             input int if_step, output longint peak, output int tap,
                                             output int row);
  import "DPI-C" function longint tb_fine_cell(input int row, input int tap);

  localparam integer BANKS = 4;
  localparam integer LONG_BANKS = 16;
  localparam integer SLOT_W = 6;
  localparam integer BANK_W = 4;
  localparam integer WORD_W = 5;
  localparam integer READ_DELAY = BANK_READ_LATENCY + 1;
  localparam integer COMMANDS = 256;
  localparam integer CELLS = FINE_ROWS * FINE_TAPS;
  localparam integer IDLE_LIMIT = 16;
  localparam integer FLUSH_LIMIT = 16;
  localparam integer PRINT_LIMIT = 30;
  localparam integer MS_CYCLES = SAMPLES_PER_MS / FINE_PARALLEL;

  // cycles over M x MS_CYCLES with free memories: from acceptance to the result of a command that
  // found the bank idle, from the result before to the result of a chained command, and between the
  // acceptances of two chained commands
  localparam integer FIRST_RESULT_SLACK = 256;
  localparam integer NEXT_RESULT_SLACK = 128;
  localparam integer NEXT_ACCEPT_SLACK = 64;

  // The sequencer takes every result before the next command reaches its own, so the result port
  // is never held longer than this, even under the heaviest back-pressure of a test.
  localparam integer RESULT_HOLD_LIMIT = 3500;
  localparam real SAMPLE_RATE = 16.368e6;

  // a 2-bit sample of +3
  localparam integer SAMPLE_PLUS3 = 1;

  // code slots
  localparam integer SLOT_PRN1 = 3;
  localparam integer SLOT_PRN7 = 12;
  localparam integer SLOT_PRN31 = 63;
  localparam integer SLOT_RANDOM = 20;
  localparam integer SLOT_ZEROS = 40;
  localparam integer SLOT_ONES = 41;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;
  wire busy;
  logic s_cmd_valid = 1'b0;
  wire s_cmd_ready;
  logic [SLOT_W-1:0] s_cmd_slot = '0;
  logic [M_W-1:0] s_cmd_m = '0;
  logic [CODE_PHASE_SAMPLE_W-1:0] s_cmd_start = '0;
  logic [DOPPLER_W-1:0] s_cmd_doppler = '0;
  logic [NCO_W-1:0] s_cmd_if_step = '0;
  wire m_res_valid;
  logic m_res_ready = 1'b0;
  wire [FINE_SUM_W-1:0] m_res_peak;
  wire [FINE_TAP_W-1:0] m_res_tap;
  wire [1:0] m_res_row;
  wire m_snap_valid;
  logic m_snap_ready = 1'b0;
  wire [BANK_W-1:0] m_snap_bank;
  wire [BANK_ADDR_W-1:0] m_snap_addr;
  logic s_snap_rvalid = 1'b0;
  logic [BANK_WORD_W-1:0] s_snap_rdata = '0;
  wire m_code_valid;
  logic m_code_ready = 1'b0;
  wire [SLOT_W-1:0] m_code_slot;
  wire [WORD_W-1:0] m_code_word;
  logic s_code_rvalid = 1'b0;
  logic [CODE_WORD_W-1:0] s_code_rdata = '0;

  sacq_fine dut (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .busy(busy),
      .s_cmd_valid(s_cmd_valid),
      .s_cmd_ready(s_cmd_ready),
      .s_cmd_slot(s_cmd_slot),
      .s_cmd_m(s_cmd_m),
      .s_cmd_start(s_cmd_start),
      .s_cmd_doppler(s_cmd_doppler),
      .s_cmd_if_step(s_cmd_if_step),
      .m_res_valid(m_res_valid),
      .m_res_ready(m_res_ready),
      .m_res_peak(m_res_peak),
      .m_res_tap(m_res_tap),
      .m_res_row(m_res_row),
      .m_snap_valid(m_snap_valid),
      .m_snap_ready(m_snap_ready),
      .m_snap_bank(m_snap_bank),
      .m_snap_addr(m_snap_addr),
      .s_snap_rvalid(s_snap_rvalid),
      .s_snap_rdata(s_snap_rdata),
      .m_code_valid(m_code_valid),
      .m_code_ready(m_code_ready),
      .m_code_slot(m_code_slot),
      .m_code_word(m_code_word),
      .s_code_rvalid(s_code_rvalid),
      .s_code_rdata(s_code_rdata)
  );

  always #1 clk = ~clk;

  // commands and their expected results
  string command_name[COMMANDS];
  int command_slot[COMMANDS];
  int command_m[COMMANDS];
  int command_start[COMMANDS];
  int command_doppler[COMMANDS];
  int command_if_step[COMMANDS];
  longint expect_peak[COMMANDS];
  int expect_tap[COMMANDS];
  int expect_row[COMMANDS];
  longint expect_sums[COMMANDS][CELLS];
  int truth_row[COMMANDS];
  int truth_tap[COMMANDS];
  longint accept_cycle[COMMANDS];
  longint result_cycle[COMMANDS];
  bit command_timed[COMMANDS];
  bit command_chained[COMMANDS];
  bit command_idle_start[COMMANDS];
  bit winner_seen[CELLS];

  // cell sums rebuilt from the accumulators that the bound checker sees at every dump
  longint seen_sums[COMMANDS][CELLS];
  bit cells_complete[COMMANDS];
  longint dump_sums[CELLS];
  int dump_count = 0;
  int dump_queue[$];

  int pending[$];
  int next_command = 0;
  int offered = -1;
  int accepted = 0;
  int last_accepted = -1;
  int last_result = -1;
  int result_wait = 0;

  // cycle figures over M x MS_CYCLES: minimum, maximum and count of each kind
  longint first_result_low = 1 << 30;
  longint first_result_high = -(1 << 30);
  int first_result_count = 0;
  longint next_result_low = 1 << 30;
  longint next_result_high = -(1 << 30);
  int next_result_count = 0;
  longint next_accept_low = 1 << 30;
  longint next_accept_high = -(1 << 30);
  int next_accept_count = 0;

  // memory ports: grants enter a pipeline and return READ_DELAY cycles later
  bit snap_pipe_valid[READ_DELAY-1];
  int snap_pipe_bank[READ_DELAY-1];
  int snap_pipe_addr[READ_DELAY-1];
  bit code_pipe_valid[READ_DELAY-1];
  int code_pipe_slot[READ_DELAY-1];
  int code_pipe_word[READ_DELAY-1];

  // ready policies: percent ready, stall starts per 1,000 cycles, longest stall
  int snap_percent = 100;
  int code_percent = 100;
  int result_percent = 100;
  int stall_rate = 0;
  int stall_longest = 1;
  int snap_stall = 0;
  int code_stall = 0;
  int result_stall = 0;
  bit result_block = 1'b0;
  bit free_policy = 1'b1;

  longint cycle = 0;
  longint last_result_cycle = 0;
  longint last_grant_cycle = 0;
  longint flush_fall_cycle = -1000;
  bit last_valid = 1'b0;
  bit last_ready = 1'b0;
  logic [FINE_SUM_W-1:0] last_peak;
  logic [FINE_TAP_W-1:0] last_tap;
  logic [1:0] last_row;
  bit snap_waiting = 1'b0;
  bit code_waiting = 1'b0;
  logic [BANK_W+BANK_ADDR_W-1:0] snap_held;
  logic [SLOT_W+WORD_W-1:0] code_held;
  bit last_flush = 1'b0;
  bit result_draw;

  // case tables
  int noise_slots[6] = '{SLOT_PRN1, SLOT_PRN7, SLOT_PRN31, SLOT_RANDOM, SLOT_PRN1, SLOT_RANDOM};
  int wrap_starts[6] = '{16367, 16366, 16350, 0, 1, 5};
  int extreme_dopplers[4] = '{-148, 147, -147, 146};
  int range_dopplers[4] = '{-32768, 32767, -32767, 32766};

  bit verbose = 1'b0;
  int errors = 0;
  int checks = 0;
  int results = 0;
  int flushed = 0;
  int snap_reads = 0;
  int code_reads = 0;
  int truth_checked = 0;
  int tap_checked = 0;
  int cells_checked = 0;
  longint unsigned rng_state;
  longint unsigned port_state;

  function automatic void fail(string text);
    errors++;
    if (errors <= PRINT_LIMIT) $display("ERROR at cycle %0d: %s", cycle, text);
    else if (errors == PRINT_LIMIT + 1) $display("ERROR: further errors are counted but not printed");
  endfunction

  function automatic void check(bit ok, string text);
    checks++;
    if (!ok) fail(text);
  endfunction

  function automatic int unsigned random32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[63:32];
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'(random32() % (high - low + 1));
  endfunction

  // the ports draw from their own stream, so the stimulus of a seed does not depend on process order
  function automatic int port_range(int low, int high);
    port_state ^= port_state << 13;
    port_state ^= port_state >> 7;
    port_state ^= port_state << 17;
    return low + int'(port_state[63:32] % (high - low + 1));
  endfunction

  function automatic int wrap(int phase);
    return ((phase % SAMPLES_PER_MS) + SAMPLES_PER_MS) % SAMPLES_PER_MS;
  endfunction

  function automatic bit next_ready(int percent, inout int stall);
    if (stall > 0) begin
      stall--;
      return 1'b0;
    end
    if (stall_rate > 0 && port_range(0, 999) < stall_rate) begin
      stall = port_range(1, stall_longest);
      return 1'b0;
    end
    return port_range(0, 99) < percent;
  endfunction

  function automatic string describe(int id);
    return $sformatf("command %0d (%s: slot %0d, M %0d, s0 %0d, dc %0d, IF step 0x%08x)", id, command_name[id],
                     command_slot[id], command_m[id], command_start[id], command_doppler[id], command_if_step[id]);
  endfunction

  function automatic longint last_event_cycle();
    return last_result_cycle > last_grant_cycle + READ_DELAY ? last_result_cycle : last_grant_cycle + READ_DELAY;
  endfunction

  function automatic bit slot_pending(int slot);
    foreach (pending[i]) if (command_slot[pending[i]] == slot) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int largest_m();
    int m = 0;
    foreach (pending[i]) if (command_m[pending[i]] > m) m = command_m[pending[i]];
    return m;
  endfunction

  // The placed tap is a reference only where the chip edges of the signal and of the replica fall on or
  // just before whole samples for all M ms (no negative code Doppler, less than a sample of drift), and
  // where s0 + j stays below 16,368 or dc is 0, because past the wrap the replica moves by
  // 16,368 (R - 2^28) / R samples. Elsewhere the winner can move by one tap.
  function automatic int placed_tap(int start, int tap, int dc, int row, int m);
    return (dc >= 0 && dc + row - 1 >= 0 && dc * m < 250 && (dc == 0 || start + tap < SAMPLES_PER_MS)) ? tap : -1;
  endfunction

  // a command and its expected result; row and tap are those of the placed signal, -1 for none
  function automatic int prepare(string name, int slot, int m, int start, int doppler, int if_step,
                                 int row = -1, int tap = -1);
    int id = next_command % COMMANDS;
    longint peak;
    int best_tap;
    int best_row;
    next_command++;
    command_name[id] = name;
    command_slot[id] = slot;
    command_m[id] = m;
    command_start[id] = start;
    command_doppler[id] = doppler;
    command_if_step[id] = if_step;
    truth_row[id] = row;
    truth_tap[id] = tap;
    if (tb_fine_expect(slot, m, start, doppler, if_step, peak, best_tap, best_row) == 0) begin
      fail($sformatf("tb: the model refused %s", describe(id)));
      peak = -1;
    end
    expect_peak[id] = peak;
    expect_tap[id] = best_tap;
    expect_row[id] = best_row;
    for (int r = 0; r < FINE_ROWS; r++)
      for (int t = 0; t < FINE_TAPS; t++) expect_sums[id][r*FINE_TAPS+t] = tb_fine_cell(r, t);
    if (row >= 0 && (best_row != row || (tap >= 0 && best_tap != tap)))
      fail($sformatf("tb: the model puts the signal of %s at row %0d tap %0d, not at row %0d tap %0d",
                     describe(id), best_row, best_tap, row, tap));
    return id;
  endfunction

  task automatic offer_junk();
    s_cmd_slot = SLOT_W'(random32());
    s_cmd_m = M_W'(random32());
    s_cmd_start = CODE_PHASE_SAMPLE_W'(random32());
    s_cmd_doppler = DOPPLER_W'(random32());
    s_cmd_if_step = random32();
  endtask

  // inputs change at the falling edge, away from the sampling edge
  task automatic offer(int id);
    offered = id;
    s_cmd_valid = 1'b1;
    s_cmd_slot = SLOT_W'(command_slot[id]);
    s_cmd_m = M_W'(command_m[id]);
    s_cmd_start = CODE_PHASE_SAMPLE_W'(command_start[id]);
    s_cmd_doppler = DOPPLER_W'(command_doppler[id]);
    s_cmd_if_step = command_if_step[id];
  endtask

  task automatic wait_accepted(int id, int count_before);
    int waited = 0;
    while (accepted == count_before && waited < 2000000) begin
      @(negedge clk);
      waited++;
    end
    check(accepted != count_before, $sformatf("%s not accepted after %0d cycles", describe(id), waited));
    s_cmd_valid = 1'b0;
    offered = -1;
    offer_junk();
  endtask

  task automatic issue(int id);
    int count_before = accepted;
    @(negedge clk);
    command_chained[id] = 1'b0;
    offer(id);
    wait_accepted(id, count_before);
  endtask

  // each command offered in the cycle after the one before it was accepted
  task automatic issue_chain(int ids[$]);
    int count_before;
    int waited;
    @(negedge clk);
    foreach (ids[i]) begin
      count_before = accepted;
      command_chained[ids[i]] = i > 0;
      offer(ids[i]);
      waited = 0;
      while (accepted == count_before && waited < 2000000) begin
        @(negedge clk);
        waited++;
      end
      check(accepted != count_before, $sformatf("%s not accepted after %0d cycles", describe(ids[i]), waited));
    end
    s_cmd_valid = 1'b0;
    offered = -1;
    offer_junk();
  endtask

  task automatic wait_results();
    int waited = 0;
    while (pending.size() > 0 && waited < 4000000) begin
      @(negedge clk);
      waited++;
    end
    check(pending.size() == 0, $sformatf("%0d results missing after %0d cycles", pending.size(), waited));
    waited = 0;
    while ((m_snap_valid === 1'b1 || m_code_valid === 1'b1) && waited < 1000000) begin
      @(negedge clk);
      waited++;
    end
    while (busy !== 1'b0 && cycle - last_event_cycle() <= longint'(IDLE_LIMIT)) @(negedge clk);
    check(busy === 1'b0, $sformatf("busy %b %0d cycles after the last result or read", busy, cycle - last_event_cycle()));
  endtask

  task automatic set_policy(int snap, int code, int result, int rate, int longest);
    snap_percent = snap;
    code_percent = code;
    result_percent = result;
    stall_rate = rate;
    stall_longest = longest;
    snap_stall = 0;
    code_stall = 0;
    result_stall = 0;
    free_policy = snap == 100 && code == 100 && result == 100 && rate == 0;
  endtask

  // memories, result ready and the checks of every port
  always @(posedge clk) begin
    cycle <= cycle + 1;

    if (rst_n && $isunknown({busy, s_cmd_ready, m_res_valid, m_snap_valid, m_code_valid}))
      fail("busy, s_cmd_ready, m_res_valid, m_snap_valid or m_code_valid unknown");

    if (!rst_n || flush) begin
      flushed += pending.size();
      pending.delete();
      last_result = -1;
      dump_queue.delete();
      dump_count = 0;
      foreach (dump_sums[c]) dump_sums[c] = 0;
      if (rst_n && s_cmd_valid && s_cmd_ready) fail("a command was accepted while flush was high");
    end

    // command acceptance
    if (rst_n && !flush && s_cmd_valid && s_cmd_ready) begin
      if (offered < 0) fail("tb: a command was accepted that the driver did not offer");
      else begin
        command_timed[offered] = free_policy;
        command_idle_start[offered] = pending.size() == 0;
        accept_cycle[offered] = cycle;
        result_cycle[offered] = -1;
        cells_complete[offered] = 1'b0;
        if (command_chained[offered] && last_accepted >= 0 && free_policy && command_timed[last_accepted])
          time_accept(offered, last_accepted);
        pending.push_back(offered);
        dump_queue.push_back(offered);
        last_accepted = offered;
      end
      accepted++;
    end

    // accumulators at the end of every millisecond
    if (rst_n && !flush && dut.u_fine_checker.dump === 1'b1) begin
      if (dump_queue.size() == 0) fail("accumulator dump with no command pending");
      else collect_dump();
    end

    // busy while a command is held
    if (rst_n && !flush && pending.size() > 0 && cycle - accept_cycle[pending[0]] >= 2)
      check(busy === 1'b1, $sformatf("busy low while %s is pending", describe(pending[0])));

    // a request waiting for ready keeps its address, and may outlive its command
    if (rst_n && !flush && !last_flush && snap_waiting)
      check(m_snap_valid === 1'b1 && {m_snap_bank, m_snap_addr} === snap_held,
            "snapshot request changed or withdrawn before its grant");
    if (rst_n && !flush && !last_flush && code_waiting)
      check(m_code_valid === 1'b1 && {m_code_slot, m_code_word} === code_held,
            "code request changed or withdrawn before its grant");

    // new requests only for a pending command, within its banks and slot
    if (rst_n && !flush && cycle - flush_fall_cycle > longint'(FLUSH_LIMIT)) begin
      if (m_snap_valid === 1'b1 && !snap_waiting) begin
        if (pending.size() == 0) fail($sformatf("snapshot request (bank %0d) with no command pending", m_snap_bank));
        else check(!$isunknown({m_snap_bank, m_snap_addr}) && int'(m_snap_bank) < largest_m(),
                   $sformatf("snapshot request to bank %0d for M %0d", m_snap_bank, largest_m()));
      end
      if (m_code_valid === 1'b1 && !code_waiting) begin
        if (pending.size() == 0) fail($sformatf("code request (slot %0d) with no command pending", m_code_slot));
        else check(!$isunknown({m_code_slot, m_code_word}) && slot_pending(int'(m_code_slot)),
                   $sformatf("code request to slot %0d, not the slot of a pending command", m_code_slot));
      end
    end

    // a unit with a request out must not have its clock stopped
    if (rst_n && !flush && (m_snap_valid === 1'b1 || m_code_valid === 1'b1))
      check(busy === 1'b1, "busy low with a read request valid");
    if (rst_n && !flush && pending.size() == 0 && (snap_waiting || code_waiting) && verbose)
      $display("cycle %0d: a %s request is held with no command pending", cycle, snap_waiting ? "snapshot" : "code");

    snap_waiting = rst_n && m_snap_valid === 1'b1 && !m_snap_ready;
    code_waiting = rst_n && m_code_valid === 1'b1 && !m_code_ready;
    snap_held = {m_snap_bank, m_snap_addr};
    code_held = {m_code_slot, m_code_word};

    // snapshot read port
    s_snap_rvalid <= snap_pipe_valid[READ_DELAY-2];
    if (snap_pipe_valid[READ_DELAY-2])
      s_snap_rdata <= {tb_fine_snap_half(snap_pipe_bank[READ_DELAY-2], snap_pipe_addr[READ_DELAY-2], 1),
                       tb_fine_snap_half(snap_pipe_bank[READ_DELAY-2], snap_pipe_addr[READ_DELAY-2], 0)};
    else s_snap_rdata <= {port_range(0, -1), port_range(0, -1), port_range(0, -1), port_range(0, -1)};
    for (int i = READ_DELAY - 2; i > 0; i--) begin
      snap_pipe_valid[i] = snap_pipe_valid[i-1];
      snap_pipe_bank[i] = snap_pipe_bank[i-1];
      snap_pipe_addr[i] = snap_pipe_addr[i-1];
    end
    snap_pipe_valid[0] = rst_n && m_snap_valid === 1'b1 && m_snap_ready;
    snap_pipe_bank[0] = int'(m_snap_bank);
    snap_pipe_addr[0] = int'(m_snap_addr);
    snap_reads += snap_pipe_valid[0];
    if (snap_pipe_valid[0]) last_grant_cycle = cycle;
    m_snap_ready <= next_ready(snap_percent, snap_stall);

    // code read port
    s_code_rvalid <= code_pipe_valid[READ_DELAY-2];
    if (code_pipe_valid[READ_DELAY-2])
      s_code_rdata <= tb_fine_code_word(code_pipe_slot[READ_DELAY-2], code_pipe_word[READ_DELAY-2]);
    else s_code_rdata <= port_range(0, -1);
    for (int i = READ_DELAY - 2; i > 0; i--) begin
      code_pipe_valid[i] = code_pipe_valid[i-1];
      code_pipe_slot[i] = code_pipe_slot[i-1];
      code_pipe_word[i] = code_pipe_word[i-1];
    end
    code_pipe_valid[0] = rst_n && m_code_valid === 1'b1 && m_code_ready;
    code_pipe_slot[0] = int'(m_code_slot);
    code_pipe_word[0] = int'(m_code_word);
    code_reads += code_pipe_valid[0];
    if (code_pipe_valid[0]) last_grant_cycle = cycle;
    m_code_ready <= next_ready(code_percent, code_stall);

    // result port
    if (rst_n && !flush && !last_flush && last_valid && !last_ready)
      check(m_res_valid === 1'b1 && m_res_peak === last_peak && m_res_tap === last_tap && m_res_row === last_row,
            "result changed or withdrawn before m_res_ready");
    if (rst_n && !flush && m_res_valid === 1'b1 && pending.size() > 0 && !last_valid) begin
      result_cycle[pending[0]] = cycle;
      if (command_timed[pending[0]]) time_result(pending[0]);
    end
    if (rst_n && !flush && m_res_valid === 1'b1 && m_res_ready) begin
      if (pending.size() == 0) fail("result with no command pending");
      else begin
        last_result = pending[0];
        check_result(pending.pop_front());
      end
      last_result_cycle = cycle;
    end
    last_valid = rst_n && m_res_valid === 1'b1;
    last_ready = m_res_ready;
    last_peak = m_res_peak;
    last_tap = m_res_tap;
    last_row = m_res_row;
    result_wait = rst_n && m_res_valid === 1'b1 && !m_res_ready ? result_wait + 1 : 0;
    result_draw = next_ready(result_percent, result_stall);
    m_res_ready <= result_wait >= RESULT_HOLD_LIMIT || (!result_block && result_draw);

    if (last_flush && !flush) flush_fall_cycle = cycle;
    last_flush = flush;
  end

  function automatic void keep_figure(longint value, inout longint low, inout longint high, inout int count);
    if (value < low) low = value;
    if (value > high) high = value;
    count++;
  endfunction

  function automatic void show_figure(string what, longint low, longint high, int count);
    if (count == 0) $display("tb_fine: %s: not timed", what);
    else $display("tb_fine: %s: M x %0d + %0d to %0d cycles over %0d commands", what, MS_CYCLES, low, high, count);
  endfunction

  // a chained command is accepted once the last sample of the command before it has been taken
  function automatic void time_accept(int id, int previous);
    longint excess = cycle - accept_cycle[previous] - longint'(command_m[previous]) * MS_CYCLES;
    keep_figure(excess, next_accept_low, next_accept_high, next_accept_count);
    check(excess >= 0 && excess <= NEXT_ACCEPT_SLACK,
          $sformatf("%s accepted %0d cycles after %s, %0d over M x %0d, expected 0 to %0d", describe(id),
                    cycle - accept_cycle[previous], describe(previous), excess, MS_CYCLES, NEXT_ACCEPT_SLACK));
  endfunction

  function automatic void time_result(int id);
    longint excess;
    if (command_idle_start[id]) begin
      excess = cycle - accept_cycle[id] - longint'(command_m[id]) * MS_CYCLES;
      keep_figure(excess, first_result_low, first_result_high, first_result_count);
      check(excess >= 0 && excess <= FIRST_RESULT_SLACK,
            $sformatf("%s: result %0d cycles after acceptance, %0d over M x %0d, expected 0 to %0d", describe(id),
                      cycle - accept_cycle[id], excess, MS_CYCLES, FIRST_RESULT_SLACK));
    end else if (last_result >= 0 && command_timed[last_result] && result_cycle[last_result] >= 0) begin
      excess = cycle - result_cycle[last_result] - longint'(command_m[id]) * MS_CYCLES;
      keep_figure(excess, next_result_low, next_result_high, next_result_count);
      check(excess <= NEXT_RESULT_SLACK,
            $sformatf("%s: result %0d cycles after the result of %s, %0d over M x %0d, expected at most %0d",
                      describe(id), cycle - result_cycle[last_result], describe(last_result), excess, MS_CYCLES,
                      NEXT_RESULT_SLACK));
    end
  endfunction

  function automatic void collect_dump();
    longint i_sum;
    longint q_sum;
    for (int c = 0; c < CELLS; c++) begin
      i_sum = longint'($signed(dut.u_fine_checker.acc_i[c*FINE_ACC_W+:FINE_ACC_W]));
      q_sum = longint'($signed(dut.u_fine_checker.acc_q[c*FINE_ACC_W+:FINE_ACC_W]));
      dump_sums[c] += i_sum * i_sum + q_sum * q_sum;
    end
    dump_count++;
    if (dump_count == command_m[dump_queue[0]]) begin
      seen_sums[dump_queue[0]] = dump_sums;
      cells_complete[dump_queue[0]] = 1'b1;
      void'(dump_queue.pop_front());
      dump_count = 0;
      foreach (dump_sums[c]) dump_sums[c] = 0;
    end
  endfunction

  function automatic void check_cells(int id);
    int differ = 0;
    checks++;
    if (!cells_complete[id]) begin
      fail($sformatf("%s: result before its %0d accumulator dumps", describe(id), command_m[id]));
      return;
    end
    for (int c = 0; c < CELLS; c++)
      if (seen_sums[id][c] != expect_sums[id][c]) begin
        if (differ < 3)
          fail($sformatf("%s: cell row %0d tap %0d sums to %0d at the dumps, expected %0d", describe(id),
                         c / FINE_TAPS, c % FINE_TAPS, seen_sums[id][c], expect_sums[id][c]));
        differ++;
      end
    if (differ > 3) fail($sformatf("%s: %0d of %0d cells differ", describe(id), differ, CELLS));
    cells_checked++;
  endfunction

  function automatic void check_result(int id);
    int seen_cell = int'(m_res_row) * FINE_TAPS + int'(m_res_tap);
    bit ok = !$isunknown({m_res_peak, m_res_tap, m_res_row}) && longint'(m_res_peak) == expect_peak[id] &&
             int'(m_res_tap) == expect_tap[id] && int'(m_res_row) == expect_row[id];
    checks++;
    results++;
    check_cells(id);
    if (!ok) begin
      fail($sformatf("%s: result peak %0d row %0d tap %0d, expected peak %0d row %0d tap %0d", describe(id),
                     m_res_peak, m_res_row, m_res_tap, expect_peak[id], expect_row[id], expect_tap[id]));
      if (int'(m_res_row) < FINE_ROWS && int'(m_res_tap) < FINE_TAPS)
        $display("  the model's sum at row %0d tap %0d is %0d", m_res_row, m_res_tap, expect_sums[id][seen_cell]);
    end
    if (truth_row[id] >= 0) begin
      truth_checked++;
      tap_checked += truth_tap[id] >= 0;
      check(int'(m_res_row) == truth_row[id] && (truth_tap[id] < 0 || int'(m_res_tap) == truth_tap[id]),
            $sformatf("%s: signal placed at row %0d tap %0d, result at row %0d tap %0d", describe(id),
                      truth_row[id], truth_tap[id], m_res_row, m_res_tap));
    end
    if (ok) winner_seen[expect_row[id]*FINE_TAPS+expect_tap[id]] = 1'b1;
    if (verbose)
      $display("%s: peak %0d row %0d tap %0d after %0d cycles", describe(id), m_res_peak, m_res_row, m_res_tap,
               cycle - accept_cycle[id]);
  endfunction

  // a signal in `banks` banks whose winner is row `row` (0 for e = -1) and tap `tap` of a command at dc
  task automatic place_signal(int banks, int prn, int start, int tap, int dc, int row, int if_step, real cn0);
    real intermediate = real'(longint'(if_step) & 64'hffff_ffff) * SAMPLE_RATE / 4294967296.0;
    tb_fine_snapshot_signal(banks, longint'(random32()), prn, wrap(start + tap), real'(dc + row - 1) * 250.0,
                            intermediate, cn0);
  endtask

  // flush now; command `next` is offered from the flush on, and must wait for the flush to end
  task automatic flush_now(string what, int next);
    int count_before;
    int waited = 0;
    int idle_after = -1;
    flush = 1'b1;
    count_before = accepted;
    command_chained[next] = 1'b0;
    offer(next);
    while (waited < FLUSH_LIMIT + 8) begin
      @(negedge clk);
      waited++;
      if (busy === 1'b0 && idle_after < 0) idle_after = waited;
      if (busy !== 1'b0 && idle_after >= 0) fail("busy rose again while flush was high");
    end
    check(idle_after >= 0 && idle_after <= FLUSH_LIMIT,
          $sformatf("busy still %b %0d cycles into the flush %s", busy, waited, what));
    flush = 1'b0;
    wait_accepted(next, count_before);
    $display("flush %s: idle after %0d cycles", what, idle_after);
  endtask

  task automatic flush_case(int id, int next, int run_cycles);
    issue(id);
    repeat (run_cycles) @(negedge clk);
    flush_now($sformatf("after %0d cycles of %s", run_cycles, describe(id)), next);
  endtask

  // two chained commands, flushed `delay` cycles after the second was accepted, while the result of
  // the first may still be on its way out
  task automatic flush_between(int first, int second, int next, int delay);
    issue_chain('{first, second});
    repeat (delay) @(negedge clk);
    flush_now($sformatf("%0d cycles after %s followed %s", delay, describe(second), describe(first)), next);
  endtask

  task automatic run_main();
    int id;
    int start;
    int dc;
    int row;
    int tap;
    int ids[$];
    int delays[4] = '{0, 1, 120, 400};

    // noise-free signals at a known cell
    set_policy(100, 100, 100, 0, 1);
    start = random_range(0, SAMPLES_PER_MS - 1);
    place_signal(1, 1, start, 17, 0, 1, IF_STEP_RESET, 0.0);
    issue(prepare("clean, M 1", SLOT_PRN1, 1, start, 0, IF_STEP_RESET, 1, placed_tap(start, 17, 0, 1, 1)));
    wait_results();

    set_policy(70, 60, 50, 2, 300);
    start = random_range(0, SAMPLES_PER_MS - 1);
    tap = random_range(0, FINE_TAPS - 1);
    place_signal(2, 7, start, tap, 20, 2, IF_STEP_RESET, 0.0);
    issue(prepare("clean, M 2", SLOT_PRN7, 2, start, 20, IF_STEP_RESET, 2, placed_tap(start, tap, 20, 2, 2)));
    issue(prepare("clean, M 1 other phase", SLOT_PRN7, 1, wrap(start + tap - 3), 21, IF_STEP_RESET, 1,
                  placed_tap(wrap(start + tap - 3), 3, 21, 1, 1)));
    wait_results();

    set_policy(100, 100, 100, 0, 1);
    start = random_range(0, SAMPLES_PER_MS - 1);
    tap = random_range(0, FINE_TAPS - 1);
    place_signal(4, 31, start, tap, -37, 0, 32'h3f00_0000, 0.0);
    issue(prepare("clean, M 4", SLOT_PRN31, 4, start, -37, 32'h3f00_0000, 0, placed_tap(start, tap, -37, 0, 4)));
    wait_results();

    // three candidates of one job back to back, as the sequencer issues them, then across the wrap
    for (int group = 0; group < 3; group++) begin
      if (group == 1) set_policy(60, 50, 60, 3, 400);
      else set_policy(100, 100, 100, 0, 1);
      start = group == 2 ? 16360 : random_range(0, SAMPLES_PER_MS - 1);
      dc = random_range(-40, 40);
      place_signal(4, 7, start, 17, dc, 1, IF_STEP_RESET, 46.0);
      ids.delete();
      ids.push_back(prepare($sformatf("chain %0d, signal", group), SLOT_PRN7, 4, start, dc, IF_STEP_RESET));
      ids.push_back(prepare($sformatf("chain %0d, next row", group), SLOT_PRN7, 4, wrap(start + 8), dc + 2,
                            IF_STEP_RESET));
      ids.push_back(prepare($sformatf("chain %0d, far cell", group), SLOT_PRN7, 4,
                            random_range(0, SAMPLES_PER_MS - 1), random_range(-40, 40), IF_STEP_RESET));
      ids.push_back(prepare($sformatf("chain %0d, M 1", group), SLOT_PRN7, 1, wrap(start - 9), dc - 2,
                            IF_STEP_RESET));
      ids.push_back(prepare($sformatf("chain %0d, M 3 at the wrap", group), SLOT_PRN7, 3,
                            SAMPLES_PER_MS - random_range(1, FINE_TAPS), dc, IF_STEP_RESET));
      issue_chain(ids);
      wait_results();
    end

    // noisy signal
    set_policy(60, 60, 60, 3, 500);
    start = random_range(0, SAMPLES_PER_MS - 1);
    dc = random_range(-40, 40);
    place_signal(4, 7, start, 17, dc, 1, IF_STEP_RESET, 48.0);
    issue(prepare("signal and noise, M 4", SLOT_PRN7, 4, start, dc, IF_STEP_RESET));
    issue(prepare("signal and noise, M 1", SLOT_PRN7, 1, wrap(start + 5), dc - 1, IF_STEP_RESET));
    wait_results();

    // noise alone, every code, M 1 to 4
    for (int group = 0; group < 2; group++) begin
      if (group == 0) set_policy(100, 100, 100, 0, 1);
      else set_policy(30, 40, 20, 5, 2000);
      tb_fine_snapshot_noise(BANKS, longint'(random32()), group);
      ids.delete();
      foreach (noise_slots[i])
        ids.push_back(prepare($sformatf("noise %0d", group), noise_slots[i], random_range(1, BANKS),
                              random_range(0, SAMPLES_PER_MS - 1), random_range(-148, 147), random32()));
      issue_chain(ids);
      wait_results();
    end

    // equal sums: a constant code gives every tap of a row the same sum
    set_policy(80, 80, 80, 1, 100);
    tb_fine_snapshot_noise(2, longint'(random32()), 1);
    issue(prepare("constant code, bits 0", SLOT_ZEROS, 2, random_range(0, SAMPLES_PER_MS - 1), 3, IF_STEP_RESET));
    issue(prepare("constant code, bits 1", SLOT_ONES, 1, random_range(0, SAMPLES_PER_MS - 1), -5, IF_STEP_RESET));
    wait_results();

    // window across the end of the code period
    foreach (wrap_starts[i]) begin
      set_policy(i % 2 == 1 ? 50 : 100, i % 2 == 1 ? 50 : 100, 100, 0, 1);
      tap = random_range(0, FINE_TAPS - 1);
      dc = (i % 3 == 0) ? 0 : random_range(-60, 60);
      row = (i % 3 == 0) ? 1 : random_range(0, 2);
      place_signal(2, 1, wrap_starts[i], tap, dc, row, IF_STEP_RESET, 0.0);
      issue(prepare($sformatf("wrap at s0 %0d", wrap_starts[i]), SLOT_PRN1, 1 + i % 2, wrap_starts[i], dc,
                    IF_STEP_RESET, row, placed_tap(wrap_starts[i], tap, dc, row, 1 + i % 2)));
      wait_results();
    end

    // Doppler at the ends of the search range, clean and noisy
    foreach (extreme_dopplers[i]) begin
      set_policy(80, 80, 80, 1, 50);
      start = random_range(0, SAMPLES_PER_MS - 1);
      tap = random_range(0, FINE_TAPS - 1);
      row = extreme_dopplers[i] < 0 ? 0 : 2;
      place_signal(2, 31, start, tap, extreme_dopplers[i], row, IF_STEP_RESET, i < 2 ? 0.0 : 52.0);
      issue(prepare($sformatf("Doppler %0d", extreme_dopplers[i]), SLOT_PRN31, 1 + i % 2, start,
                    extreme_dopplers[i], IF_STEP_RESET, i < 2 ? row : -1,
                    placed_tap(start, tap, extreme_dopplers[i], row, 1 + i % 2)));
      wait_results();
    end

    // M = 16: a clean signal chained with M = 1, then the largest sums a millisecond can give, a
    // sample of +3 against a constant code on a carrier of step 0, with either code sign
    set_policy(100, 100, 100, 0, 1);
    start = random_range(0, SAMPLES_PER_MS - 1);
    tap = random_range(2, FINE_TAPS - 1);
    place_signal(LONG_BANKS, 7, start, tap, 0, 1, IF_STEP_RESET, 0.0);
    issue_chain('{prepare("clean, M 16", SLOT_PRN7, 16, start, 0, IF_STEP_RESET, 1, placed_tap(start, tap, 0, 1, 16)),
                  prepare("clean, M 1 after M 16", SLOT_PRN7, 1, wrap(start + 2), 0, IF_STEP_RESET, 1,
                          placed_tap(wrap(start + 2), tap - 2, 0, 1, 1)),
                  prepare("M 16 after M 1", SLOT_PRN7, 16, wrap(start - 30), -1, IF_STEP_RESET)});
    wait_results();
    tb_fine_snapshot_constant(LONG_BANKS, SAMPLE_PLUS3);
    issue_chain('{prepare("largest sums, code bits 0, M 16", SLOT_ZEROS, 16, random_range(0, SAMPLES_PER_MS - 1), 0, 0),
                  prepare("largest sums, code bits 1, M 16", SLOT_ONES, 16, random_range(0, SAMPLES_PER_MS - 1), 0, 0)});
    wait_results();

    // results held back while the next command runs
    set_policy(90, 90, 100, 0, 1);
    tb_fine_snapshot_noise(2, longint'(random32()), 0);
    result_block = 1'b1;
    ids.delete();
    for (int i = 0; i < 3; i++)
      ids.push_back(prepare("result held", SLOT_RANDOM, 1 + i % 2, random_range(0, SAMPLES_PER_MS - 1),
                            random_range(-148, 147), random32()));
    issue_chain(ids);
    wait_results();
    result_block = 1'b0;
    set_policy(100, 100, 15, 3, 2000);
    ids.delete();
    for (int i = 0; i < 3; i++)
      ids.push_back(prepare("result ready rare", SLOT_PRN1, 1, random_range(0, SAMPLES_PER_MS - 1),
                            random_range(-10, 10), IF_STEP_RESET));
    issue_chain(ids);
    wait_results();

    // flush in mid-run, then clean commands
    set_policy(70, 70, 70, 1, 100);
    start = random_range(0, SAMPLES_PER_MS - 1);
    place_signal(2, 7, start, 9, 4, 2, IF_STEP_RESET, 0.0);
    id = prepare("flushed", SLOT_PRN7, 2, start, 4, IF_STEP_RESET, 2, placed_tap(start, 9, 4, 2, 2));
    flush_case(id, prepare("offered during the flush", SLOT_PRN7, 2, start, 4, IF_STEP_RESET, 2,
                           placed_tap(start, 9, 4, 2, 2)), random_range(100, 20000));
    wait_results();
    id = prepare("flushed early", SLOT_PRN7, 1, start, 4, IF_STEP_RESET, 2, placed_tap(start, 9, 4, 2, 1));
    flush_case(id, prepare("offered during the flush", SLOT_PRN7, 1, wrap(start + 2), 3, IF_STEP_RESET, 2,
                           placed_tap(wrap(start + 2), 7, 3, 2, 1)), random_range(0, 40));
    wait_results();

    // flush between two chained commands, with the first result taken at once or held
    foreach (delays[i]) begin
      if (i % 2 == 0) set_policy(100, 100, 100, 0, 1);
      else set_policy(80, 80, 100, 0, 1);
      result_block = i >= 2;
      flush_between(prepare("before the flush", SLOT_PRN7, 1, start, 4, IF_STEP_RESET, 2, placed_tap(start, 9, 4, 2, 1)),
                    prepare("flushed while the first drains", SLOT_PRN7, 1 + i % 2, wrap(start + 1), 4, IF_STEP_RESET),
                    prepare("after the flush", SLOT_PRN7, 2, wrap(start - 3), 4, IF_STEP_RESET, 2,
                            placed_tap(wrap(start - 3), 12, 4, 2, 2)),
                    delays[i] + random_range(0, 3));
      result_block = 1'b0;
      wait_results();
    end
  endtask

  // every one of the 105 cells wins once: one signal, commands moved around it
  task automatic run_sweep();
    int delay = random_range(FINE_TAPS, SAMPLES_PER_MS - 1);
    int doppler = random_range(2, 20);
    int ids[$];
    set_policy(80, 80, 60, 1, 200);
    tb_fine_snapshot_signal(1, longint'(random32()), 7, delay, real'(doppler) * 250.0, 4.092e6, 0.0);
    for (int row = 0; row < FINE_ROWS; row++)
      for (int tap = 0; tap < FINE_TAPS; tap++)
        ids.push_back(prepare($sformatf("sweep row %0d tap %0d", row, tap), SLOT_PRN7, 1, wrap(delay - tap),
                              doppler - (row - 1), IF_STEP_RESET, row,
                              placed_tap(wrap(delay - tap), tap, doppler - (row - 1), row, 1)));
    issue_chain(ids);
    wait_results();
  endtask

  // Doppler at the ends of the 16-bit command field, beyond the search range
  task automatic run_range();
    set_policy(100, 100, 100, 0, 1);
    tb_fine_snapshot_noise(2, longint'(random32()), 0);
    foreach (range_dopplers[i])
      issue(prepare($sformatf("Doppler field %0d", range_dopplers[i]), SLOT_PRN1, 1 + i % 2,
                    random_range(0, SAMPLES_PER_MS - 1), range_dopplers[i], random32()));
    wait_results();
  endtask

  // watchdog
  initial begin
    longint limit;
    limit = 8000000;
    void'($value$plusargs("max_cycles=%d", limit));
    wait (cycle >= limit);
    $fatal(1, "tb_fine: no end after %0d cycles", limit);
  end

  initial begin
    int unsigned seed;
    int covered;
    string out_dir;
    covered = 0;
    out_dir = ".";
    if (!$value$plusargs("tb_seed=%d", seed)) seed = $urandom;
    rng_state = {seed, ~seed} | 64'h1;
    port_state = {~seed, seed} | 64'h1;
    verbose = $test$plusargs("verbose");
    void'($value$plusargs("out_dir=%s", out_dir));
    if ($test$plusargs("waves")) begin
      $dumpfile({out_dir, "/waves.fst"});
      $dumpvars(0, tb_fine);
    end
    $display("tb_fine: seed %0d (+tb_seed=%0d repeats the stimulus)", seed, seed);

    tb_fine_code_gold(SLOT_PRN1, 1);
    tb_fine_code_gold(SLOT_PRN7, 7);
    tb_fine_code_gold(SLOT_PRN31, 31);
    tb_fine_code_fill(SLOT_RANDOM, 2, longint'(seed));
    tb_fine_code_fill(SLOT_ZEROS, 0, longint'(seed) + 1);
    tb_fine_code_fill(SLOT_ONES, 1, longint'(seed) + 2);
    offer_junk();

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    check(busy === 1'b0 && m_res_valid === 1'b0, "busy or m_res_valid after reset");

    if ($test$plusargs("sweep")) run_sweep();
    else if ($test$plusargs("range")) run_range();
    else run_main();

    repeat (20) @(negedge clk);
    check(results + flushed == next_command,
          $sformatf("%0d commands, %0d results, %0d flushed", next_command, results, flushed));
    foreach (winner_seen[i]) covered += winner_seen[i];
    $display("tb_fine: %0d commands, %0d results checked, %0d against the placed row and %0d of them also its tap, %0d flushed",
             next_command, results, truth_checked, tap_checked, flushed);
    $display("tb_fine: all %0d cells of %0d results checked at the accumulator dumps", CELLS, cells_checked);
    $display("tb_fine: %0d distinct winning cells, %0d snapshot and %0d code reads, %0d checks, %0d errors", covered,
             snap_reads, code_reads, checks, errors);
    show_figure("first result after acceptance", first_result_low, first_result_high, first_result_count);
    show_figure("chained command accepted after the one before", next_accept_low, next_accept_high,
                next_accept_count);
    show_figure("chained result after the one before", next_result_low, next_result_high, next_result_count);
    if ($test$plusargs("sweep")) check(covered == CELLS, $sformatf("the sweep won %0d of %0d cells", covered, CELLS));
    else check(first_result_count > 0, "no command was timed");
    if (!$test$plusargs("sweep") && !$test$plusargs("range"))
      check(next_accept_count > 0 && next_result_count > 0, "no chained command was timed");
    if (errors > 0) $fatal(1, "tb_fine: FAILED with %0d errors", errors);
    $display("tb_fine: PASSED");
    $finish;
  end

endmodule
