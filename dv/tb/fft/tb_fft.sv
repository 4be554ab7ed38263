module tb_fft;

  `include "sacq_defs.vh"

  import "DPI-C" function void tb_fft_model_input(input int index, input int re, input int im);
  import "DPI-C" function int tb_fft_model_run(input int schedule, input int inverse);
  import "DPI-C" function void tb_fft_model_output(input int position, output int re, output int im);

  localparam integer N = FFT_N;
  localparam integer SLOTS = 8;
  localparam integer FLUSH_LIMIT = 2200;
  localparam integer IDLE_LIMIT = 16;
  localparam integer WAKE_LIMIT = 4096;
  localparam integer PRINT_LIMIT = 30;
  localparam real ROOT2 = 1.4142135623730951;
  // largest twiddle error |W' - W| over the table, as a fraction of full scale
  localparam real TWIDDLE_ERROR = 0.70711 / 32768.0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;
  logic sleep = 1'b0;
  wire awake;
  wire busy;
  logic s_valid = 1'b0;
  logic s_first = 1'b0;
  logic [DATA_W-1:0] s_re = '0;
  logic [DATA_W-1:0] s_im = '0;
  logic [TAG_W-1:0] s_tag = '0;
  logic s_inverse = 1'b0;
  logic [SCHEDULE_W-1:0] s_schedule = '0;
  wire m_forward_valid;
  wire m_forward_first;
  wire m_forward_last;
  wire [FFT_LOG2-1:0] m_forward_index;
  wire [DATA_W-1:0] m_forward_re;
  wire [DATA_W-1:0] m_forward_im;
  wire [TAG_W-1:0] m_forward_tag;
  wire m_forward_sat;
  wire m_inverse_valid;
  wire m_inverse_first;
  wire m_inverse_last;
  wire [FFT_LOG2-1:0] m_inverse_index;
  wire [DATA_W-1:0] m_inverse_re;
  wire [DATA_W-1:0] m_inverse_im;
  wire [TAG_W-1:0] m_inverse_tag;
  wire m_inverse_sat;

  sacq_fft dut (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .sleep(sleep),
      .awake(awake),
      .busy(busy),
      .s_valid(s_valid),
      .s_first(s_first),
      .s_re(s_re),
      .s_im(s_im),
      .s_tag(s_tag),
      .s_inverse(s_inverse),
      .s_schedule(s_schedule),
      .m_forward_valid(m_forward_valid),
      .m_forward_first(m_forward_first),
      .m_forward_last(m_forward_last),
      .m_forward_index(m_forward_index),
      .m_forward_re(m_forward_re),
      .m_forward_im(m_forward_im),
      .m_forward_tag(m_forward_tag),
      .m_forward_sat(m_forward_sat),
      .m_inverse_valid(m_inverse_valid),
      .m_inverse_first(m_inverse_first),
      .m_inverse_last(m_inverse_last),
      .m_inverse_index(m_inverse_index),
      .m_inverse_re(m_inverse_re),
      .m_inverse_im(m_inverse_im),
      .m_inverse_tag(m_inverse_tag),
      .m_inverse_sat(m_inverse_sat)
  );

  // the output is checked as one stream, the set giving each frame's direction
  wire m_valid = m_forward_valid || m_inverse_valid;
  wire m_inverse = m_inverse_valid;
  wire m_first = m_inverse_valid ? m_inverse_first : m_forward_first;
  wire m_last = m_inverse_valid ? m_inverse_last : m_forward_last;
  wire [FFT_LOG2-1:0] m_index = m_inverse_valid ? m_inverse_index : m_forward_index;
  wire [DATA_W-1:0] m_re = m_inverse_valid ? m_inverse_re : m_forward_re;
  wire [DATA_W-1:0] m_im = m_inverse_valid ? m_inverse_im : m_forward_im;
  wire [TAG_W-1:0] m_tag = m_inverse_valid ? m_inverse_tag : m_forward_tag;
  wire m_sat = m_inverse_valid ? m_inverse_sat : m_forward_sat;

  always #1 clk = ~clk;

  // frame store, a ring of slots
  int in_re[SLOTS][N];
  int in_im[SLOTS][N];
  int expect_re[SLOTS][N];
  int expect_im[SLOTS][N];
  int out_re[SLOTS][N];
  int out_im[SLOTS][N];
  int frame_schedule[SLOTS];
  bit frame_inverse[SLOTS];
  bit frame_sat[SLOTS];
  logic [TAG_W-1:0] frame_tag[SLOTS];
  int frame_number[SLOTS];
  string frame_name[SLOTS];
  bit frame_done[SLOTS];
  int frame_mismatches[SLOTS];

  // scoreboard
  int driven[$];
  int inflight[$];
  longint entry_cycle[$];
  longint cycle = 0;
  longint latency = -1;
  bit out_active = 1'b0;
  int out_slot = 0;
  int out_position = 0;
  int in_count = 0;
  bit in_active = 1'b0;

  // accounting
  int errors = 0;
  int checks = 0;
  int frames_sent = 0;
  int frames_checked = 0;
  int frames_flushed = 0;
  int frames_saturated = 0;
  int frames_inverse = 0;
  int round_trips = 0;
  int samples_checked = 0;
  int next_frame = 0;
  int next_slot = 0;

  // case tables
  int impulse_positions[8] = '{0, 1, 2, 1023, 1024, 2047, -1, -1};
  real tone_bins[8] = '{0.0, 1.0, 100.0, 1023.0, 1024.0, 2047.0, 37.5, 611.25};
  int schedule_mixes[6] = '{'h000, 'h7ff, 'h03f, 'h555, 'h2aa, 'h7c0};

  longint unsigned rng_state;
  int dump_file = 0;
  bit verbose = 1'b0;
  string out_dir = ".";

  function automatic void fail(string text);
    errors++;
    if (errors <= PRINT_LIMIT) $display("ERROR at cycle %0d: %s", cycle, text);
    else if (errors == PRINT_LIMIT + 1) $display("ERROR: further errors are counted but not printed");
  endfunction

  function automatic void check(bit ok, string text);
    checks++;
    if (!ok) fail(text);
  endfunction

  // xorshift generator
  function automatic int unsigned random32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[63:32];
  endfunction

  function automatic bit random_bit();
    return random32() >= 32'h8000_0000;
  endfunction

  function automatic int random_schedule();
    return int'(random32() % 2048);
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'(random32() % (high - low + 1));
  endfunction

  function automatic int bit_reverse(int value);
    int result = 0;
    for (int b = 0; b < FFT_LOG2; b++) result |= ((value >> b) & 1) << (FFT_LOG2 - 1 - b);
    return result;
  endfunction

  function automatic int popcount(int value);
    int count = 0;
    for (int b = 0; b < SCHEDULE_W; b++) count += (value >> b) & 1;
    return count;
  endfunction

  function automatic int clamp16(int value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return value;
  endfunction

  function automatic int signed16(logic [DATA_W-1:0] value);
    return int'($signed(value));
  endfunction

  // bound on the frame's l2 error norm after one pass: every butterfly stage scales the
  // norm by sqrt(2) or 1/sqrt(2), and each rounding adds at most 0.5 per rail
  function automatic void pass_bound(int schedule, inout real signal, inout real error);
    real rounding = 0.70711 * $sqrt(real'(N));
    for (int s = 0; s < FFT_LOG2; s++) begin
      if (((schedule >> s) & 1) == 1) begin
        signal = signal / ROOT2 + rounding;
        error = error / ROOT2 + rounding;
      end else begin
        signal = signal * ROOT2;
        error = error * ROOT2;
      end
      if (s % 2 == 1 && s < FFT_LOG2 - 1) begin
        error = error * (1.0 + TWIDDLE_ERROR) + rounding + TWIDDLE_ERROR * signal;
        signal = signal * (1.0 + TWIDDLE_ERROR) + rounding;
      end
    end
  endfunction

  // stimulus
  function automatic void fill_random(int slot, int amplitude);
    for (int k = 0; k < N; k++) begin
      in_re[slot][k] = clamp16(random_range(-amplitude, amplitude));
      in_im[slot][k] = clamp16(random_range(-amplitude, amplitude));
    end
  endfunction

  function automatic void fill_constant(int slot, int re, int im);
    for (int k = 0; k < N; k++) begin
      in_re[slot][k] = re;
      in_im[slot][k] = im;
    end
  endfunction

  function automatic void fill_impulse(int slot, int position, int re, int im);
    fill_constant(slot, 0, 0);
    in_re[slot][position] = re;
    in_im[slot][position] = im;
  endfunction

  function automatic void fill_tone(int slot, real bin, real amplitude, bit complex_tone, real phase);
    real angle;
    for (int k = 0; k < N; k++) begin
      angle = 6.283185307179586 * bin * real'(k) / real'(N) + phase;
      in_re[slot][k] = clamp16(int'($rtoi(amplitude * $cos(angle) + (amplitude * $cos(angle) < 0 ? -0.5 : 0.5))));
      in_im[slot][k] = complex_tone ?
          clamp16(int'($rtoi(amplitude * $sin(angle) + (amplitude * $sin(angle) < 0 ? -0.5 : 0.5)))) : 0;
    end
  endfunction

  function automatic void fill_alternate(int slot, int high, int low);
    for (int k = 0; k < N; k++) begin
      in_re[slot][k] = (k % 2 == 1) ? low : high;
      in_im[slot][k] = (k % 3 != 0) ? high : low;
    end
  endfunction

  function automatic int take_slot();
    int slot = next_slot;
    next_slot = (next_slot + 1) % SLOTS;
    return slot;
  endfunction

  // expected output of a filled slot
  function automatic void prepare(int slot, string name, int schedule, bit inverse);
    int re;
    int im;
    for (int k = 0; k < N; k++) tb_fft_model_input(k, in_re[slot][k], in_im[slot][k]);
    frame_sat[slot] = tb_fft_model_run(schedule, int'(inverse)) != 0;
    for (int p = 0; p < N; p++) begin
      tb_fft_model_output(p, re, im);
      expect_re[slot][p] = re;
      expect_im[slot][p] = im;
    end
    frame_schedule[slot] = schedule;
    frame_inverse[slot] = inverse;
    frame_tag[slot] = TAG_W'(random32());
    frame_number[slot] = next_frame;
    frame_name[slot] = name;
    frame_done[slot] = 1'b0;
    frame_mismatches[slot] = 0;
    next_frame++;
  endfunction

  function automatic string describe(int slot);
    return $sformatf("frame %0d (%s, schedule 0x%03x, %s)", frame_number[slot], frame_name[slot],
                     frame_schedule[slot], frame_inverse[slot] ? "inverse" : "forward");
  endfunction

  // Inputs change at the falling edge, away from the sampling edge. Between
  // samples they keep the last sample, as a producer must.
  task automatic idle(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      s_valid = 1'b0;
    end
  endtask

  // the descriptor is valid with s_first only, so it carries junk elsewhere
  task automatic drive(int slot, int count);
    for (int k = 0; k < count; k++) begin
      @(negedge clk);
      if (k == 0) driven.push_back(slot);
      s_valid = 1'b1;
      s_first = (k == 0);
      s_re = DATA_W'(in_re[slot][k]);
      s_im = DATA_W'(in_im[slot][k]);
      s_tag = (k == 0) ? frame_tag[slot] : TAG_W'(random32());
      s_inverse = (k == 0) ? frame_inverse[slot] : random_bit();
      s_schedule = (k == 0) ? SCHEDULE_W'(frame_schedule[slot]) : SCHEDULE_W'(random32());
    end
  endtask

  task automatic send(int slot, int gap);
    if (gap > 0) idle(gap);
    if (verbose) $display("cycle %0d: %s", cycle, describe(slot));
    drive(slot, N);
    frames_sent++;
  endtask

  function automatic int random_gap();
    int pick = random_range(0, 99);
    if (pick < 70) return 0;
    if (pick < 90) return random_range(1, 20);
    return random_range(100, 3000);
  endfunction

  function automatic int random_amplitude();
    case (random_range(0, 3))
      0: return random_range(1, 64);
      1: return random_range(100, 2000);
      2: return random_range(2000, 12000);
      default: return 32767;
    endcase
  endfunction

  task automatic wait_done(int slot);
    int limit = 4 * N + 4 * (latency > 0 ? int'(latency) : 4 * N);
    idle(1);
    while (!frame_done[slot] && limit > 0) begin
      @(posedge clk);
      limit--;
    end
    check(frame_done[slot], $sformatf("%s never left the transform", describe(slot)));
  endtask

  task automatic wait_drained();
    int limit = 3 * N + 3 * (latency > 0 ? int'(latency) : 4 * N);
    idle(1);
    while ((inflight.size() > 0 || driven.size() > 0 || out_active) && limit > 0) begin
      @(posedge clk);
      limit--;
    end
    check(inflight.size() == 0 && !out_active, $sformatf("%0d frames still in flight after the drain limit",
                                                           inflight.size()));
  endtask

  // forward then inverse, whose output must return the input within the bound of both schedules
  task automatic round_trip(int forward_schedule, int inverse_schedule, int amplitude, string name);
    int forward = take_slot();
    int inverse = take_slot();
    int gain_shift = FFT_LOG2 - popcount(forward_schedule) - popcount(inverse_schedule);
    real signal = 0.0;
    real error = 0.0;
    real difference = 0.0;
    real worst = 0.0;
    real ideal_re;
    real ideal_im;
    real delta;
    int n;

    fill_random(forward, amplitude);
    prepare(forward, {name, " forward"}, forward_schedule, 1'b0);
    check(!frame_sat[forward], $sformatf("%s: stimulus saturates the forward frame", name));
    send(forward, 0);
    wait_done(forward);

    for (int k = 0; k < N; k++) begin
      in_re[inverse][k] = out_re[forward][bit_reverse(k)];
      in_im[inverse][k] = out_im[forward][bit_reverse(k)];
    end
    prepare(inverse, {name, " inverse"}, inverse_schedule, 1'b1);
    check(!frame_sat[inverse], $sformatf("%s: stimulus saturates the inverse frame", name));
    send(inverse, random_range(0, 20));
    wait_done(inverse);

    for (int k = 0; k < N; k++)
      signal += real'(in_re[forward][k]) ** 2 + real'(in_im[forward][k]) ** 2;
    signal = $sqrt(signal);
    pass_bound(forward_schedule, signal, error);
    pass_bound(inverse_schedule, signal, error);

    for (int p = 0; p < N; p++) begin
      n = bit_reverse(p);
      ideal_re = real'(in_re[forward][n]) * (2.0 ** gain_shift);
      ideal_im = real'(in_im[forward][n]) * (2.0 ** gain_shift);
      delta = (real'(out_re[inverse][p]) - ideal_re) ** 2 + (real'(out_im[inverse][p]) - ideal_im) ** 2;
      difference += delta;
      if ($sqrt(delta) > worst) worst = $sqrt(delta);
    end
    difference = $sqrt(difference);
    check(difference <= error,
          $sformatf("%s: round trip error norm %0.1f exceeds the bound %0.1f (worst sample %0.1f)", name,
                    difference, error, worst));
    $display("round trip %s: schedules 0x%03x 0x%03x, error norm %0.1f, bound %0.1f, worst sample %0.2f",
             name, forward_schedule, inverse_schedule, difference, error, worst);
    round_trips++;
  endtask

  // flush after `count` samples of a new frame, then offer `junk` samples while flush is high
  task automatic flush_case(int slot, int count, int junk, string name);
    int waited = 0;
    int idle_after = -1;
    bit woke = 1'b0;
    if (slot >= 0) drive(slot, count);
    @(negedge clk);
    flush = 1'b1;
    s_valid = 1'b0;
    s_first = 1'b0;
    while (idle_after < 0 && waited < FLUSH_LIMIT + 8) begin
      @(negedge clk);
      waited++;
      if (busy === 1'b0) idle_after = waited;
    end
    check(idle_after >= 0 && idle_after <= FLUSH_LIMIT,
          $sformatf("%s: busy still %b %0d cycles into the flush", name, busy, waited));
    for (int k = 0; k < junk; k++) begin
      @(negedge clk);
      if (busy !== 1'b0) woke = 1'b1;
      s_valid = 1'b1;
      s_first = (k == 0) || (k == junk / 2);
      s_re = DATA_W'(random32());
      s_im = DATA_W'(random32());
      s_tag = TAG_W'(random32());
      s_inverse = random_bit();
      s_schedule = SCHEDULE_W'(random32());
    end
    repeat (4) begin
      @(negedge clk);
      if (busy !== 1'b0) woke = 1'b1;
      s_valid = 1'b0;
    end
    check(!woke, $sformatf("%s: busy rose while flush was high and samples were offered", name));
    @(negedge clk);
    flush = 1'b0;
    $display("flush %s: idle after %0d cycles, %0d samples offered during the flush", name, idle_after, junk);
  endtask

  // output monitor
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && $isunknown({m_valid, busy})) fail($sformatf("m_valid or busy unknown at cycle %0d", cycle));

    if (!rst_n || flush) begin
      frames_flushed += inflight.size() + (out_active ? 1 : 0);
      inflight.delete();
      entry_cycle.delete();
      driven.delete();
      out_active = 1'b0;
      in_active = 1'b0;
    end else begin
      // input side
      if (s_valid && s_first) begin
        if (in_active) fail($sformatf("tb: s_first after %0d samples", in_count));
        if (driven.size() == 0) fail("tb: a frame started that the driver did not record");
        else begin
          inflight.push_back(driven.pop_front());
          entry_cycle.push_back(cycle);
        end
        in_active = 1'b1;
        in_count = 0;
      end
      if (s_valid && !s_first && !in_active) fail($sformatf("tb: input sample outside a frame at cycle %0d", cycle));
      if (in_active) begin
        if (!s_valid) fail($sformatf("tb: gap after %0d samples of an input frame", in_count));
        in_count++;
        if (in_count == N) in_active = 1'b0;
      end

      // busy while data is held
      if ((out_active && !m_last) || (entry_cycle.size() > 0 && cycle - entry_cycle[0] >= 2))
        check(busy === 1'b1, $sformatf("busy low with a frame in flight at cycle %0d", cycle));

      // output side
      if (m_valid === 1'b1) begin
        if (!out_active) begin
          if (m_first !== 1'b1) fail($sformatf("output sample without m_first at cycle %0d (index %0d)", cycle, m_index));
          if (inflight.size() == 0) begin
            fail($sformatf("output frame at cycle %0d with no frame in flight", cycle));
          end else begin
            out_slot = inflight.pop_front();
            if (latency < 0) latency = cycle - entry_cycle[0];
            check(cycle - entry_cycle[0] == latency,
                  $sformatf("%s left after %0d cycles, the first frame after %0d", describe(out_slot),
                            cycle - entry_cycle[0], latency));
            void'(entry_cycle.pop_front());
            out_active = 1'b1;
            out_position = 0;
          end
        end else begin
          check(m_first === 1'b0, $sformatf("m_first inside a frame at position %0d", out_position));
        end
        if (out_active) begin
          check(m_index === FFT_LOG2'(out_position),
                $sformatf("%s: m_index %0d at position %0d", describe(out_slot), m_index, out_position));
          check(m_last === (out_position == N - 1),
                $sformatf("%s: m_last %b at position %0d", describe(out_slot), m_last, out_position));
          check(m_tag === frame_tag[out_slot] && m_inverse === frame_inverse[out_slot],
                $sformatf("%s: position %0d tag 0x%05x inverse %b, expected tag 0x%05x inverse %b",
                          describe(out_slot), out_position, m_tag, m_inverse, frame_tag[out_slot],
                          frame_inverse[out_slot]));
          samples_checked++;
          checks++;
          if ($isunknown({m_re, m_im}) || signed16(m_re) != expect_re[out_slot][out_position] ||
              signed16(m_im) != expect_im[out_slot][out_position]) begin
            if (frame_mismatches[out_slot] < 4)
              fail($sformatf("%s: position %0d (bin %0d) is (%0d, %0d), expected (%0d, %0d)", describe(out_slot),
                             out_position, bit_reverse(out_position), signed16(m_re), signed16(m_im),
                             expect_re[out_slot][out_position], expect_im[out_slot][out_position]));
            else errors++;
            frame_mismatches[out_slot]++;
          end
          out_re[out_slot][out_position] = signed16(m_re);
          out_im[out_slot][out_position] = signed16(m_im);
          if (out_position == N - 1) begin
            check(m_sat === frame_sat[out_slot],
                  $sformatf("%s: m_sat %b, expected %b", describe(out_slot), m_sat, frame_sat[out_slot]));
            if (frame_mismatches[out_slot] > 0)
              $display("%s: %0d of %0d samples differ", describe(out_slot), frame_mismatches[out_slot], N);
            if (dump_file != 0) dump(out_slot, m_sat);
            frames_checked++;
            frames_saturated += frame_sat[out_slot];
            frames_inverse += frame_inverse[out_slot];
            frame_done[out_slot] = 1'b1;
            out_active = 1'b0;
          end
          out_position++;
        end
      end else if (out_active) begin
        fail($sformatf("%s: m_valid %b at position %0d", describe(out_slot), m_valid, out_position));
        out_active = 1'b0;
      end
    end
  end

  function automatic void dump(int slot, bit seen_sat);
    $fwrite(dump_file, "frame %0d schedule %0d inverse %0d sat %0d %0d name %s\n", frame_number[slot],
            frame_schedule[slot], frame_inverse[slot], frame_sat[slot], seen_sat, frame_name[slot]);
    for (int k = 0; k < N; k++)
      $fwrite(dump_file, "%0d %0d %0d %0d\n", in_re[slot][k], in_im[slot][k], out_re[slot][k], out_im[slot][k]);
  endfunction

  // watchdog
  initial begin
    longint limit;
    limit = 4000000;
    void'($value$plusargs("max_cycles=%d", limit));
    wait (cycle >= limit);
    $fatal(1, "tb_fft: no end after %0d cycles", limit);
  end

  initial begin
    int unsigned seed;
    int slot;
    int schedule;
    int waited;

    if (!$value$plusargs("tb_seed=%d", seed)) seed = $urandom;
    rng_state = {seed, ~seed} | 64'h1;
    void'($value$plusargs("out_dir=%s", out_dir));
    verbose = $test$plusargs("verbose");
    if ($test$plusargs("waves")) begin
      $dumpfile({out_dir, "/waves.fst"});
      $dumpvars(0, tb_fft);
    end
    if ($test$plusargs("fft_dump")) begin
      dump_file = $fopen({out_dir, "/fft_frames.txt"}, "w");
      if (dump_file == 0) $fatal(1, "tb_fft: cannot write %s/fft_frames.txt", out_dir);
    end
    $display("tb_fft: seed %0d (+tb_seed=%0d repeats the stimulus)", seed, seed);

    // reset and wake-up
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    waited = 0;
    while (awake !== 1'b1 && waited < WAKE_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(awake === 1'b1, $sformatf("awake still %b %0d cycles after reset", awake, waited));
    check(busy === 1'b0, "busy after reset");
    idle(4);

    // random frames, forward and inverse mixed
    for (int i = 0; i < 10; i++) begin
      slot = take_slot();
      fill_random(slot, random_amplitude());
      prepare(slot, "random", random_schedule(), random_bit());
      send(slot, i < 4 ? 0 : random_gap());
    end

    // impulses
    foreach (impulse_positions[i]) begin
      slot = take_slot();
      fill_impulse(slot, impulse_positions[i] >= 0 ? impulse_positions[i] : random_range(0, N - 1),
                   random_range(-32768, 32767), random_range(-32768, 32767));
      prepare(slot, $sformatf("impulse at %0d", impulse_positions[i]), random_schedule(), i % 2 == 1);
      send(slot, random_gap());
    end

    // tones, whole and fractional bins
    foreach (tone_bins[i]) begin
      slot = take_slot();
      schedule = (i % 3 == 0) ? 'h7ff : (i % 3 == 1) ? 'h03f : random_schedule();
      fill_tone(slot, tone_bins[i], real'(random_range(500, 32767)), i % 2 == 0,
                real'(random_range(0, 6283)) / 1000.0);
      prepare(slot, $sformatf("tone at bin %0.2f", tone_bins[i]), schedule, random_bit());
      send(slot, random_gap());
    end

    // full-scale inputs that saturate
    for (int i = 0; i < 8; i++) begin
      slot = take_slot();
      case (i)
        0: fill_constant(slot, 32767, 32767);
        1: fill_constant(slot, -32768, -32768);
        2: fill_alternate(slot, 32767, -32768);
        3: fill_alternate(slot, -32768, 32767);
        4: fill_tone(slot, 5.0, 32767.0, 1'b1, 0.0);
        default: fill_random(slot, 32768);
      endcase
      schedule = (i == 2 || i == 3) ? 'h7ff : (i < 2) ? 'h000 : int'(random32() % 64);
      prepare(slot, $sformatf("full scale %0d", i), schedule, i % 2 == 1);
      check(frame_sat[slot], $sformatf("tb: %s does not saturate", describe(slot)));
      send(slot, random_gap());
    end

    // every scaling bit alone, then mixes
    for (int s = 0; s < SCHEDULE_W; s++) begin
      slot = take_slot();
      fill_random(slot, random_range(200, 3000));
      prepare(slot, $sformatf("scaling bit %0d", s), 1 << s, s % 2 == 1);
      send(slot, random_gap());
    end
    foreach (schedule_mixes[i]) begin
      slot = take_slot();
      fill_random(slot, random_range(20, 400));
      prepare(slot, "scaling mix", schedule_mixes[i], i % 2 == 1);
      send(slot, random_gap());
    end

    // a sleep period between frames
    wait_drained();
    @(negedge clk);
    sleep = 1'b1;
    idle(200);
    @(negedge clk);
    sleep = 1'b0;
    waited = 0;
    @(posedge clk);
    while (awake !== 1'b1 && waited < WAKE_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(awake === 1'b1, $sformatf("awake still %b %0d cycles after sleep fell", awake, waited));

    // inverse after forward returns the input
    wait_drained();
    round_trip('h01f, 'h03f, 1500, "unity 1");
    round_trip('h7c0, 'h03f, 400, "unity 2");
    round_trip('h155, 'h6aa, 800, "unity 3");
    round_trip('h00f, 'h00f, 200, "gain 8");
    round_trip('h7ff, 'h000, 2000, "inverse unscaled");

    // flush in mid-frame, then clean frames
    wait_drained();
    slot = take_slot();
    fill_random(slot, 3000);
    prepare(slot, "before flush", random_schedule(), 1'b0);
    send(slot, 0);
    slot = take_slot();
    fill_random(slot, 3000);
    prepare(slot, "cut by flush", random_schedule(), 1'b1);
    frames_sent++;
    flush_case(slot, random_range(200, 2000), random_range(1, 3000), "during input and output");
    for (int i = 0; i < 3; i++) begin
      slot = take_slot();
      fill_random(slot, random_amplitude());
      prepare(slot, "after flush", random_schedule(), random_bit());
      send(slot, i == 0 ? random_range(0, 5) : 0);
    end
    wait_drained();

    slot = take_slot();
    fill_random(slot, 500);
    prepare(slot, "flushed at the output", random_schedule(), 1'b1);
    send(slot, 0);
    idle(random_range(100, 1500));
    flush_case(-1, 0, random_range(0, 100), "during output only");
    slot = take_slot();
    fill_random(slot, 500);
    prepare(slot, "after flush", 'h03f, 1'b0);
    send(slot, 0);
    wait_drained();

    slot = take_slot();
    fill_random(slot, 500);
    prepare(slot, "cut at the first samples", 0, 1'b0);
    frames_sent++;
    flush_case(slot, random_range(1, 5), 2 * N + 100, "at the start of input");
    for (int i = 0; i < 2; i++) begin
      slot = take_slot();
      fill_random(slot, random_amplitude());
      prepare(slot, "after flush", random_schedule(), random_bit());
      send(slot, 0);
    end

    // drain and finish
    wait_drained();
    waited = 0;
    while (busy !== 1'b0 && waited < IDLE_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(busy === 1'b0, $sformatf("busy still high %0d cycles after the last frame", waited));
    idle(10);
    check(frames_checked + frames_flushed == frames_sent,
          $sformatf("%0d frames sent, %0d checked, %0d flushed", frames_sent, frames_checked, frames_flushed));
    check(frames_saturated > 0 && frames_inverse > 0 && round_trips == 5,
          "tb: a case class was not exercised");
    if (dump_file != 0) $fclose(dump_file);
    $display("tb_fft: %0d frames checked (%0d inverse, %0d saturated), %0d flushed, %0d round trips",
             frames_checked, frames_inverse, frames_saturated, frames_flushed, round_trips);
    $display("tb_fft: %0d samples, %0d checks, latency %0d cycles, %0d errors", samples_checked, checks,
             latency, errors);
    if (errors > 0) $fatal(1, "tb_fft: FAILED with %0d errors", errors);
    $display("tb_fft: PASSED");
    $finish;
  end

endmodule
