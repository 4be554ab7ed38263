module tb_trk_loop;

  `include "sacq_trk_defs.vh"

  import "DPI-C" function int trk_loop_seed(
    input int channel,
    input int unsigned doppler_step,
    input int no_bits
  );
  import "DPI-C" function int trk_loop_dump(
    input int channel,
    input int unsigned if_step,
    input int unsigned pll_pull_in,
    input int unsigned pll_track,
    input int unsigned fll_gain,
    input int unsigned dll_gain,
    input int unsigned lock_cfg,
    input int unsigned lock_time,
    input int unsigned pull_in_cfg,
    input int unsigned cn0_cfg,
    input int generation,
    input int ms,
    input int ie,
    input int qe,
    input int ip,
    input int qp,
    input int il,
    input int ql,
    output int unsigned carrier,
    output int unsigned code,
    output int track,
    output int phase_lock,
    output int bit_sync,
    output int bit_position,
    output int cn0,
    output int loss,
    output int bit_valid,
    output int bit_value,
    output int bit_index
  );

  localparam integer CH = TRK_CHANNELS;
  localparam integer RING = 4;
  localparam integer DUMP_LIMIT = 256;
  localparam integer BURST_LIMIT = UPDATE_LAG * 3 / 4;
  localparam integer IDLE_LIMIT = 20000;
  localparam real PI = 3.141592653589793;

  // channel activity
  localparam integer CH_STATE_IDLE = 0;
  localparam integer CH_STATE_STARTING = 1;
  localparam integer CH_STATE_RUNNING = 2;
  localparam integer CH_STATE_STOPPING = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // engine ports
  logic [CH-1:0] ch_req = '0;
  logic [CH*REQ_KIND_W-1:0] ch_req_kind = '0;
  logic [CH*DUMP_W-1:0] ch_dump = '0;
  logic [CH*STEP_W-1:0] ch_seed_doppler = '0;
  logic [CH-1:0] ch_seed_no_bits = '0;
  wire [CH-1:0] take;
  wire [CH-1:0] done;
  wire [CH-1:0] res_valid;
  wire [RES_W-1:0] res_data;
  logic [31:0] if_step = TRK_IF_STEP_RESET;
  logic [31:0] pll_pull_in = PLL_PULL_IN_RESET;
  logic [31:0] pll_track = PLL_TRACK_RESET;
  logic [31:0] fll_gain = FLL_GAIN_RESET;
  logic [31:0] dll_gain = DLL_GAIN_RESET;
  logic [31:0] lock_cfg = LOCK_CFG_RESET;
  logic [31:0] lock_time = LOCK_TIME_RESET;
  logic [31:0] pull_in_cfg = PULL_IN_CFG_RESET;
  logic [31:0] cn0_cfg = CN0_CFG_RESET;
  logic ram_sleep = 1'b0;
  logic force_awake = 1'b0;
  wire busy;
  wire gclk;

  // clock gate and RAM sleep as the power controller drives them
  wire loop_enable = (|ch_req) || busy || !rst_n;

  sacq_clock_gate u_gate (
      .CK (clk),
      .E  (loop_enable),
      .SE (1'b0),
      .GCK(gclk)
  );

  sacq_trk_loop dut (
      .fe_gclk        (gclk),
      .fe_rst_n       (rst_n),
      .ch_req         (ch_req),
      .ch_req_kind    (ch_req_kind),
      .ch_dump        (ch_dump),
      .ch_seed_doppler(ch_seed_doppler),
      .ch_seed_no_bits(ch_seed_no_bits),
      .take           (take),
      .done           (done),
      .res_valid      (res_valid),
      .res_data       (res_data),
      .if_step        (if_step),
      .pll_pull_in    (pll_pull_in),
      .pll_track      (pll_track),
      .fll_gain       (fll_gain),
      .dll_gain       (dll_gain),
      .lock_cfg       (lock_cfg),
      .lock_time      (lock_time),
      .pull_in_cfg    (pull_in_cfg),
      .cn0_cfg        (cn0_cfg),
      .ram_sleep      (ram_sleep),
      .busy           (busy)
  );

  // next inputs, driven together at the end of each cycle
  logic [CH-1:0] req_next = '0;
  logic [CH*REQ_KIND_W-1:0] kind_next = '0;
  logic [CH*DUMP_W-1:0] dump_next = '0;
  logic [CH*STEP_W-1:0] doppler_next = '0;
  logic [CH-1:0] no_bits_next = '0;

  task automatic drive();
    ch_req <= req_next;
    ch_req_kind <= kind_next;
    ch_dump <= dump_next;
    ch_seed_doppler <= doppler_next;
    ch_seed_no_bits <= no_bits_next;
  endtask

  // channel models
  int ch_state[CH];
  int ch_generation[CH];
  int ch_ms[CH];
  int ch_kind[CH];
  longint ch_next_dump[CH];
  bit ch_realistic[CH];
  bit ch_no_bits[CH];
  real ch_amplitude[CH];
  real ch_phase[CH];
  real ch_rate[CH];
  real ch_noise[CH];
  real ch_code_error[CH];
  int ch_sign[CH];
  int ch_edge[CH];
  int ch_dumps[CH];
  int ch_made[CH];
  int ch_removal_delay[CH];
  int ch_removal[CH];

  // results in flight, a ring per channel
  logic [RES_W-1:0] expect_word[CH][RING];
  longint expect_take[CH][RING];
  int expect_fields[CH][RING][8];
  int expect_previous[CH][RING][8];
  int last_fields[CH][8];
  int expect_head[CH];
  int expect_count[CH];

  // accounting
  longint cycle = 0;
  int errors = 0;
  int checks = 0;
  int results_checked = 0;
  int seeds = 0;
  int stops = 0;
  int losses = 0;
  int bits_seen = 0;
  int syncs_seen = 0;
  int tracks_seen = 0;
  int bursts = 0;
  longint worst_dump = 0;
  longint worst_burst = 0;
  int mismatch_prints = 0;
  int print_limit = 20;
  bit activity = 1'b0;
  bit dumping = 1'b1;
  bit stopping_all = 1'b0;
  int no_bits_percent = 15;
  int start_percent = 2;
  int stop_permille = 2;
  int gap_max = 200;
  int removal_percent = 0;
  int removals = 0;
  int removal_max = 320;
  int channel_limit = CH;
  int realistic_percent = 70;
  real rate_sigma = 0.005;
  real phase_spread = 2.0 * PI;

  longint unsigned rng_state;
  string out_dir = ".";

  // weak dumps in track, read from the lock unit only to show that the stimulus reaches them
  int weak_bits = 0;
  int weak_blocks = 0;
  int weak_windows = 0;

  always @(posedge gclk) begin
    if (rst_n && dut.u_lock.lf_write && dut.u_lock.track) begin
      if (dut.u_lock.bit_weak) weak_bits++;
      if (dut.u_lock.block_weak) weak_blocks++;
      if (dut.u_lock.window_weak) weak_windows++;
    end
  end

  function automatic void fail(string text);
    errors++;
    if (errors <= print_limit) $display("ERROR at cycle %0d: %s", cycle, text);
    else if (errors == print_limit + 1)
      $display("ERROR: further errors are counted but not printed");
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

  function automatic int random_range(int low, int high);
    return low + int'(random32() % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return random_range(0, 99) < percent;
  endfunction

  function automatic real uniform();
    return (real'(random32()) + 0.5) / 4294967296.0;
  endfunction

  function automatic real gaussian();
    return $sqrt(-2.0 * $ln(uniform())) * $cos(2.0 * PI * uniform());
  endfunction

  function automatic int clamp_sum(real value);
    if (value > 131071.0) return 131071;
    if (value < -131072.0) return -131072;
    return $rtoi(value);
  endfunction

  function automatic int random_sum();
    int value;
    value = int'(random32()) >>> (14 + random_range(0, 17));
    if (chance(5)) value = 0;
    if (chance(3)) value = chance(50) ? 131071 : -131072;
    return value;
  endfunction

  // random configuration, fixed while any channel runs
  function automatic void random_config();
    if_step = random32();
    pll_pull_in = chance(30) ? PLL_PULL_IN_RESET : random32();
    pll_track = chance(30) ? PLL_TRACK_RESET : random32();
    fll_gain = chance(30) ? FLL_GAIN_RESET : random32();
    dll_gain = chance(30) ? DLL_GAIN_RESET : random32();
    lock_cfg = {
      8'd0,
      4'(chance(70) ? random_range(0, 4) : random_range(0, 15)),
      4'(chance(70) ? random_range(0, 6) : random_range(0, 15)),
      8'(random_range(0, 255)),
      8'(random_range(0, 255))
    };
    if (chance(30)) lock_cfg = LOCK_CFG_RESET;
    lock_time = {16'(random_range(0, 40)), 16'(random_range(0, 12))};
    pull_in_cfg = {8'(random_range(0, 80)), 8'(random_range(0, 6)), 16'(random_range(0, 300))};
    cn0_cfg = {16'(random32()), 12'd0, 4'(chance(80) ? random_range(0, 4) : random_range(0, 15))};
  endfunction

  // next dump of a channel
  function automatic void make_dump(int c, output int fields[8]);
    real cosine;
    real sine;
    real early;
    real late;
    real sigma;
    int sums[6];
    ch_made[c]++;
    if (ch_realistic[c]) begin
      // the signal goes and only noise stays
      if (ch_made[c] == ch_removal[c]) begin
        ch_noise[c] = ch_amplitude[c] * (0.05 + 0.3 * uniform());
        ch_amplitude[c] = 0.0;
        removals++;
      end
      if (ch_ms[c] == ch_edge[c] && chance(50)) ch_sign[c] = -ch_sign[c];
      ch_phase[c] += ch_rate[c];
      ch_rate[c] += 0.1 * rate_sigma * gaussian();
      cosine = ch_sign[c] * ch_amplitude[c] * $cos(ch_phase[c]);
      sine = ch_sign[c] * ch_amplitude[c] * $sin(ch_phase[c]);
      early = 0.5 + ch_code_error[c];
      late = 0.5 - ch_code_error[c];
      sigma = ch_noise[c];
      sums[0] = clamp_sum(early * cosine + sigma * gaussian());
      sums[1] = clamp_sum(early * sine + sigma * gaussian());
      sums[2] = clamp_sum(cosine + sigma * gaussian());
      sums[3] = clamp_sum(sine + sigma * gaussian());
      sums[4] = clamp_sum(late * cosine + sigma * gaussian());
      sums[5] = clamp_sum(late * sine + sigma * gaussian());
    end else begin
      for (int k = 0; k < 6; k++) sums[k] = random_sum();
    end
    for (int k = 0; k < 6; k++) fields[k] = sums[k];
    fields[6] = ch_generation[c];
    fields[7] = ch_ms[c];
    ch_ms[c]  = (ch_ms[c] == MS_PER_BIT - 1) ? 0 : ch_ms[c] + 1;
  endfunction

  function automatic logic [DUMP_W-1:0] pack_dump(int fields[8]);
    logic [DUMP_W-1:0] word;
    word[DUMP_IE_LSB+:ACC_W]  = fields[0][ACC_W-1:0];
    word[DUMP_QE_LSB+:ACC_W]  = fields[1][ACC_W-1:0];
    word[DUMP_IP_LSB+:ACC_W]  = fields[2][ACC_W-1:0];
    word[DUMP_QP_LSB+:ACC_W]  = fields[3][ACC_W-1:0];
    word[DUMP_IL_LSB+:ACC_W]  = fields[4][ACC_W-1:0];
    word[DUMP_QL_LSB+:ACC_W]  = fields[5][ACC_W-1:0];
    word[DUMP_GEN_LSB+:GEN_W] = fields[6][GEN_W-1:0];
    word[DUMP_MS_LSB+:MS_W]   = fields[7][MS_W-1:0];
    return word;
  endfunction

  function automatic int signed_sum(logic [ACC_W-1:0] value);
    return int'($signed(value));
  endfunction

  function automatic string result_text(logic [RES_W-1:0] word);
    return $sformatf(
        "carrier %08h code %08h gen %0d track %0d lock %0d sync %0d position %0d cn0 %0d loss %0d bit %0d/%0d index %0d",
        word[RES_CARRIER_LSB+:STEP_W],
        word[RES_CODE_LSB+:STEP_W],
        word[RES_GEN_LSB+:GEN_W],
        word[RES_TRACK_BIT],
        word[RES_LOCK_BIT],
        word[RES_SYNC_BIT],
        word[RES_POSITION_LSB+:MS_W],
        word[RES_CN0_LSB+:CN0_W],
        word[RES_LOSS_BIT],
        word[RES_BIT_VALID_BIT],
        word[RES_BIT_BIT],
        word[RES_INDEX_LSB+:BIT_INDEX_W]
    );
  endfunction

  // requests
  task automatic request(int c, int kind);
    req_next[c] = 1'b1;
    kind_next[c*REQ_KIND_W+:REQ_KIND_W] = kind[REQ_KIND_W-1:0];
    ch_kind[c] = kind;
  endtask

  task automatic start_channel(int c);
    logic [STEP_W-1:0] doppler;
    doppler = chance(70) ? STEP_W
        '(TRK_DOPPLER_STEP_250HZ * random_range(-20, 20) + random_range(-300, 300)) : random32();
    ch_generation[c] = (ch_generation[c] + 1) % 16;
    ch_no_bits[c] = chance(no_bits_percent);
    ch_realistic[c] = chance(realistic_percent);
    ch_ms[c] = random_range(0, MS_PER_BIT - 1);
    ch_edge[c] = random_range(0, MS_PER_BIT - 1);
    ch_sign[c] = 1;
    ch_amplitude[c] = 1000.0 + 60000.0 * uniform();
    ch_phase[c] = phase_spread * uniform();
    ch_rate[c] = chance(20) ? 10.0 * rate_sigma * gaussian() : rate_sigma * gaussian();
    ch_noise[c] = ch_amplitude[c] * (chance(20) ? 0.6 * uniform() : 0.08 * uniform());
    ch_code_error[c] = 0.2 * (uniform() - 0.5);
    ch_made[c] = 0;
    ch_removal[c] = -1;
    ch_removal_delay[c] = -1;
    if (removal_percent > 0 && chance(removal_percent))
      ch_removal_delay[c] = random_range(1, removal_max);
    doppler_next[c*STEP_W+:STEP_W] = doppler;
    no_bits_next[c] = ch_no_bits[c];
    ch_state[c] = CH_STATE_STARTING;
    request(c, REQ_START);
  endtask

  task automatic issue_dump(int c);
    int fields[8];
    make_dump(c, fields);
    dump_next[c*DUMP_W+:DUMP_W] = pack_dump(fields);
    request(c, REQ_DUMP);
  endtask

  task automatic stop_channel(int c);
    ch_state[c] = CH_STATE_STOPPING;
    request(c, REQ_STOP);
  endtask

  // outputs of one cycle
  task automatic observe();
    int c;
    int fields[8];
    int unsigned carrier;
    int unsigned code;
    int generation;
    int flags[9];
    logic [RES_W-1:0] expected;
    logic [DUMP_W-1:0] dump_word;
    int slot;
    longint latency;

    check($countones({take, done, res_valid}) <= 1, $sformatf(
          "more than one pulse: take %h done %h res_valid %h", take, done, res_valid));
    check(!$isunknown({take, done, res_valid, busy}), "unknown engine output");

    for (c = 0; c < CH; c++) begin
      if (take[c]) begin
        check(ch_req[c], $sformatf("take of channel %0d without a request", c));
        if (ch_req[c] && ch_kind[c] == REQ_DUMP) begin
          dump_word = ch_dump[c*DUMP_W+:DUMP_W];
          fields[0] = signed_sum(dump_word[DUMP_IE_LSB+:ACC_W]);
          fields[1] = signed_sum(dump_word[DUMP_QE_LSB+:ACC_W]);
          fields[2] = signed_sum(dump_word[DUMP_IP_LSB+:ACC_W]);
          fields[3] = signed_sum(dump_word[DUMP_QP_LSB+:ACC_W]);
          fields[4] = signed_sum(dump_word[DUMP_IL_LSB+:ACC_W]);
          fields[5] = signed_sum(dump_word[DUMP_QL_LSB+:ACC_W]);
          fields[6] = int'(dump_word[DUMP_GEN_LSB+:GEN_W]);
          fields[7] = int'(dump_word[DUMP_MS_LSB+:MS_W]);
          generation = trk_loop_dump(
              c,
              if_step,
              pll_pull_in,
              pll_track,
              fll_gain,
              dll_gain,
              lock_cfg,
              lock_time,
              pull_in_cfg,
              cn0_cfg,
              fields[6],
              fields[7],
              fields[0],
              fields[1],
              fields[2],
              fields[3],
              fields[4],
              fields[5],
              carrier,
              code,
              flags[0],
              flags[1],
              flags[2],
              flags[3],
              flags[4],
              flags[5],
              flags[6],
              flags[7],
              flags[8]
          );
          expected = '0;
          expected[RES_CARRIER_LSB+:STEP_W] = carrier;
          expected[RES_CODE_LSB+:STEP_W] = code;
          expected[RES_GEN_LSB+:GEN_W] = generation[GEN_W-1:0];
          expected[RES_TRACK_BIT] = flags[0][0];
          expected[RES_LOCK_BIT] = flags[1][0];
          expected[RES_SYNC_BIT] = flags[2][0];
          expected[RES_POSITION_LSB+:MS_W] = flags[3][MS_W-1:0];
          expected[RES_CN0_LSB+:CN0_W] = flags[4][CN0_W-1:0];
          expected[RES_LOSS_BIT] = flags[5][0];
          expected[RES_BIT_VALID_BIT] = flags[6][0];
          expected[RES_BIT_BIT] = flags[7][0];
          expected[RES_INDEX_LSB+:BIT_INDEX_W] = flags[8][BIT_INDEX_W-1:0];
          if (expect_count[c] == RING) begin
            fail($sformatf("channel %0d has %0d results in flight", c, RING));
          end else begin
            slot = (expect_head[c] + expect_count[c]) % RING;
            expect_word[c][slot] = expected;
            expect_take[c][slot] = cycle;
            expect_fields[c][slot] = fields;
            expect_previous[c][slot] = last_fields[c];
            last_fields[c] = fields;
            expect_count[c]++;
          end
          ch_dumps[c]++;
          req_next[c] = 1'b0;
          ch_next_dump[c] = cycle + random_range(1, gap_max);
        end
      end

      if (done[c]) begin
        check(ch_req[c] && ch_kind[c] != REQ_DUMP, $sformatf(
              "done of channel %0d without a start or stop", c));
        if (ch_state[c] == CH_STATE_STARTING) begin
          check(trk_loop_seed(c, ch_seed_doppler[c*STEP_W+:STEP_W], int'(ch_seed_no_bits[c])) == 0,
                "model refused a seed");
          for (int k = 0; k < 8; k++) last_fields[c][k] = 0;
          seeds++;
          ch_state[c] = CH_STATE_RUNNING;
          ch_next_dump[c] = cycle + random_range(1, gap_max);
        end else if (ch_state[c] == CH_STATE_STOPPING) begin
          stops++;
          ch_state[c] = CH_STATE_IDLE;
        end
        req_next[c] = 1'b0;
      end

      if (res_valid[c]) begin
        if (expect_count[c] == 0) begin
          fail($sformatf("result on channel %0d with no dump in flight", c));
        end else begin
          slot = expect_head[c];
          expected = expect_word[c][slot];
          latency = cycle - expect_take[c][slot];
          if (latency > worst_dump) worst_dump = latency;
          check(latency <= DUMP_LIMIT, $sformatf(
                "channel %0d result %0d cycles after its take", c, latency));
          check(!$isunknown(res_data), $sformatf("channel %0d result has unknown bits", c));
          checks++;
          results_checked++;
          if (res_data !== expected) begin
            fail($sformatf("channel %0d result differs from the model", c));
            if (mismatch_prints < print_limit) begin
              mismatch_prints++;
              fields = expect_previous[c][slot];
              $display(
                  "  previous dump: ie %0d qe %0d ip %0d qp %0d il %0d ql %0d ms %0d, seed %08h no_bits %0d",
                  fields[0], fields[1], fields[2], fields[3], fields[4], fields[5], fields[7],
                  ch_seed_doppler[c*STEP_W+:STEP_W], ch_no_bits[c]);
              fields = expect_fields[c][slot];
              $display(
                  "  dump %0d of channel %0d: ie %0d qe %0d ip %0d qp %0d il %0d ql %0d gen %0d ms %0d",
                  ch_dumps[c], c, fields[0], fields[1], fields[2], fields[3], fields[4], fields[5],
                  fields[6], fields[7]);
              $display(
                  "  config: if_step %08h pll %08h %08h fll %08h dll %08h lock %08h time %08h pull %08h cn0 %08h",
                  if_step, pll_pull_in, pll_track, fll_gain, dll_gain, lock_cfg, lock_time,
                  pull_in_cfg, cn0_cfg);
              $display("  expected %s", result_text(expected));
              $display("  seen     %s", result_text(res_data));
            end
          end
          expect_head[c] = (slot + 1) % RING;
          expect_count[c]--;
          if (expected[RES_TRACK_BIT]) tracks_seen++;
          // a removal counts its dumps from the first result in track
          if (expected[RES_TRACK_BIT] && ch_removal[c] < 0 && ch_removal_delay[c] > 0 &&
              ch_state[c] == CH_STATE_RUNNING &&
              int'(expected[RES_GEN_LSB+:GEN_W]) == ch_generation[c]) begin
            ch_removal[c] = ch_made[c] + ch_removal_delay[c];
          end
          if (expected[RES_SYNC_BIT]) syncs_seen++;
          if (expected[RES_BIT_VALID_BIT]) bits_seen++;
          // a lost channel stops, and its waiting dump goes with it
          if (expected[RES_LOSS_BIT] && ch_state[c] == CH_STATE_RUNNING &&
              int'(expected[RES_GEN_LSB+:GEN_W]) == ch_generation[c]) begin
            losses++;
            ch_state[c] = CH_STATE_IDLE;
            if (ch_kind[c] == REQ_DUMP) req_next[c] = 1'b0;
          end
        end
      end
    end
  endtask

  // random activity of one cycle
  task automatic act();
    for (int c = 0; c < CH; c++) begin
      if (take[c] || done[c]) continue;
      if (req_next[c]) begin
        if (ch_state[c] == CH_STATE_RUNNING && (stopping_all || (activity && random_range(
                0, 99999
            ) < stop_permille))) begin
          stop_waiting(c);
        end
        continue;
      end
      case (ch_state[c])
        CH_STATE_IDLE: begin
          if (activity && c < channel_limit && random_range(0, 999) < start_percent * 10)
            start_channel(c);
        end
        CH_STATE_RUNNING: begin
          if (stopping_all) begin
            stop_channel(c);
          end else if (dumping && cycle >= ch_next_dump[c] && expect_count[c] == 0) begin
            if (activity && random_range(0, 999) < stop_permille) stop_channel(c);
            else issue_dump(c);
          end
        end
        default: begin
        end
      endcase
    end
  endtask

  // stop replaces a waiting dump request
  task automatic stop_waiting(int c);
    ch_state[c] = CH_STATE_STOPPING;
    request(c, REQ_STOP);
  endtask

  longint debug_from = -1;

  task automatic tick();
    @(posedge clk);
    cycle++;
    if (debug_from >= 0 && cycle >= debug_from && (|{take, done, res_valid, ch_req}))
      $display(
          "%0d: req %h kind %h take %h done %h res %h state %p busy %b",
          cycle,
          ch_req,
          ch_req_kind,
          take,
          done,
          res_valid,
          ch_state,
          busy
      );
    observe();
    act();
    drive();
    ram_sleep <= !(busy || force_awake || any_channel_busy());
  endtask

  function automatic bit any_channel_busy();
    for (int c = 0; c < CH; c++) if (ch_state[c] != CH_STATE_IDLE) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit all_quiet();
    if (busy || |ch_req || |req_next) return 1'b0;
    for (int c = 0; c < CH; c++) if (expect_count[c] != 0) return 1'b0;
    return 1'b1;
  endfunction

  // stop every running channel and wait for the engine to go idle
  task automatic stop_all();
    int waited;
    activity = 1'b0;
    stopping_all = 1'b1;
    waited = 0;
    do begin
      tick();
      waited++;
    end while ((any_channel_busy() || !all_quiet()) && waited < IDLE_LIMIT);
    check(!any_channel_busy() && all_quiet(), $sformatf(
          "engine not idle %0d cycles after stopping", waited));
    stopping_all = 1'b0;
  endtask

  task automatic run(longint cycles);
    longint finish_cycle;
    finish_cycle = cycle + cycles;
    activity = 1'b1;
    while (cycle < finish_cycle) tick();
  endtask

  // every channel requests a dump in one cycle
  task automatic burst();
    longint issued;
    int pending;
    int waited;
    int fields[8];
    activity = 1'b0;
    dumping  = 1'b0;
    for (int c = 0; c < CH; c++) begin
      if (ch_state[c] == CH_STATE_IDLE) start_channel(c);
    end
    waited = 0;
    do begin
      tick();
      waited++;
      pending = 0;
      for (int c = 0; c < CH; c++) if (ch_state[c] != CH_STATE_RUNNING || req_next[c]) pending++;
    end while ((pending != 0 || !all_quiet()) && waited < IDLE_LIMIT);
    check(pending == 0, "channels not seeded before a burst");

    @(posedge clk);
    cycle++;
    observe();
    for (int c = 0; c < CH; c++) begin
      make_dump(c, fields);
      dump_next[c*DUMP_W+:DUMP_W] = pack_dump(fields);
      request(c, REQ_DUMP);
    end
    drive();
    issued  = cycle + 1;
    dumping = 1'b0;
    waited  = 0;
    do begin
      tick();
      waited++;
      pending = 0;
      for (int c = 0; c < CH; c++) if (req_next[c] || expect_count[c] != 0) pending++;
    end while (pending != 0 && waited < 2 * BURST_LIMIT);
    dumping = 1'b1;
    bursts++;
    if (cycle - issued > worst_burst) worst_burst = cycle - issued;
    $display("tb_trk_loop: burst %0d done in %0d cycles", bursts, cycle - issued);
    check(pending == 0 && cycle - issued <= BURST_LIMIT, $sformatf(
          "burst of twelve dumps took %0d cycles, %0d results missing", cycle - issued, pending));
  endtask

  // watchdog
  initial begin
    longint limit;
    limit = 20000000;
    void'($value$plusargs("max_cycles=%d", limit));
    wait (cycle >= limit);
    $fatal(1, "tb_trk_loop: no end after %0d cycles", limit);
  end

  initial begin
    int unsigned seed;
    int phases;
    longint first_cycles;
    int waited;
    int no_bits_base;
    longint unsigned rng_base;

    if (!$value$plusargs("tb_seed=%d", seed)) seed = $urandom;
    rng_state = {seed, ~seed} | 64'h1;
    phases = 6;
    first_cycles = 600000;
    void'($value$plusargs("phases=%d", phases));
    void'($value$plusargs("print_limit=%d", print_limit));
    void'($value$plusargs("first_cycles=%d", first_cycles));
    void'($value$plusargs("debug_from=%d", debug_from));
    void'($value$plusargs("no_bits_percent=%d", no_bits_percent));
    void'($value$plusargs("out_dir=%s", out_dir));
    if ($test$plusargs("waves")) begin
      $dumpfile({out_dir, "/waves.fst"});
      $dumpvars(0, tb_trk_loop);
    end
    $display("tb_trk_loop: seed %0d (+tb_seed=%0d repeats the stimulus)", seed, seed);
    for (int c = 0; c < CH; c++) begin
      ch_state[c] = CH_STATE_IDLE;
      ch_generation[c] = 0;
      ch_kind[c] = REQ_DUMP;
      expect_head[c] = 0;
      expect_count[c] = 0;
      ch_dumps[c] = 0;
    end

    // reset
    repeat (6) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) tick();
    check(!busy, "busy after reset");

    // the reset configuration, strong signals that lock and synchronize
    start_percent = 5;
    stop_permille = 0;
    gap_max = 40;
    run(first_cycles);
    stop_all();

    // quick lock and bit sync on steady signals, so that data bits come out
    lock_time = {16'd1000, 16'd2};
    pull_in_cfg = {8'd0, 8'd1, 16'd1500};
    lock_cfg = {8'd0, 4'd0, 4'd0, 8'd255, 8'd128};
    cn0_cfg = {16'd0, 12'd0, 4'd2};
    realistic_percent = 100;
    rate_sigma = 0.0005;
    start_percent = 5;
    stop_permille = 0;
    run(first_cycles / 2);
    stop_all();

    // The same, with signals removed in track before and after bit sync and without data bits.
    // The generator state is restored afterwards, so the later phases draw what they drew before.
    rng_base = rng_state;
    lock_time = {16'd60, 16'd2};
    pull_in_cfg = {8'd0, 8'd4, 16'd200};
    lock_cfg = LOCK_CFG_RESET;
    removal_percent = 100;
    no_bits_base = no_bits_percent;
    no_bits_percent = 30;
    channel_limit = 4;
    phase_spread = 0.5;
    run(first_cycles);
    stop_all();
    channel_limit = CH;
    phase_spread = 2.0 * PI;
    rng_state = rng_base;
    removal_percent = 0;
    no_bits_percent = no_bits_base;
    realistic_percent = 70;
    rate_sigma = 0.005;

    // random configurations with starts and stops
    for (int phase = 0; phase < phases; phase++) begin
      random_config();
      start_percent = random_range(1, 10);
      stop_permille = random_range(0, 20);
      gap_max = random_range(1, 300);
      run(150000);
      stop_all();

      burst();
      burst();
      stop_all();
    end

    // the longest dump closes a one-period block and makes a C/N0 estimate, which every channel
    // without data bits does at its 256th dump
    no_bits_percent = 100;
    lock_cfg = LOCK_CFG_RESET;
    lock_time = LOCK_TIME_RESET;
    pull_in_cfg = PULL_IN_CFG_RESET;
    cn0_cfg[3:0] = 4'd0;
    for (int b = 0; b < 256; b++) burst();
    stop_all();

    // the RAM sleeps once every channel is idle
    waited = 0;
    while (!ram_sleep && waited < 10) begin
      tick();
      waited++;
    end
    check(ram_sleep && !busy, "state RAM awake or engine busy with every channel idle");
    repeat (20) tick();

    $display("tb_trk_loop: %0d results checked, %0d seeds, %0d stops, %0d losses, %0d bursts",
             results_checked, seeds, stops, losses, bursts);
    $display("tb_trk_loop: results in track %0d, synchronized %0d, with a bit %0d", tracks_seen,
             syncs_seen, bits_seen);
    $display(
        "tb_trk_loop: %0d signals removed, weak dumps in track %0d synchronized, %0d before bit sync, %0d without data bits",
        removals, weak_bits, weak_blocks, weak_windows);
    $display("tb_trk_loop: worst dump %0d cycles from take to result, worst burst %0d cycles",
             worst_dump, worst_burst);
    $display("tb_trk_loop: %0d checks, %0d errors", checks, errors);
    check(
        tracks_seen > 0 && syncs_seen > 0 && bits_seen > 0 && losses > 0 && stops > 0 &&
              weak_bits > 0 && weak_blocks > 0 && weak_windows > 0,
        "a case class was not exercised");
    if (errors > 0) $fatal(1, "tb_trk_loop: FAILED with %0d errors", errors);
    $display("tb_trk_loop: PASSED");
    $finish;
  end

endmodule
