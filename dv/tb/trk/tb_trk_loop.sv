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

  // directed stimulus
  localparam integer CASE_WINDOW = 0;
  localparam integer CASE_STRONG_FIRST = 1;
  localparam integer CASE_STRONG_LAST = 2;
  localparam integer FULL_SCALE = 6 * 16369;
  localparam integer NEAR_MARGIN = 32768;
  localparam integer SEARCH_FLIPS = 16;
  localparam longint DIRECTED_LIMIT = 2000000;

  bit ch_directed[CH];
  int ch_case[CH];
  int ch_bit_phase[CH];
  int ch_pull_i[CH];
  int ch_pull_q[CH];
  int ch_dump_limit[CH];
  bit ch_model_track[CH];
  bit ch_model_sync[CH];
  int ch_plan_ip[CH][10];
  int ch_plan_qp[CH][10];
  int ch_recent_ip[CH][20];
  int ch_recent_qp[CH][20];
  int ch_windows[CH];
  real ch_average[CH];
  bit ch_switched[CH];
  bit ch_tested[CH];
  bit ch_planned_weak[CH];
  bit ch_narrow[CH];
  longint ch_margin[CH];
  int ch_position[CH];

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

  // directed phase counts
  int directed_dumps = 0;
  int directed_losses = 0;
  int weak_at_9[2] = '{0, 0};
  int weak_at_19[2] = '{0, 0};
  int pass_at_9[2] = '{0, 0};
  int pass_at_19[2] = '{0, 0};
  int search_misses = 0;
  int narrow_pass = 0;
  longint widest_margin = 0;
  bit edge_weak[20];
  bit edge_pass[20];
  bit exact_pass[2];
  bit exact_weak[2];
  int transfers = 0;
  int transfers_negative = 0;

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
    if (ch_directed[c]) begin
      directed_sums(c, sums);
    end else if (ch_realistic[c]) begin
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
          if (ch_directed[c]) directed_result(c, expected);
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
            if (ch_directed[c] && ch_made[c] >= ch_dump_limit[c]) stop_channel(c);
            else if (activity && random_range(0, 999) < stop_permille) stop_channel(c);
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

  // directed windows and switches to track
  function automatic int bit_sign(int c, int period);
    return (((period + 20 - ch_bit_phase[c]) / 20) % 2 == 0) ? 1 : -1;
  endfunction

  function automatic int prompt_level(int sign, bit largest);
    if (!largest) return sign * FULL_SCALE;
    return sign > 0 ? 131071 : -131072;
  endfunction

  function automatic longint magnitude(longint value);
    return value < 0 ? -value : value;
  endfunction

  // 2 sum |IP| - 3 M over the 20 periods, positive when the window is weak
  function automatic longint window_margin(int values[20]);
    longint total = 0;
    longint prefix = 0;
    longint high = 0;
    longint low = 0;
    longint most;
    foreach (values[i]) begin
      total += magnitude(values[i]);
      prefix += values[i];
      if (prefix > high) high = prefix;
      if (prefix < low) low = prefix;
    end
    most = (2 * high - prefix > prefix - 2 * low) ? 2 * high - prefix : prefix - 2 * low;
    return 2 * total - 3 * most;
  endfunction

  // the same with the prefix extremes cut to 20 bits, to find windows that tell their width
  function automatic longint narrow_margin(int values[20]);
    longint total = 0;
    longint kept_sum = 0;
    longint kept_high = 0;
    longint kept_low = 0;
    longint block_sum = 0;
    longint high = 0;
    longint low = 0;
    longint window;
    longint most;
    for (int i = 0; i < 10; i++) begin
      total += magnitude(values[i]);
      kept_sum += values[i];
      if (kept_sum > kept_high) kept_high = kept_sum;
      if (kept_sum < kept_low) kept_low = kept_sum;
    end
    for (int i = 10; i < 20; i++) begin
      total += magnitude(values[i]);
      block_sum += values[i];
      if (block_sum > high) high = block_sum;
      if (block_sum < low) low = block_sum;
    end
    window = kept_sum + block_sum;
    high = kept_sum + high % (1 << 20);
    low = kept_sum - (-low) % (1 << 20);
    kept_high = kept_high % (1 << 20);
    kept_low = -((-kept_low) % (1 << 20));
    if (kept_high > high) high = kept_high;
    if (kept_low < low) low = kept_low;
    most = (2 * high - window > window - 2 * low) ? 2 * high - window : window - 2 * low;
    return 2 * total - 3 * most;
  endfunction

  // 3 sum |QP| - 2 sum |IP| over the 20 periods, positive when the window is weak
  function automatic longint half_margin(int in_phase[20], int quadrature[20]);
    longint total_i = 0;
    longint total_q = 0;
    foreach (in_phase[i]) begin
      total_i += magnitude(in_phase[i]);
      total_q += magnitude(quadrature[i]);
    end
    return 3 * total_q - 2 * total_i;
  endfunction

  function automatic void plan_pull_in(int c, int period);
    int sign;
    for (int i = 0; i < 10; i++) begin
      sign = ch_case[c] == CASE_WINDOW ? bit_sign(c, period + i) : 1;
      ch_plan_ip[c][i] = sign * ch_pull_i[c];
      ch_plan_qp[c][i] = sign * ch_pull_q[c];
    end
  endfunction

  // The block is searched that puts the window it closes just on the weak or the passing side.
  // Up to four periods are flipped against the data bit signs, because a window with one sign
  // change always passes by a third of its sum.
  function automatic void plan_window(int c, int period, bit weak_goal, bit clean);
    int base[10];
    int values[20];
    int flips[SEARCH_FLIPS];
    longint flip_margin[SEARCH_FLIPS];
    int kept = 0;
    longint margin;
    longint best_margin = 0;
    bit found = 1'b0;
    bit found_narrow = 1'b0;
    longint narrow_best = 0;
    int narrow_block[10];
    bit fallback = 1'b0;
    longint fallback_margin = 0;
    int best[10];
    int fallback_block[10];
    longint block_sum;
    longint half_sum;
    int sign;
    int slot;

    for (int i = 0; i < 10; i++) begin
      base[i] = bit_sign(c, period + i);
      values[i] = ch_recent_ip[c][10+i];
    end

    // flip sets nearest the test
    for (int flip = 0; flip < 1024; flip++) begin
      if ($countones(10'(flip)) > 4) continue;
      for (int i = 0; i < 10; i++) values[10+i] = prompt_level(flip[i] ? -base[i] : base[i], 1'b0);
      margin = magnitude(window_margin(values));
      slot = kept < SEARCH_FLIPS ? kept : SEARCH_FLIPS;
      while (slot > 0 && flip_margin[slot-1] > margin) begin
        if (slot < SEARCH_FLIPS) begin
          flips[slot] = flips[slot-1];
          flip_margin[slot] = flip_margin[slot-1];
        end
        slot--;
      end
      if (slot < SEARCH_FLIPS) begin
        flips[slot] = flip;
        flip_margin[slot] = margin;
        if (kept < SEARCH_FLIPS) kept++;
      end
    end

    // A clean block at the largest level with the bit edge after its ninth period holds a prefix
    // over 20 bits, which the next window then keeps in MAXP or MINP.
    if (clean && base[8] != base[9]) begin
      for (int i = 0; i < 10; i++) begin
        ch_plan_ip[c][i] = prompt_level(base[i], 1'b1);
        ch_plan_qp[c][i] = ch_plan_ip[c][i] >>> 4;
      end
      return;
    end

    // both levels on those sets
    for (int k = 0; k < kept; k++) begin
      for (int level = 0; level < 1024; level++) begin
        block_sum = 0;
        half_sum  = 0;
        for (int i = 0; i < 10; i++) begin
          sign = flips[k][i] ? -base[i] : base[i];
          values[10+i] = prompt_level(sign, level[i]);
          block_sum += values[10+i];
          if (i == 4) half_sum = block_sum;
        end
        // the block phase needs a sum well away from zero
        if (magnitude(block_sum) < FULL_SCALE && magnitude(2 * half_sum - block_sum) < FULL_SCALE)
          continue;
        margin = window_margin(values);
        if (weak_goal ? margin > 0 && (!found || margin < best_margin) :
            margin <= 0 && (!found || margin > best_margin)) begin
          found = 1'b1;
          best_margin = margin;
          for (int i = 0; i < 10; i++) best[i] = values[10+i];
        end
        if ((weak_goal ? margin > 0 : margin <= 0) &&
            magnitude(margin) <= NEAR_MARGIN && (!found_narrow || magnitude(margin) < narrow_best) &&
            (narrow_margin(values) > 0) != (margin > 0)) begin
          found_narrow = 1'b1;
          narrow_best = magnitude(margin);
          for (int i = 0; i < 10; i++) narrow_block[i] = values[10+i];
        end
        if (!fallback || magnitude(margin) < magnitude(fallback_margin)) begin
          fallback = 1'b1;
          fallback_margin = margin;
          for (int i = 0; i < 10; i++) fallback_block[i] = values[10+i];
        end
      end
    end

    if (found_narrow) begin
      best = narrow_block;
    end else if (!found) begin
      search_misses++;
      best = fallback_block;
    end
    for (int i = 0; i < 10; i++) begin
      ch_plan_ip[c][i] = best[i];
      ch_plan_qp[c][i] = best[i] >>> 4;
    end
  endfunction

  // A half without data bits is solved so that its window lands exactly at target from the
  // test. One level is nudged by a unit or two to make the sum divisible.
  function automatic void plan_half(int c, int period, bit strong_half, int target);
    longint previous_i = 0;
    longint previous_q = 0;
    longint total_i;
    longint total_q;
    longint needed;
    int fixed[10];
    int solved[10];
    int limit;

    for (int i = 10; i < 20; i++) begin
      previous_i += magnitude(ch_recent_ip[c][i]);
      previous_q += magnitude(ch_recent_qp[c][i]);
    end
    for (int i = 0; i < 10; i++) fixed[i] = strong_half ? 1200 + 150 * i : 14000 + 1100 * i;

    for (int nudge = 0; nudge < 3; nudge++) begin
      total_i = 0;
      total_q = 0;
      for (int i = 0; i < 10; i++) begin
        if (strong_half) total_q += fixed[i];
        else total_i += fixed[i];
      end
      needed = strong_half ? 3 * (previous_q + total_q) - 2 * previous_i - target :
          target + 2 * (previous_i + total_i) - 3 * previous_q;
      if (needed % (strong_half ? 2 : 3) == 0) break;
      fixed[9]++;
    end
    needed = needed / (strong_half ? 2 : 3);
    limit  = strong_half ? 20000 : 0;
    if (needed > 10 * 131071 || needed < 10 * limit) begin
      search_misses++;
      needed = needed > 10 * 131071 ? 10 * 131071 : 10 * limit;
    end
    for (int i = 0; i < 10; i++) solved[i] = int'(needed / 10) + (i < needed % 10 ? 1 : 0);

    for (int i = 0; i < 10; i++) begin
      ch_plan_ip[c][i] = ((((period + i) / 3) % 2) ? -1 : 1) * (strong_half ? solved[i] : fixed[i]);
      ch_plan_qp[c][i] = ((((period + i) / 2) % 2) ? -1 : 1) * (strong_half ? fixed[i] : solved[i]);
    end
  endfunction

  function automatic void plan_block(int c, int period);
    int pattern_window[6] = '{1, 0, 0, 1, 0, 0};
    int pattern_half[8] = '{1, 0, 0, 1, 2, -1, -1, 2};
    int k;
    if (!ch_model_track[c]) begin
      plan_pull_in(c, period);
      return;
    end
    k = ch_windows[c]++;
    if (ch_case[c] == CASE_WINDOW) begin
      // two cycles of the pattern, then two weak windows in a row, which lose the channel
      plan_window(c, period, k < 12 ? pattern_window[k%6] == 1 : 1'b1, k == 4 || k == 5);
    end else begin
      plan_half(c, period, ((period % 20) == 0) == (ch_case[c] == CASE_STRONG_FIRST),
                pattern_half[k%8]);
    end
  endfunction

  function automatic void directed_sums(int c, output int sums[6]);
    int period;
    int m;
    int ip;
    int qp;
    int ks;
    real theta;

    period = ch_made[c] - 1;
    m = ch_ms[c];
    if (m % 10 == 0) plan_block(c, period);
    ip = ch_plan_ip[c][m%10];
    qp = ch_plan_qp[c][m%10];
    for (int i = 0; i < 19; i++) begin
      ch_recent_ip[c][i] = ch_recent_ip[c][i+1];
      ch_recent_qp[c][i] = ch_recent_qp[c][i+1];
    end
    ch_recent_ip[c][19] = ip;
    ch_recent_qp[c][19] = qp;

    // the window that this dump tests, as the testbench finds it
    ch_tested[c] = ch_model_track[c] && m % 10 == 9 && !ch_model_sync[c];
    if (ch_tested[c]) begin
      ch_margin[c] = ch_case[c] == CASE_WINDOW ? window_margin(ch_recent_ip[c]) :
          half_margin(ch_recent_ip[c], ch_recent_qp[c]);
      ch_planned_weak[c] = ch_margin[c] > 0;
      ch_narrow[c] = ch_case[c] == CASE_WINDOW && (narrow_margin(ch_recent_ip[c]) > 0) != ch_planned_weak[c];
      ch_position[c] = (ch_bit_phase[c] - (period - 19) % 20 + 20) % 20;
    end

    // pull-in phase average, and its transfer on the first dump in track
    theta = ip == 0 ? (qp < 0 ? -16384.0 : 16384.0) : $atan(real'(qp) / real'(ip)) * 65536.0 / (2.0 * PI);
    ks = int'(pll_pull_in[15:0]) - int'(pll_track[15:0]);
    if (!ch_model_track[c]) begin
      ch_average[c] += (theta - ch_average[c]) / 32.0;
    end else if (!ch_switched[c]) begin
      ch_switched[c] = 1'b1;
      if (ks != 0 && (ch_average[c] > 1024.0 || ch_average[c] < -1024.0)) begin
        transfers++;
        if (ks < 0) transfers_negative++;
      end
    end

    sums[0] = ip / 2 + ip / 16;
    sums[1] = qp / 2;
    sums[2] = ip;
    sums[3] = qp;
    sums[4] = ip / 2 - ip / 16;
    sums[5] = qp / 2;
  endfunction

  // The lock thresholds of the directed phase sit at 255 and the lock shift at 0, so that a block
  // closing in track clears PHASE_LOCK exactly when it is weak.
  function automatic void directed_result(int c, logic [RES_W-1:0] word);
    bit weak_seen;
    int bits;
    directed_dumps++;
    if (ch_tested[c]) begin
      weak_seen = !word[RES_LOCK_BIT];
      bits = ch_case[c] == CASE_WINDOW ? 1 : 0;
      check(weak_seen == ch_planned_weak[c], $sformatf(
            "channel %0d: the model finds the window closing at m = %0d %s, the testbench %s (margin %0d)",
            c, (ch_ms[c] + 19) % 20, weak_seen ? "weak" : "passing",
            ch_planned_weak[c] ? "weak" : "passing", ch_margin[c]));
      if ((ch_ms[c] + 19) % 20 == 9) begin
        if (weak_seen) weak_at_9[bits]++;
        else pass_at_9[bits]++;
      end else begin
        if (weak_seen) weak_at_19[bits]++;
        else pass_at_19[bits]++;
      end
      if (bits == 1 && magnitude(ch_margin[c]) <= NEAR_MARGIN) begin
        if (weak_seen) edge_weak[ch_position[c]] = 1'b1;
        else edge_pass[ch_position[c]] = 1'b1;
        if (magnitude(ch_margin[c]) > widest_margin) widest_margin = magnitude(ch_margin[c]);
      end
      if (ch_narrow[c] && !weak_seen) narrow_pass++;
      if (bits == 0 && ch_margin[c] == 0) exact_pass[(ch_ms[c] + 19) % 20 == 9] = 1'b1;
      if (bits == 0 && ch_margin[c] == 1) exact_weak[(ch_ms[c] + 19) % 20 == 9] = 1'b1;
      ch_tested[c] = 1'b0;
    end
    ch_model_track[c] = word[RES_TRACK_BIT];
    ch_model_sync[c]  = word[RES_SYNC_BIT];
    if (word[RES_LOSS_BIT]) directed_losses++;
  endfunction

  task automatic directed_start(int c, int part);
    int pull_q[12] = '{131071, -131071, 98214, -98214, 60000, -60000, 20000, -20000, 5000, -5000,
                       131071, -131071};
    ch_generation[c] = (ch_generation[c] + 1) % 16;
    ch_directed[c] = 1'b1;
    ch_realistic[c] = 1'b0;
    ch_case[c] = c < 10 ? CASE_WINDOW : c == 10 ? CASE_STRONG_FIRST : CASE_STRONG_LAST;
    ch_no_bits[c] = ch_case[c] != CASE_WINDOW;
    ch_bit_phase[c] = c < 10 ? c + 10 * part : 0;
    ch_pull_i[c] = c < 2 ? 20000 : (part == 1 && c < 4) ? 131071 : FULL_SCALE;
    ch_pull_q[c] = part == 0 ? pull_q[c] : -pull_q[c];
    ch_dump_limit[c] = 260;
    ch_ms[c] = 0;
    ch_made[c] = 0;
    ch_removal[c] = -1;
    ch_removal_delay[c] = -1;
    ch_windows[c] = 0;
    ch_average[c] = 0.0;
    ch_switched[c] = 1'b0;
    ch_tested[c] = 1'b0;
    ch_model_track[c] = 1'b0;
    ch_model_sync[c] = 1'b0;
    for (int i = 0; i < 20; i++) begin
      ch_recent_ip[c][i] = 0;
      ch_recent_qp[c][i] = 0;
    end
    doppler_next[c*STEP_W+:STEP_W] = STEP_W'(TRK_DOPPLER_STEP_250HZ * (c - 6));
    no_bits_next[c] = ch_no_bits[c];
    ch_state[c] = CH_STATE_STARTING;
    request(c, REQ_START);
  endtask

  // Part 0 sets the track K1 above the pull-in K1 and part 1 keeps the reset gains. Every channel
  // holds a steady phase in pull-in, so that a large average moves into W at the switch.
  task automatic directed_phase();
    longint unsigned rng_base;
    int gap_base;
    longint waited;
    int errors_before;
    errors_before = errors;
    rng_base = rng_state;
    gap_base = gap_max;
    gap_max  = 40;
    activity = 1'b0;
    for (int part = 0; part < 2; part++) begin
      if_step = TRK_IF_STEP_RESET;
      pll_pull_in = part == 0 ? {16'h0800, 16'h0400} : PLL_PULL_IN_RESET;
      pll_track = part == 0 ? {16'h0400, 16'hffff} : PLL_TRACK_RESET;
      fll_gain = FLL_GAIN_RESET;
      dll_gain = DLL_GAIN_RESET;
      lock_cfg = {8'd0, 4'd0, 4'd0, 8'd255, 8'd255};
      lock_time = {16'd11, part == 0 ? 16'd51 : 16'd47};
      pull_in_cfg = {8'd0, 8'd255, 16'd3000};
      cn0_cfg = CN0_CFG_RESET;
      for (int c = 0; c < CH; c++) directed_start(c, part);
      waited = 0;
      do begin
        tick();
        waited++;
      end while (any_channel_busy() && waited < DIRECTED_LIMIT);
      check(!any_channel_busy(), "directed channels still running");
      stop_all();
    end
    for (int c = 0; c < CH; c++) ch_directed[c] = 1'b0;
    gap_max   = gap_base;
    rng_state = rng_base;

    $display(
        "tb_trk_loop: directed phase %0d dumps, weak dumps at m = 9 %0d with data bits and %0d without, at m = 19 %0d and %0d, %0d losses, %0d transfers to W (%0d with KS < 0), %0d errors",
        directed_dumps, weak_at_9[1], weak_at_9[0], weak_at_19[1], weak_at_19[0], directed_losses,
        transfers, transfers_negative, errors - errors_before);
    $display(
        "tb_trk_loop: directed windows passing at m = 9 %0d and %0d, at m = 19 %0d and %0d, widest near margin %0d, %0d passing on a 21-bit extreme, %0d searches missed",
        pass_at_9[1], pass_at_9[0], pass_at_19[1], pass_at_19[0], widest_margin, narrow_pass,
        search_misses);
    for (int p = 0; p < 20; p++)
      check(edge_weak[p] && edge_pass[p], $sformatf(
            "directed phase: no weak and passing window within %0d with the bit edge at %0d",
            NEAR_MARGIN, p));
    check(weak_at_9[0] > 0 && weak_at_9[1] > 0 && weak_at_19[0] > 0 && weak_at_19[1] > 0 &&
              pass_at_9[0] > 0 && pass_at_9[1] > 0 && pass_at_19[0] > 0 && pass_at_19[1] > 0,
          "directed phase: a weak or passing window was not reached at m = 9 or m = 19");
    check(exact_pass[0] && exact_pass[1] && exact_weak[0] && exact_weak[1],
          "directed phase: a window without data bits was not met exactly at m = 9 and m = 19");
    check(transfers_negative > 0 && transfers > transfers_negative,
          "directed phase: no switch to track carried a pull-in average under both gain settings");
    check(narrow_pass > 0, "directed phase: no passing window depends on the top bit of a prefix extreme");
    check(directed_losses > 0, "directed phase: no channel was lost");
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

    directed_phase();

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
