package tb_trk_pkg;

  import tb_check_pkg::*;
  import tb_trk_regs_pkg::*;

  localparam int BLOCK = 4096;

  import "DPI-C" function int tb_trk_simulator_errors(input int limit);
  import "DPI-C" function void tb_trk_signal_config(
    input real sigma,
    input real threshold,
    input int noise,
    input longint seed
  );
  import "DPI-C" function int tb_trk_satellite(
    input int prn,
    input real cn0,
    input real doppler,
    input real doppler_rate,
    input real code_phase,
    input real carrier_phase,
    input int bit_offset,
    input longint on_sample
  );
  import "DPI-C" function longint tb_trk_satellite_off(
    input int satellite,
    input longint from
  );
  import "DPI-C" function void tb_trk_open();
  import "DPI-C" function void tb_trk_block(
    input longint index,
    output bit [2*BLOCK-1:0] codes
  );
  import "DPI-C" function void tb_trk_fe_reset();
  import "DPI-C" function void tb_trk_fe_base(input longint stream_index);
  import "DPI-C" function longint tb_trk_model_count();
  import "DPI-C" function int tb_trk_model_busy(input longint n);
  import "DPI-C" function longint tb_trk_last_dump(
    input int channel,
    output int carrier,
    output int code,
    output int loss
  );
  import "DPI-C" function void tb_trk_write(
    input longint n,
    input int address,
    input int data,
    input int strobe_ok,
    output int slverr
  );
  import "DPI-C" function int tb_trk_read(
    input longint n,
    input int address,
    output int slverr
  );
  import "DPI-C" function void tb_trk_hit(
    input longint n,
    input int prn,
    input int seq,
    input int code_phase,
    input int doppler,
    input longint start_count
  );
  import "DPI-C" function int tb_trk_cycle(
    input longint n,
    input int irq
  );
  import "DPI-C" function void tb_trk_channel_events(
    input int channel,
    input longint n,
    input int events,
    input int bit_index
  );
  import "DPI-C" function void tb_trk_dump(
    input int channel,
    input longint n,
    input int ie,
    input int qe,
    input int ip,
    input int qp,
    input int il,
    input int ql,
    input int generation,
    input int ms
  );
  import "DPI-C" function void tb_trk_take(
    input int channel,
    input longint n,
    input int generation,
    input int ms
  );
  import "DPI-C" function void tb_trk_result(
    input int channel,
    input longint n,
    input int carrier,
    input int code,
    input int generation,
    input int flags,
    input int position,
    input int cn0,
    input int index
  );
  import "DPI-C" function void tb_trk_start(
    input int channel,
    input longint n,
    input int g2,
    input longint start_sample,
    input int code_frac,
    input int carrier,
    input int code_step,
    input int doppler_step,
    input int prn,
    input int seq,
    input int software
  );
  import "DPI-C" function void tb_trk_hit_truth(
    input int satellite,
    input longint start_count,
    output int code_phase,
    output int doppler
  );
  import "DPI-C" function int tb_trk_g2(input int prn);
  import "DPI-C" function longint tb_trk_start_truth(
    input int satellite,
    input longint from,
    output int code_frac,
    output int carrier,
    input int unsigned if_step
  );
  import "DPI-C" function void tb_trk_bind_satellite(
    input int channel,
    input int satellite
  );
  import "DPI-C" function void tb_trk_bit_truth(
    input int channel,
    input longint commit,
    input int value
  );
  import "DPI-C" function longint tb_trk_truth_bits(input int channel);
  import "DPI-C" function longint tb_trk_stat(input int which);
  import "DPI-C" function void tb_trk_final(input longint n);

  localparam int STAT_CHECKS = 0;
  localparam int STAT_ERRORS = 1;
  localparam int STAT_DUMPS = 2;
  localparam int STAT_RESULTS = 3;
  localparam int STAT_COMMITS = 4;
  localparam int STAT_STARTS = 5;
  localparam int STAT_BITS = 6;
  localparam int STAT_BITS_DROPPED = 7;
  localparam int STAT_TICKS = 8;
  localparam int STAT_STOPPED_MISSING = 9;
  localparam int STAT_IRQ_CYCLES = 10;
  localparam int STAT_START_NOTES = 11;
  localparam int STAT_WRONG_DUMPS = 12;
  localparam int STAT_WRONG_RESULTS = 13;
  localparam int STAT_WRONG_COMMITS = 14;
  localparam int STAT_WRONG_STARTS = 15;
  localparam int STAT_WRONG_IRQ = 16;
  localparam int STAT_WRONG_BITS = 17;

  // mismatches of register accesses, by kind
  longint wrong_reads = 0;
  longint wrong_slverr = 0;

  // front-end timeline: edges since the start, a copy of fe_clk for the monitors of gated units, the
  // count of the current cycle (negative before count 0 and in reset) and the stream sample driven
  // at each recent edge
  longint fe_edges = 0;
  logic fe_clock = 1'b0;
  longint fe_count = -3;
  bit fe_in_reset = 1'b1;
  longint stream_base = -1;
  logic [1:0] driven[256];

  function automatic logic [1:0] sample_at_count(longint count);
    return driven[(stream_base + count) % 256];
  endfunction

  // events seen at the unit ports, each with the count of its cycle
  typedef struct {
    longint count;
    bit write;
    logic [11:0] addr;
    logic [31:0] wdata;
    bit strb_ok;
  } reg_event_t;

  typedef struct {
    longint count;
    bit write;
    logic [11:0] addr;
    logic [31:0] data;
    bit slverr;
  } reg_expect_t;

  typedef struct {
    longint count;
    int prn;
    int seq;
    int code_phase;
    int doppler;
    longint start_count;
  } hit_event_t;

  localparam int EV_COMMIT = 0;
  localparam int EV_DUMP = 1;
  localparam int EV_TAKE = 2;
  localparam int EV_RESULT = 3;
  localparam int EV_START = 4;

  typedef struct {
    longint count;
    int kind;
    int channel;
    longint wide;
    int value[10];
  } unit_event_t;

  reg_event_t reg_events[$];
  reg_expect_t reg_expects[$];
  hit_event_t hit_events[$];
  hit_event_t offered[$];
  bit offered_cut = 1'b0;
  unit_event_t unit_events[$];

  // figures of the run
  longint reg_accesses = 0;
  longint hits_seen = 0;
  longint lock_events = 0;
  longint sync_events = 0;
  longint loss_events = 0;
  longint bit_events = 0;
  longint dump_events = 0;
  longint result_events = 0;
  longint start_events = 0;
  int last_bit_channel = -1;
  longint last_loss_count[CHANNELS];
  longint last_lock_count[CHANNELS];
  longint last_sync_count[CHANNELS];
  bit truth_enabled = 1'b0;
  longint first_dump_count[CHANNELS];
  longint last_dump_count[CHANNELS];
  longint last_take_count[CHANNELS];
  longint dumps_by_channel[CHANNELS];
  bit dump_waiting[CHANNELS];
  longint last_cmd_count = -1;
  int meas_overwrites = 0;
  int max_requests = 0;

  function automatic void clear_channel_figures();
    for (int c = 0; c < CHANNELS; c++) begin
      first_dump_count[c] = -1;
      last_dump_count[c] = -1;
      last_take_count[c] = -1;
      dumps_by_channel[c] = 0;
      dump_waiting[c] = 1'b0;
      last_loss_count[c] = -1;
      last_lock_count[c] = -1;
      last_sync_count[c] = -1;
    end
  endfunction

  function automatic void push_unit(longint count, int kind, int channel, longint wide,
                                    int v0 = 0, int v1 = 0, int v2 = 0, int v3 = 0, int v4 = 0,
                                    int v5 = 0, int v6 = 0, int v7 = 0, int v8 = 0, int v9 = 0);
    unit_event_t e;
    e.count = count;
    e.kind = kind;
    e.channel = channel;
    e.wide = wide;
    e.value = '{v0, v1, v2, v3, v4, v5, v6, v7, v8, v9};
    unit_events.push_back(e);
  endfunction

  // one cycle of the model: accesses and hits of cycle n, then its sample, then what the units
  // showed in that cycle; called in the cycle after n, with irq of that cycle
  function automatic void model_cycle(longint n, bit irq);
    int mask;
    int slverr;
    int data;
    bit claimed[CHANNELS];
    while (reg_events.size() > 0 && reg_events[0].count <= n) begin
      reg_event_t e;
      reg_expect_t x;
      e = reg_events.pop_front();
      x.count = e.count;
      x.write = e.write;
      x.addr = e.addr;
      if (e.write) begin
        tb_trk_write(e.count, int'(e.addr), int'(e.wdata), int'(e.strb_ok), slverr);
        x.data = 0;
      end else begin
        data = tb_trk_read(e.count, int'(e.addr), slverr);
        x.data = data;
      end
      x.slverr = slverr != 0;
      reg_expects.push_back(x);
      if (e.write && e.addr == REG_CH_CMD) last_cmd_count = e.count;
    end
    while (hit_events.size() > 0 && hit_events[0].count <= n) begin
      hit_event_t h;
      h = hit_events.pop_front();
      if (offered.size() > 0) begin
        hit_event_t o;
        o = offered.pop_front();
        check(o.prn == h.prn && o.seq == h.seq && o.code_phase == h.code_phase &&
                16'(o.doppler) == 16'(h.doppler) && o.start_count == h.start_count, $sformatf(
              "handoff took prn %0d seq %0d phase %0d doppler %0d start %0d, offered prn %0d seq %0d phase %0d doppler %0d start %0d",
              h.prn, h.seq, h.code_phase, h.doppler, h.start_count, o.prn, o.seq, o.code_phase, o.doppler,
              o.start_count));
      end else if (!offered_cut) begin
        fail($sformatf("handoff took a hit (prn %0d seq %0d) that was never offered", h.prn, h.seq));
      end
      tb_trk_hit(h.count, h.prn, h.seq, h.code_phase, h.doppler, h.start_count);
    end
    mask = tb_trk_cycle(n, int'(irq));
    if (mask == 0 && unit_events.size() == 0) return;
    claimed = '{default: 1'b0};
    while (unit_events.size() > 0 && unit_events[0].count <= n) begin
      unit_event_t u;
      u = unit_events.pop_front();
      case (u.kind)
        EV_COMMIT: begin
          tb_trk_channel_events(u.channel, u.count, u.value[0], u.value[1]);
          claimed[u.channel] = 1'b1;
          if (truth_enabled && u.value[0][3]) tb_trk_bit_truth(u.channel, u.count, u.value[0] >> 4 & 1);
        end
        EV_DUMP:
        tb_trk_dump(u.channel, u.count, u.value[0], u.value[1], u.value[2], u.value[3], u.value[4],
                    u.value[5], u.value[6], u.value[7]);
        EV_TAKE: tb_trk_take(u.channel, u.count, u.value[0], u.value[1]);
        EV_RESULT:
        tb_trk_result(u.channel, u.count, u.value[0], u.value[1], u.value[2], u.value[3],
                      u.value[4], u.value[5], u.value[6]);
        EV_START:
        tb_trk_start(u.channel, u.count, u.value[0], u.wide, u.value[1], u.value[2], u.value[3],
                     u.value[4], u.value[5], u.value[6], u.value[7]);
        default: ;
      endcase
    end
    for (int c = 0; c < CHANNELS; c++)
      if (mask[c] && !claimed[c]) tb_trk_channel_events(c, n, 0, 0);
  endfunction

  // events of the cycles before a front-end reset, then the model's reset
  function automatic void model_reset();
    while (reg_events.size() > 0) begin
      reg_event_t e;
      reg_expect_t x;
      int slverr;
      e = reg_events.pop_front();
      x.count = e.count;
      x.write = e.write;
      x.addr = e.addr;
      x.data = 0;
      if (e.write) tb_trk_write(e.count, int'(e.addr), int'(e.wdata), int'(e.strb_ok), slverr);
      else x.data = tb_trk_read(e.count, int'(e.addr), slverr);
      x.slverr = slverr != 0;
      reg_expects.push_back(x);
    end
    while (hit_events.size() > 0) begin
      void'(hit_events.pop_front());
      if (offered.size() > 0) void'(offered.pop_front());
    end
    unit_events.delete();
    tb_trk_fe_reset();
  endfunction

  // summary line, and a failing exit on any error
  function automatic void finish(string test, longint fe_cycles);
    int counted;
    longint model_checks;
    longint model_errors;
    counted = tb_trk_simulator_errors(0);
    if (counted > reported) begin
      $display("tb_trk: %0d assertion failures outside the testbench", counted - reported);
      errors += counted - reported;
    end
    if (counted < 0)
      $display("tb_trk: this simulator reports assertion failures of the design in its exit status");
    tb_trk_final(fe_count);
    model_checks = tb_trk_stat(STAT_CHECKS);
    model_errors = tb_trk_stat(STAT_ERRORS);
    errors += int'(model_errors);
    $display(
        "tb_trk: dumps %0d, results %0d, commit cycles %0d, starts %0d, bit entries %0d pushed and %0d dropped, ticks %0d, stopped results missing %0d, irq cycles %0d, hit starts issued off the model's count %0d",
        tb_trk_stat(STAT_DUMPS), tb_trk_stat(STAT_RESULTS), tb_trk_stat(STAT_COMMITS),
        tb_trk_stat(STAT_STARTS), tb_trk_stat(STAT_BITS), tb_trk_stat(STAT_BITS_DROPPED),
        tb_trk_stat(STAT_TICKS), tb_trk_stat(STAT_STOPPED_MISSING), tb_trk_stat(STAT_IRQ_CYCLES),
        tb_trk_stat(STAT_START_NOTES));
    $display(
        "tb_trk: mismatches: %0d dumps, %0d results, %0d commit cycles, %0d starts, %0d irq cycles, %0d read data, %0d PSLVERR, %0d bits against the signal",
        tb_trk_stat(STAT_WRONG_DUMPS), tb_trk_stat(STAT_WRONG_RESULTS), tb_trk_stat(STAT_WRONG_COMMITS),
        tb_trk_stat(STAT_WRONG_STARTS), tb_trk_stat(STAT_WRONG_IRQ), wrong_reads, wrong_slverr,
        tb_trk_stat(STAT_WRONG_BITS));
    for (int c = 0; c < CHANNELS; c++)
      if (tb_trk_truth_bits(c) > 0) $display("tb_trk: channel %0d: %0d bits checked against the signal", c,
                                             tb_trk_truth_bits(c));
    $display("tb_trk: %s %s: %0d checks, %0d errors, %0d register accesses, %0d hits, %0d fe_clk cycles",
             test, errors == 0 ? "PASSED" : "FAILED", longint'(checks) + model_checks, errors,
             reg_accesses, hits_seen, fe_cycles);
    if (errors != 0) $fatal(1, "tb_trk: %s failed with %0d errors", test, errors);
    $finish;
  endfunction

endpackage
