`timescale 1ps / 1ps

module tb_system;

  import tb_regs_pkg::*;

  import "DPI-C" function int sys_simulator_errors(input int limit);
  import "DPI-C" function void sys_add_satellite(
    input int  prn,
    input real cn0,
    input real doppler,
    input real rate,
    input real code_phase,
    input int  bit_offset,
    input int  alternating
  );
  import "DPI-C" function int sys_start(input longint seed);
  import "DPI-C" function int sys_sample(input longint count);
  import "DPI-C" function int unsigned sys_code_word(
    input int prn,
    input int word
  );
  import "DPI-C" function int sys_g2(input int prn);
  import "DPI-C" function longint sys_epoch(
    input int satellite,
    input longint n
  );
  import "DPI-C" function longint sys_epoch_sample(
    input int satellite,
    input longint epoch
  );
  import "DPI-C" function longint sys_bit_index(
    input int satellite,
    input longint n
  );
  import "DPI-C" function int sys_bit_value(
    input int satellite,
    input longint index
  );
  import "DPI-C" function real sys_doppler(
    input int satellite,
    input longint n
  );

  localparam int CLK_PERIOD = 2777;
  localparam int FE_PERIOD = 61095;
  localparam longint SAMPLES_PER_MS = 16368;
  localparam real SAMPLE_RATE = 16.368e6;

  // tracking constants and registers
  localparam int CHANNELS = 12;
  localparam longint UPDATE_LAG = 4096;
  localparam longint START_MARGIN = 8192;
  localparam logic [11:0] TRK_ID = 12'h000;
  localparam logic [11:0] TRK_STATUS = 12'h008;
  localparam logic [11:0] TRK_IRQ_STATUS = 12'h00C;
  localparam logic [11:0] TRK_IRQ_ENABLE = 12'h010;
  localparam logic [11:0] TRK_IF_STEP = 12'h014;
  localparam logic [11:0] TRK_LOCK_TIME = 12'h02C;
  localparam logic [11:0] TRK_PULL_IN_CFG = 12'h030;
  localparam logic [11:0] TRK_MEAS_PERIOD = 12'h03C;
  localparam logic [11:0] TRK_FIFO_CFG = 12'h040;
  localparam logic [11:0] TRK_FLAGS = 12'h044;
  localparam logic [11:0] TRK_DROP_COUNTS = 12'h048;
  localparam logic [11:0] TRK_FIFO_DROPS = 12'h04C;
  localparam logic [11:0] TRK_BIT_DATA = 12'h070;
  localparam logic [11:0] TRK_BIT_POP = 12'h074;
  localparam logic [11:0] TRK_COUNT_LO = 12'h08C;
  localparam logic [11:0] TRK_COUNT_HI = 12'h090;
  localparam logic [11:0] TRK_CHANNEL_BASE = 12'h100;
  localparam int TRK_CHANNEL_STRIDE = 'h40;
  localparam logic [11:0] CH_STATUS = 12'h00;
  localparam logic [11:0] CH_SOURCE = 12'h04;
  localparam logic [11:0] CH_START_LO = 12'h08;
  localparam logic [11:0] CH_START_HI = 12'h0C;
  localparam logic [11:0] CH_CARRIER = 12'h18;
  localparam logic [31:0] TRK_ID_RESET = 32'h5400_0C01;
  localparam logic [31:0] TRK_IF_STEP_RESET = 32'h4000_0000;
  localparam logic [31:0] IRQ_LOCK = 32'h001;
  localparam logic [31:0] IRQ_BIT_SYNC = 32'h002;
  localparam logic [31:0] IRQ_LOSS = 32'h004;
  localparam logic [31:0] IRQ_FIFO_LEVEL = 32'h010;
  localparam logic [31:0] IRQ_FIFO_FULL = 32'h020;
  localparam logic [31:0] IRQ_HIT_DROP = 32'h040;
  localparam logic [31:0] IRQ_OVERRUN = 32'h080;
  localparam logic [31:0] IRQ_START_ERROR = 32'h100;
  localparam logic [31:0] IRQ_FAULTS = IRQ_LOSS | IRQ_FIFO_FULL | IRQ_HIT_DROP | IRQ_OVERRUN | IRQ_START_ERROR;

  // quick lock and bit sync: LOCK_TIME 20 ms (LOSS_TIME at its reset value 60 ms), BITSYNC_MARGIN 4
  // (PULL_IN_TIME at its reset value 1,500 ms), a bit FIFO interrupt for every entry
  localparam logic [31:0] LOCK_TIME_VALUE = 32'h003C_0014;
  localparam logic [31:0] PULL_IN_CFG_VALUE = 32'h0004_05DC;

  // scenario
  localparam int SATELLITES = 4;
  localparam longint DEFAULT_SIGNAL_SEED = 7001;
  localparam int ALTERNATING_BITS = 12;
  localparam int JOB_ROWS = 21;
  localparam int JOB_M = 4;
  localparam int JOB_THRESHOLD = 'h0800;
  localparam int PHASE_TOLERANCE = 3;
  localparam real DOPPLER_TOLERANCE = 250.0;
  localparam longint BIT_TIME_TOLERANCE = 3;
  localparam real CARRIER_TOLERANCE = 10.0;
  localparam int MIN_BITS = 20;
  localparam int TARGET_BITS = 22;
  localparam longint TRACK_LIMIT = 1500 * SAMPLES_PER_MS;

  int prn[SATELLITES] = '{3, 11, 19, 28};
  real cn0[SATELLITES] = '{47.0, 45.0, 50.0, 46.0};
  real doppler[SATELLITES] = '{-3260.0, 1170.0, 3715.0, -655.0};
  real doppler_rate[SATELLITES] = '{0.6, -0.4, 0.3, -0.8};
  real code_phase[SATELLITES] = '{101.3, 355.8, 612.4, 890.6};
  int bit_offset[SATELLITES] = '{3, 9, 14, 18};

  // clocks; clk feeds the tracking bus side and, through acq_clock_on, the acquisition core, and it
  // only runs while clk_run is set
  logic clk = 1'b0;
  logic fe_clk = 1'b0;
  bit clk_run = 1'b0;
  bit acq_clock_on = 1'b1;
  wire acq_clk = clk & acq_clock_on;

  initial begin
    forever begin
      wait (clk_run);
      #(CLK_PERIOD / 2) clk = 1'b1;
      #(CLK_PERIOD - CLK_PERIOD / 2) clk = 1'b0;
    end
  end

  initial begin
    #(FE_PERIOD / 3);
    forever begin
      #(FE_PERIOD / 2) fe_clk = 1'b1;
      #(FE_PERIOD - FE_PERIOD / 2) fe_clk = 1'b0;
    end
  end

  // resets and pins
  logic rst_n = 1'b1;
  logic fe_rst_n = 1'b1;
  logic [1:0] fe_sample = 2'b00;
  logic test_en = 1'b0;
  logic abort = 1'b0;
  wire acq_irq;
  wire trk_irq;

  // APB of each block
  logic acq_psel = 1'b0;
  logic acq_penable = 1'b0;
  logic acq_pwrite = 1'b0;
  logic [13:0] acq_paddr = '0;
  logic [31:0] acq_pwdata = '0;
  logic [3:0] acq_pstrb = '0;
  wire [31:0] acq_prdata;
  wire acq_pready;
  wire acq_pslverr;

  logic trk_psel = 1'b0;
  logic trk_penable = 1'b0;
  logic trk_pwrite = 1'b0;
  logic [11:0] trk_paddr = '0;
  logic [31:0] trk_pwdata = '0;
  logic [3:0] trk_pstrb = '0;
  wire [31:0] trk_prdata;
  wire trk_pready;
  wire trk_pslverr;

  // result port to hit port
  wire hit_valid;
  wire hit_ready;
  wire [7:0] hit_prn;
  wire [7:0] hit_seq;
  wire [13:0] hit_code_phase;
  wire [15:0] hit_doppler;
  wire [31:0] hit_peak;
  wire [31:0] hit_noise;
  wire [63:0] hit_start_count;

  sacq_small acquisition (
      .clk(acq_clk),
      .rst_n(rst_n),
      .fe_clk(fe_clk),
      .fe_rst_n(fe_rst_n),
      .fe_sample(fe_sample),
      .test_en(test_en),
      .abort(abort),
      .irq(acq_irq),
      .s_apb_psel(acq_psel),
      .s_apb_penable(acq_penable),
      .s_apb_pwrite(acq_pwrite),
      .s_apb_paddr(acq_paddr),
      .s_apb_pwdata(acq_pwdata),
      .s_apb_pstrb(acq_pstrb),
      .s_apb_pprot(3'b000),
      .s_apb_prdata(acq_prdata),
      .s_apb_pready(acq_pready),
      .s_apb_pslverr(acq_pslverr),
      .m_res_valid(hit_valid),
      .m_res_ready(hit_ready),
      .m_res_prn(hit_prn),
      .m_res_seq(hit_seq),
      .m_res_code_phase(hit_code_phase),
      .m_res_doppler(hit_doppler),
      .m_res_peak(hit_peak),
      .m_res_noise(hit_noise),
      .m_res_start_count(hit_start_count)
  );

  sacq_trk tracking (
      .clk(clk),
      .rst_n(rst_n),
      .fe_clk(fe_clk),
      .fe_rst_n(fe_rst_n),
      .fe_sample(fe_sample),
      .test_en(test_en),
      .irq(trk_irq),
      .s_apb_psel(trk_psel),
      .s_apb_penable(trk_penable),
      .s_apb_pwrite(trk_pwrite),
      .s_apb_paddr(trk_paddr),
      .s_apb_pwdata(trk_pwdata),
      .s_apb_pstrb(trk_pstrb),
      .s_apb_pprot(3'b000),
      .s_apb_prdata(trk_prdata),
      .s_apb_pready(trk_pready),
      .s_apb_pslverr(trk_pslverr),
      .s_hit_valid(hit_valid),
      .s_hit_ready(hit_ready),
      .s_hit_prn(hit_prn),
      .s_hit_seq(hit_seq),
      .s_hit_code_phase(hit_code_phase),
      .s_hit_doppler(hit_doppler),
      .s_hit_peak(hit_peak),
      .s_hit_noise(hit_noise),
      .s_hit_start_count(hit_start_count)
  );

  // results
  int errors = 0;
  int checks = 0;

  function automatic void fail(string text);
    errors++;
    if (errors <= 50) $display("tb_system: error: %s", text);
    $fflush();
  endfunction

  function automatic void check(bit ok, string text);
    checks++;
    if (!ok) fail(text);
  endfunction

  // sample count; the sample taken at the third rising edge after fe_rst_n rises has count 0, and
  // harness sample n is placed at count n
  longint fe_edges = 0;
  longint deadline_count = 64'h7fff_ffff_ffff_ffff;
  bit deadline = 1'b0;

  always @(posedge fe_clk or negedge fe_rst_n) begin
    if (!fe_rst_n) fe_edges <= 0;
    else begin
      fe_edges <= fe_edges + 1;
      if (fe_edges - 2 >= deadline_count) deadline <= 1'b1;
    end
  end

  function automatic longint now_count();
    return fe_edges - 3;
  endfunction

  always @(negedge fe_clk) begin
    if (fe_rst_n && fe_edges >= 2) fe_sample <= 2'(sys_sample(fe_edges - 2));
    else fe_sample <= 2'b00;
  end

  // tracking interrupt, taken from the fe_clk register without the bus clock
  longint irq_rise = -1;

  always @(posedge trk_irq) irq_rise = now_count();

  // clock cycles
  longint clk_cycles = 0;
  longint acq_cycles = 0;

  always @(posedge clk) clk_cycles <= clk_cycles + 1;
  always @(posedge acq_clk) acq_cycles <= acq_cycles + 1;

  // hits across the port, and the port's hold rule
  typedef struct {
    int prn;
    int seq;
    int code_phase;
    int doppler;
    int unsigned peak;
    int unsigned noise;
    longint start_count;
    longint count;
  } hit_t;

  hit_t hits[$];
  logic [173:0] hit_held;
  bit hit_waiting = 1'b0;
  wire [173:0] hit_fields = {
    hit_prn, hit_seq, hit_code_phase, hit_doppler, hit_peak, hit_noise, hit_start_count
  };

  always @(posedge clk) begin
    if (rst_n) begin
      if (hit_waiting)
        check(hit_valid === 1'b1 && hit_fields === hit_held,
              "the hit on offer changed or was withdrawn before s_hit_ready");
      if (hit_ready === 1'b1)
        check(hit_valid === 1'b1, "s_hit_ready high without a hit on offer");
      if (hit_valid === 1'b1 && hit_ready === 1'b1) begin
        hit_t hit;
        hit.prn = int'(hit_prn);
        hit.seq = int'(hit_seq);
        hit.code_phase = int'(hit_code_phase);
        hit.doppler = int'($signed(hit_doppler));
        hit.peak = hit_peak;
        hit.noise = hit_noise;
        hit.start_count = longint'(hit_start_count);
        hit.count = now_count();
        hits.push_back(hit);
      end
    end
    hit_waiting <= rst_n && hit_valid === 1'b1 && hit_ready !== 1'b1;
    hit_held <= hit_fields;
  end

  // APB masters, driven at the rising edge and sampled in the middle of the cycle; a tracking
  // access must complete within 4 fe_clk and 6 clk cycles of its access phase while both clocks run
  bit relaxed = 1'b0;
  int trk_slow = 0;
  time trk_longest = 0;

  task automatic apb(input bit to_tracking, input bit write, input logic [13:0] addr,
                     input logic [31:0] wdata, output logic [31:0] rdata, output bit error);
    int waits;
    time begun;
    bit ready;
    @(posedge clk);
    if (to_tracking) begin
      trk_psel <= 1'b1;
      trk_penable <= 1'b0;
      trk_pwrite <= write;
      trk_paddr <= addr[11:0];
      trk_pwdata <= wdata;
      trk_pstrb <= write ? 4'hf : 4'h0;
    end else begin
      acq_psel <= 1'b1;
      acq_penable <= 1'b0;
      acq_pwrite <= write;
      acq_paddr <= addr;
      acq_pwdata <= wdata;
      acq_pstrb <= write ? 4'hf : 4'h0;
    end
    @(posedge clk);
    if (to_tracking) trk_penable <= 1'b1;
    else acq_penable <= 1'b1;
    begun = $time;
    waits = 0;
    forever begin
      @(negedge clk);
      ready = to_tracking ? trk_pready === 1'b1 : acq_pready === 1'b1;
      rdata = to_tracking ? trk_prdata : acq_prdata;
      error = to_tracking ? trk_pslverr : acq_pslverr;
      @(posedge clk);
      if (ready) break;
      waits++;
      if (waits > 200000) begin
        fail($sformatf("%s APB access to 0x%04h never completed", to_tracking ? "tracking" : "acquisition",
                       addr));
        break;
      end
    end
    if (to_tracking) begin
      trk_psel <= 1'b0;
      trk_penable <= 1'b0;
    end else begin
      acq_psel <= 1'b0;
      acq_penable <= 1'b0;
    end
    if ($isunknown(error)) fail($sformatf("PSLVERR unknown at 0x%04h", addr));
    if (!write && $isunknown(rdata)) fail($sformatf("PRDATA unknown at 0x%04h: %h", addr, rdata));
    if (relaxed) relaxed = 1'b0;
    else if (to_tracking) begin
      if ($time - begun > trk_longest) trk_longest = $time - begun;
      if ($time - begun > 4 * FE_PERIOD + 7 * CLK_PERIOD) trk_slow++;
    end else if (addr < CODE_RAM_BASE ? waits != 1 : waits > 48)
      fail($sformatf("acquisition access to 0x%04h took %0d wait states", addr, waits));
  endtask

  task automatic acq_write(input logic [13:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    bit error;
    apb(1'b0, 1'b1, addr, data, unused, error);
    check(!error, $sformatf("acquisition write 0x%08h to 0x%04h: PSLVERR", data, addr));
  endtask

  task automatic acq_read(input logic [13:0] addr, output logic [31:0] data);
    bit error;
    apb(1'b0, 1'b0, addr, 32'h0, data, error);
    check(!error, $sformatf("acquisition read of 0x%04h: PSLVERR", addr));
  endtask

  task automatic trk_write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    bit error;
    apb(1'b1, 1'b1, 14'(addr), data, unused, error);
    check(!error, $sformatf("tracking write 0x%08h to 0x%03h: PSLVERR", data, addr));
  endtask

  task automatic trk_read(input logic [11:0] addr, output logic [31:0] data);
    bit error;
    apb(1'b1, 1'b0, 14'(addr), 32'h0, data, error);
    check(!error, $sformatf("tracking read of 0x%03h: PSLVERR", addr));
  endtask

  task automatic trk_expect(input logic [11:0] addr, input logic [31:0] expected, input string what);
    logic [31:0] data;
    trk_read(addr, data);
    check(data === expected, $sformatf("tracking %s reads 0x%08h, expected 0x%08h", what, data, expected));
  endtask

  function automatic logic [11:0] channel_reg(int channel, logic [11:0] offset);
    return TRK_CHANNEL_BASE + 12'(channel * TRK_CHANNEL_STRIDE) + offset;
  endfunction

  // the bus clock runs for the acquisition and for each tracking service
  bit acq_running = 1'b1;

  task automatic bus_on();
    if (!clk_run) begin
      clk_run = 1'b1;
      repeat (3) @(posedge clk);
    end
  endtask

  task automatic bus_off();
    if (!acq_running) begin
      @(negedge clk);
      clk_run = 1'b0;
    end
  endtask

  // the live count must lie between the counts at the start and the end of its read
  task automatic check_count(string when);
    logic [31:0] low;
    logic [31:0] high;
    longint lower;
    longint upper;
    longint value;
    lower = now_count();
    trk_read(TRK_COUNT_LO, low);
    upper = now_count();
    trk_read(TRK_COUNT_HI, high);
    value = longint'({high, low});
    check(value >= lower && value <= upper, $sformatf(
          "%s: COUNT %0d outside the counts %0d to %0d of its read", when, value, lower, upper));
  endtask

  function automatic longint floor_mod(longint value, longint modulus);
    longint r;
    r = value % modulus;
    return r < 0 ? r + modulus : r;
  endfunction

  // acquisition truth: samples from the snapshot start to the next code epoch, Doppler in Hz
  function automatic int truth_code_phase(int satellite, longint start);
    longint epoch;
    longint first;
    epoch = sys_epoch(satellite, start);
    first = sys_epoch_sample(satellite, epoch);
    if (first == start) return 0;
    return int'(sys_epoch_sample(satellite, epoch + 1) - start);
  endfunction

  // per-channel state of the tracking phase
  int channel_of[SATELLITES];
  longint start_sample[SATELLITES];
  bit locked[SATELLITES];
  bit synced[SATELLITES];
  longint lock_low[SATELLITES];
  longint lock_high[SATELLITES];
  longint sync_low[SATELLITES];
  longint sync_high[SATELLITES];
  longint first_bit[SATELLITES];
  int bit_position[SATELLITES];
  int entries[SATELLITES];
  int compared[SATELLITES];
  int mismatches[SATELLITES];
  int polarity[SATELLITES];
  int services = 0;
  longint snapshot_start = 0;
  longint acq_capture_cycle = 0;
  longint acq_done_cycle = 0;

  function automatic int satellite_of_channel(int channel);
    for (int s = 0; s < SATELLITES; s++) if (channel_of[s] == channel) return s;
    return -1;
  endfunction

  // acquisition: codes, capture, jobs and records
  task automatic run_acquisition();
    logic [31:0] data;
    logic [31:0] words[4];
    bit error;
    longint limit;

    relaxed = 1'b1;
    apb(1'b0, 1'b0, REG_ID, 32'h0, data, error);
    check(!error && data === id_reset(4, 1, 32), $sformatf("acquisition ID 0x%08h", data));

    // code slots
    for (int s = 0; s < SATELLITES; s++)
      for (int word = 0; word < CODE_WORDS_PER_SLOT; word++)
        acq_write(CODE_RAM_BASE + 14'(s * CODE_SLOT_BYTES + word * 4), sys_code_word(prn[s], word));
    for (int s = 0; s < SATELLITES; s++)
      for (int word = 0; word < CODE_WORDS_PER_SLOT; word++) begin
        acq_read(CODE_RAM_BASE + 14'(s * CODE_SLOT_BYTES + word * 4), data);
        check(data === sys_code_word(prn[s], word), $sformatf(
              "code slot %0d word %0d reads 0x%08h, expected 0x%08h", s, word, data,
              sys_code_word(prn[s], word)));
      end

    // capture with the port enabled
    acq_capture_cycle = acq_cycles;
    acq_write(REG_CTRL, 32'h0000_0005);
    limit = acq_cycles + 20000;
    do acq_read(REG_STATUS, data); while (!data[STATUS_CAPTURED] && acq_cycles < limit);
    acq_read(REG_ERROR_FLAGS, data);
    check(data == 0, $sformatf("capture start: ERROR_FLAGS 0x%02h", data));

    // jobs
    for (int s = 0; s < SATELLITES; s++) begin
      acq_write(REG_JOB_CODE, {16'd0, 8'(prn[s]), 2'b00, 6'(s)});
      acq_write(REG_JOB_SEARCH, {11'd0, 5'(JOB_M), 3'd0, 5'(JOB_ROWS), 8'd0});
      acq_write(REG_JOB_THRESHOLD, 32'(JOB_THRESHOLD));
      acq_write(REG_JOB_PUSH, 32'h0);
    end

    limit = acq_cycles + 2_000_000;
    do begin
      repeat (2000) @(posedge clk);
      acq_read(REG_STATUS, data);
    end while (!data[STATUS_FILLED_LSB] && acq_cycles < limit);
    acq_read(REG_START_COUNT_LO, words[0]);
    acq_read(REG_START_COUNT_HI, words[1]);
    snapshot_start = longint'({words[1], words[0]});
    $display("tb_system: snapshot starts at count %0d", snapshot_start);

    // records
    limit = acq_cycles + 3_000_000;
    do begin
      repeat (5000) @(posedge clk);
      acq_read(REG_RESULT_LEVEL, data);
    end while (int'(data[5:0]) < SATELLITES && acq_cycles < limit);
    check(int'(data[5:0]) == SATELLITES, $sformatf(
          "%0d of %0d records after %0d cycles", data[5:0], SATELLITES, acq_cycles - acq_capture_cycle));
    acq_done_cycle = acq_cycles;

    for (int s = 0; s < SATELLITES && s < int'(data[5:0]); s++) begin
      int phase;
      int expected_phase;
      int distance;
      real dop;
      real expected_dop;
      for (int w = 0; w < 4; w++) acq_read(REG_RESULT_WORD0 + 14'(4 * w), words[w]);
      acq_write(REG_RESULT_POP, 32'h0);
      phase = int'(words[1][13:0]);
      dop = 250.0 * real'($signed(words[1][31:16]));
      expected_phase = truth_code_phase(s, snapshot_start);
      expected_dop = sys_doppler(s, snapshot_start);
      distance = int'(floor_mod(longint'(phase) - longint'(expected_phase) + 8184, 16368)) - 8184;
      $display("tb_system: record %0d prn %0d kind %0d rank %0d phase %0d (truth %0d) doppler %0.0f Hz (truth %0.1f)",
               s, words[0][7:0], words[0][15:14], words[0][19:18], phase, expected_phase, dop,
               expected_dop);
      check(words[0][7:0] == 8'(prn[s]) && words[0][13:8] == 6'(s) && words[0][31:24] == 8'(s),
            $sformatf("record %0d: word 0 0x%08h, expected prn %0d slot %0d seq %0d", s, words[0],
                      prn[s], s, s));
      check(words[0][15:14] == KIND_HIT && !words[0][17], $sformatf(
            "record %0d (prn %0d): kind %0d coarse %0d, a hit with a fine step expected", s, prn[s],
            words[0][15:14], words[0][17]));
      check(distance >= -PHASE_TOLERANCE && distance <= PHASE_TOLERANCE, $sformatf(
            "record %0d (prn %0d): code phase %0d, truth %0d", s, prn[s], phase, expected_phase));
      check(dop - expected_dop <= DOPPLER_TOLERANCE && expected_dop - dop <= DOPPLER_TOLERANCE,
            $sformatf("record %0d (prn %0d): Doppler %0.0f Hz, truth %0.1f Hz", s, prn[s], dop,
                      expected_dop));

      // the same hit across the port
      if (s < hits.size()) begin
        check(hits[s].prn == int'(words[0][7:0]) && hits[s].seq == int'(words[0][31:24]) &&
                hits[s].code_phase == phase && hits[s].doppler == int'($signed(words[1][31:16])) &&
                hits[s].peak == words[2] && hits[s].noise == words[3] &&
                hits[s].start_count == snapshot_start,
              $sformatf("hit %0d: prn %0d seq %0d phase %0d doppler %0d start %0d, record 0x%08h 0x%08h start %0d",
                        s, hits[s].prn, hits[s].seq, hits[s].code_phase, hits[s].doppler,
                        hits[s].start_count, words[0], words[1], snapshot_start));
      end
    end

    limit = acq_cycles + 100_000;
    do acq_read(REG_STATUS, data); while (data[STATUS_BUSY] && acq_cycles < limit);
    check(!data[STATUS_BUSY] && data[13:8] == 0, $sformatf("acquisition STATUS 0x%08h after the records", data));
    acq_read(REG_RESULT_LEVEL, data);
    check(data[5:0] == 0, $sformatf("RESULT_LEVEL %0d after the records", data[5:0]));
    check(hits.size() == SATELLITES, $sformatf("%0d hits crossed the port, %0d expected", hits.size(),
                                               SATELLITES));
  endtask

  // tracking set-up, while every channel is idle
  task automatic configure_tracking();
    relaxed = 1'b1;
    trk_expect(TRK_ID, TRK_ID_RESET, "ID");
    trk_expect(TRK_IF_STEP, TRK_IF_STEP_RESET, "IF_STEP");
    trk_write(TRK_LOCK_TIME, LOCK_TIME_VALUE);
    trk_write(TRK_PULL_IN_CFG, PULL_IN_CFG_VALUE);
    trk_write(TRK_FIFO_CFG, 32'd1);
    trk_write(TRK_MEAS_PERIOD, 32'd0);
    trk_write(TRK_IRQ_ENABLE, IRQ_LOCK | IRQ_BIT_SYNC | IRQ_FIFO_LEVEL | IRQ_FAULTS);
    trk_expect(TRK_LOCK_TIME, LOCK_TIME_VALUE, "LOCK_TIME");
    trk_expect(TRK_PULL_IN_CFG, PULL_IN_CFG_VALUE, "PULL_IN_CFG");
    trk_expect(TRK_FIFO_CFG, 32'd1, "FIFO_CFG");
    trk_expect(TRK_STATUS, 32'd0, "STATUS");
    check_count("set-up");
  endtask

  // every hit starts the lowest idle channel, with the start sample of the handoff rule
  task automatic check_starts();
    logic [31:0] data;
    logic [31:0] low;
    bit error;
    longint limit;
    bit all_busy;

    limit = now_count() + 2 * SAMPLES_PER_MS;
    do begin
      trk_read(TRK_STATUS, data);
      all_busy = data[SATELLITES-1:0] == '1;
    end while (!all_busy && now_count() < limit);
    check(all_busy && data[CHANNELS-1:SATELLITES] == 0, $sformatf(
          "tracking STATUS 0x%08h after %0d hits, channels 0 to %0d busy expected", data, hits.size(),
          SATELLITES - 1));

    for (int s = 0; s < SATELLITES; s++) begin
      longint x;
      longint period;
      longint first_allowed;
      longint last_allowed;
      bit matched;
      int seq;
      channel_of[s] = s;
      seq = s < hits.size() ? hits[s].seq : s;
      trk_read(channel_reg(s, CH_SOURCE), data);
      check(data[9:0] == 10'(sys_g2(prn[s])) && !data[10] && !data[11] && data[23:16] == 8'(seq) &&
              data[31:24] == 8'(prn[s]),
            $sformatf("channel %0d: CH_SOURCE 0x%08h, expected G2 0x%03h prn %0d seq %0d", s, data,
                      sys_g2(prn[s]), prn[s], seq));
      trk_read(channel_reg(s, CH_START_LO), low);
      trk_read(channel_reg(s, CH_START_HI), data);
      start_sample[s] = longint'({data, low});
      if (s >= hits.size()) continue;

      // the hit's epochs from S + p on, the first at or after N + START_MARGIN, with N taken near the
      // bus handshake because the crossing delay is not specified
      period = (SAMPLES_PER_MS <<< 32) - 64'sd11155759 * longint'(hits[s].doppler);
      x = (hits[s].start_count + longint'(hits[s].code_phase)) <<< 32;
      first_allowed = (hits[s].count - 64 + START_MARGIN) <<< 32;
      last_allowed = (hits[s].count + 64 + START_MARGIN) <<< 32;
      while (x < first_allowed) x += period;
      matched = 1'b0;
      do begin
        if (start_sample[s] == (x + 64'hffff_ffff) >>> 32) matched = 1'b1;
        x += period;
      end while (x - period < last_allowed);
      check(matched, $sformatf(
            "channel %0d: start sample %0d is no epoch of its hit (start %0d, phase %0d, doppler %0d) after count %0d + START_MARGIN",
            s, start_sample[s], hits[s].start_count, hits[s].code_phase, hits[s].doppler,
            hits[s].count));
      $display("tb_system: channel %0d prn %0d seq %0d taken at count %0d, start sample %0d", s,
               prn[s], seq, hits[s].count, start_sample[s]);
    end
    trk_expect(TRK_FLAGS, 32'd0, "FLAGS after the hits");
    trk_expect(TRK_DROP_COUNTS, 32'd0, "DROP_COUNTS after the hits");

    // loop registers are fixed while a channel is busy
    apb(1'b1, 1'b1, 14'(TRK_LOCK_TIME), 32'h0001_0001, data, error);
    check(error === 1'b1, "LOCK_TIME written while channels are busy without PSLVERR");
    trk_expect(TRK_LOCK_TIME, LOCK_TIME_VALUE, "LOCK_TIME after a refused write");
  endtask

  // a bit entry committed at a count from low to high ends a harness bit whose end plus UPDATE_LAG
  // must fall in that window
  task automatic take_bit(input logic [31:0] entry, input longint low, input longint high);
    int s;
    int channel;
    longint reference;
    longint index;
    longint commit;
    int value;
    int sign;
    channel = int'(entry[3:0]);
    s = satellite_of_channel(channel);
    if (s < 0) begin
      fail($sformatf("bit entry 0x%08h of channel %0d, which no hit started", entry, channel));
      return;
    end
    check(synced[s], $sformatf("channel %0d: bit entry 0x%08h before bit sync was seen", channel, entry));
    check(int'(entry[31:16]) == entries[s], $sformatf(
          "channel %0d: bit entry index %0d, expected %0d", channel, entry[31:16], entries[s]));

    reference = low - UPDATE_LAG - 64;
    index = sys_bit_index(s, reference);
    commit = sys_epoch_sample(s, longint'(bit_offset[s]) + 20 * index) - 1 + UPDATE_LAG;
    check(commit >= low - BIT_TIME_TOLERANCE && commit <= high + BIT_TIME_TOLERANCE, $sformatf(
          "channel %0d: bit entry 0x%08h pushed between counts %0d and %0d, but harness bit %0d ends for a commit at %0d",
          channel, entry, low, high, index, commit));
    if (entries[s] == 0)
      check(index == first_bit[s], $sformatf(
            "channel %0d: the first bit entry is harness bit %0d, the first whole bit after sync is %0d",
            channel, index, first_bit[s]));

    value = sys_bit_value(s, index);
    sign = entry[4] ? -1 : 1;
    if (entries[s] == 0) polarity[s] = sign * value;
    else begin
      compared[s]++;
      if (sign * polarity[s] != value) begin
        mismatches[s]++;
        fail($sformatf("channel %0d: bit %0d (harness bit %0d) reads %0d, expected %0d", channel,
                       entries[s], index, sign * polarity[s], value));
      end
    end
    entries[s]++;
  endtask

  // one interrupt: clear what was seen, then read the channels and the FIFO, so an event after the
  // clear raises the interrupt again
  task automatic service();
    logic [31:0] status;
    logic [31:0] data;
    longint rise;
    longint low;
    bus_on();
    rise = irq_rise;
    low = rise - 4;
    services++;
    trk_read(TRK_IRQ_STATUS, status);
    if (status != 0) trk_write(TRK_IRQ_STATUS, status);
    if ((status & IRQ_FAULTS) != 0) begin
      trk_read(TRK_FLAGS, data);
      fail($sformatf("tracking IRQ_STATUS 0x%03h at count %0d, FLAGS 0x%02h", status, rise, data));
    end

    if ((status & (IRQ_LOCK | IRQ_BIT_SYNC | IRQ_LOSS | IRQ_OVERRUN)) != 0) begin
      for (int s = 0; s < SATELLITES; s++) begin
        trk_read(channel_reg(channel_of[s], CH_STATUS), data);
        check(data[1:0] != 0 && !data[5], $sformatf(
              "channel %0d: CH_STATUS 0x%08h at count %0d, running without OVERRUN expected",
              channel_of[s], data, now_count()));
        if (data[1:0] == 3 && !locked[s]) begin
          locked[s] = 1'b1;
          lock_low[s] = low;
          lock_high[s] = now_count();
          $display("tb_system: channel %0d in track between counts %0d and %0d", channel_of[s],
                   lock_low[s], lock_high[s]);
        end
        if (data[4] && !synced[s]) begin
          longint epoch;
          longint other;
          int expected_position;
          synced[s] = 1'b1;
          sync_low[s] = low;
          sync_high[s] = now_count();
          bit_position[s] = int'(data[12:8]);
          check(data[1:0] == 3, $sformatf("channel %0d: BIT_SYNC in state %0d", channel_of[s], data[1:0]));

          // channel period p holds harness epoch e0 + p, and bits start at epochs offset + 20 k
          epoch = sys_epoch(s, start_sample[s] + SAMPLES_PER_MS / 2);
          expected_position = int'(floor_mod(longint'(bit_offset[s]) - epoch, 20));
          check(bit_position[s] == expected_position, $sformatf(
                "channel %0d: BIT_POSITION %0d, expected %0d", channel_of[s], bit_position[s],
                expected_position));

          // the synchronizing dump ends UPDATE_LAG before its commit, and bit 0 is the first bit
          // that starts after it
          epoch = sys_epoch(s, sync_low[s] - UPDATE_LAG - SAMPLES_PER_MS / 2);
          other = sys_epoch(s, sync_high[s] - UPDATE_LAG - SAMPLES_PER_MS / 2);
          check(epoch == other, $sformatf(
                "channel %0d: bit sync seen between counts %0d and %0d, too wide to name its dump",
                channel_of[s], sync_low[s], sync_high[s]));
          epoch++;
          while (floor_mod(epoch - longint'(bit_offset[s]), 20) != 0) epoch++;
          first_bit[s] = sys_bit_index(s, sys_epoch_sample(s, epoch));
          $display("tb_system: channel %0d in bit sync between counts %0d and %0d, position %0d, first bit %0d",
                   channel_of[s], sync_low[s], sync_high[s], bit_position[s], first_bit[s]);
          $fflush();
        end
      end
    end

    if ((status & IRQ_FIFO_LEVEL) != 0) begin
      int level;
      longint high;
      trk_read(TRK_STATUS, data);
      high = now_count();
      level = int'(data[21:16]);
      for (int i = 0; i < level; i++) begin
        trk_read(TRK_BIT_DATA, data);
        trk_write(TRK_BIT_POP, 32'h0);
        take_bit(data, low, high);
      end
    end
    bus_off();
  endtask

  function automatic bit enough_bits();
    for (int s = 0; s < SATELLITES; s++) if (compared[s] < TARGET_BITS) return 1'b0;
    return 1'b1;
  endfunction

  task automatic final_checks();
    logic [31:0] data;
    bus_on();
    for (int s = 0; s < SATELLITES; s++) begin
      real step;
      real expected;
      trk_read(channel_reg(channel_of[s], CH_STATUS), data);
      check(data[1:0] == 3 && data[4] && !data[5], $sformatf(
            "channel %0d: CH_STATUS 0x%08h at the end, track and bit sync expected", channel_of[s], data));
      $display("tb_system: channel %0d prn %0d CN0 %0.2f dB-Hz (truth %0.1f)", channel_of[s], prn[s],
               real'(data[23:16]) / 4.0, cn0[s]);
      trk_read(channel_reg(channel_of[s], CH_CARRIER), data);
      step = real'($signed(data - TRK_IF_STEP_RESET)) * SAMPLE_RATE / 4294967296.0;
      expected = sys_doppler(s, now_count());
      check(step - expected <= CARRIER_TOLERANCE && expected - step <= CARRIER_TOLERANCE, $sformatf(
            "channel %0d: carrier step 0x%08h is %0.1f Hz of Doppler, truth %0.1f Hz", channel_of[s],
            data, step, expected));
    end
    trk_expect(TRK_FLAGS, 32'd0, "FLAGS at the end");
    trk_expect(TRK_DROP_COUNTS, 32'd0, "DROP_COUNTS at the end");
    trk_expect(TRK_FIFO_DROPS, 32'd0, "FIFO_DROPS at the end");
    check_count("end");
    bus_off();
  endtask

  task automatic finish_test();
    int counted;
    int total;
    counted = sys_simulator_errors(0);
    if (counted > 0) begin
      $display("tb_system: %0d assertion failures in the design", counted);
      errors += counted;
    end
    check(trk_slow == 0, $sformatf(
          "%0d tracking accesses took longer than 4 fe_clk and 6 clk cycles, the longest %0d ps",
          trk_slow, trk_longest));
    total = 0;
    for (int s = 0; s < SATELLITES; s++) begin
      check(locked[s] && synced[s], $sformatf("channel %0d (prn %0d): track %0d, bit sync %0d",
                                              channel_of[s], prn[s], locked[s], synced[s]));
      check(compared[s] >= MIN_BITS && mismatches[s] == 0, $sformatf(
            "channel %0d (prn %0d): %0d bits compared, %0d wrong, at least %0d right expected",
            channel_of[s], prn[s], compared[s], mismatches[s], MIN_BITS));
      total += compared[s];
      if (locked[s])
        $display("tb_system: channel %0d prn %0d: track %0.1f ms after its start (seen by count %0d), bit sync %0.1f ms, position %0d, %0d bits compared, %0d wrong",
                 channel_of[s], prn[s], real'(lock_low[s] + 4 - start_sample[s]) / real'(SAMPLES_PER_MS),
                 lock_high[s],
                 synced[s] ? real'(sync_low[s] + 4 - start_sample[s]) / real'(SAMPLES_PER_MS) : -1.0,
                 bit_position[s], compared[s], mismatches[s]);
    end
    $display("tb_system: %0d hits, %0d acquisition cycles (%0d for the capture and jobs), %0d bus cycles, %0d samples, %0d interrupts served, %0d bits compared, longest tracking access %0d ps",
             hits.size(), acq_cycles, acq_done_cycle - acq_capture_cycle, clk_cycles, now_count(),
             services, total, trk_longest);
    $display("tb_system: %s, %0d checks, %0d errors", errors == 0 ? "PASSED" : "FAILED", checks, errors);
    if (errors != 0) $fatal(1, "tb_system: failed with %0d errors", errors);
    $finish;
  endtask

  longint signal_seed;

  initial begin
    real cn0_all;
    void'(sys_simulator_errors(1000000));
    if ($value$plusargs("cn0=%f", cn0_all)) begin
      for (int s = 0; s < SATELLITES; s++) cn0[s] = cn0_all;
      $display("tb_system: every satellite at %0.1f dB-Hz", cn0_all);
    end
    for (int s = 0; s < SATELLITES; s++) begin
      sys_add_satellite(prn[s], cn0[s], doppler[s], doppler_rate[s], code_phase[s], bit_offset[s],
                        ALTERNATING_BITS);
      channel_of[s] = -1;
      locked[s] = 1'b0;
      synced[s] = 1'b0;
      entries[s] = 0;
      compared[s] = 0;
      mismatches[s] = 0;
      polarity[s] = 1;
      bit_position[s] = -1;
      first_bit[s] = -1;
    end
    signal_seed = DEFAULT_SIGNAL_SEED;
    void'($value$plusargs("signal_seed=%d", signal_seed));
    $display("tb_system: signal seed %0d", signal_seed);
    if (sys_start(signal_seed) != 0) begin
      fail("the signal harness refused the satellites");
      finish_test();
    end

    // both resets at power-on, the front end released half a period after an edge
    #100;
    rst_n = 1'b0;
    fe_rst_n = 1'b0;
    clk_run = 1'b1;
    repeat (4) @(posedge fe_clk);
    #(FE_PERIOD / 4);
    fe_rst_n = 1'b1;
    repeat (12) @(posedge clk);
    #(CLK_PERIOD / 3);
    rst_n = 1'b1;
    repeat (8) @(posedge fe_clk);

    configure_tracking();
    run_acquisition();
    check_starts();

    // without a hit no channel runs, so waiting for bits would only run to the deadline
    if (hits.size() == 0) begin
      fail("no hit to track");
      finish_test();
    end

    // the acquisition core's clock stops, and the bus clock runs only for accesses from here on
    @(negedge clk);
    acq_clock_on = 1'b0;
    acq_running = 1'b0;
    bus_off();
    $display("tb_system: acquisition done at count %0d after %0d cycles, tracking on the bus clock alone",
             now_count(), acq_cycles);
    $fflush();

    deadline_count = snapshot_start + TRACK_LIMIT;
    while (!enough_bits()) begin
      wait (trk_irq === 1'b1 || deadline);
      if (deadline) begin
        fail($sformatf("count %0d reached before every channel had %0d bits", now_count(), TARGET_BITS));
        break;
      end
      service();
    end

    final_checks();
    finish_test();
  end

endmodule
