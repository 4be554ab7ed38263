// signals of each test, before the first sample is made
function void configure(string name);
  real doppler;
  real phase;
  tb_trk_signal_config(1.0, 1.0, 1, longint'(rnd()));
  clear_channel_figures();
  case (name)
    "registers": void'(add_satellite(3, 40.0, 500.0));
    "one_channel": void'(add_satellite(7, 50.0, 1250.0));
    "twelve_channels", "fifo_full", "corners": begin
      doppler = -750.0 + 250.0 * rnd_range(0, 6);
      phase = rnd_real(0.0, 1022.0);
      for (int s = 0; s < CHANNELS; s++) void'(add_satellite(s + 1, 47.0, doppler, -1, phase));
    end
    "tr01_reuse": begin
      doppler = 250.0 * rnd_range(-4, 4);
      phase = rnd_real(0.0, 1022.0);
      for (int s = 0; s < 6; s++) void'(add_satellite(s + 1, 45.0, doppler, -1, phase));
      void'(add_satellite(20, 50.0, doppler + 2000.0));
    end
    "power": begin
      void'(add_satellite(5, 48.0, 750.0));
      void'(add_satellite(9, 46.0, -1250.0));
      void'(add_satellite(17, 47.0, 2000.0));
    end
    "stop_commit": void'(add_satellite(19, 52.0, 1750.0));
    "random": begin
      for (int s = 0; s < 6; s++)
        void'(add_satellite(s == 5 ? 133 : 2 * s + 3, rnd_real(40.0, 50.0), 250.0 * rnd_range(-12, 12)));
    end
    default: void'(add_satellite(11, 50.0, -1000.0));
  endcase
endfunction

task run_test(string name);
  case (name)
    "registers": test_registers();
    "one_channel": test_one_channel();
    "twelve_channels": test_twelve_channels(1'b0);
    "fifo_full": test_twelve_channels(1'b1);
    "hit_drops": test_hit_drops();
    "tr01_reuse": test_tr01_reuse();
    "tr02_tick": test_tr02_tick();
    "reset_fe": test_reset_fe();
    "reset_bus": test_reset_bus();
    "tr05_fe_reset_apb": test_tr05();
    "loss": test_loss();
    "random": test_random();
    "corners": test_corners();
    "doppler_limits": test_doppler_limits();
    "power": test_power();
    "stop_commit": test_stop_commit();
    default: fail($sformatf("no test %s", name));
  endcase
endtask

// reset values from the specification's tables, every writable field, strobes, unmapped
// addresses and commands; every read is also checked against the model
task test_registers();
  logic [31:0] data;
  logic [31:0] value;
  logic [11:0] unmapped[8] = '{12'h06C, 12'h078, 12'h07C, 12'h094, 12'h0FC, 12'h400, 12'h7FC, 12'hFFC};
  power_on();
  for (int i = 0; i < RW_REGS; i++) begin
    rd(RW_ADDRESS[i], data);
    check(data === RW_RESET[i], $sformatf(
          "reset value of 0x%03h: 0x%08h, the specification gives 0x%08h", RW_ADDRESS[i], data,
          RW_RESET[i]));
  end
  read_globals();
  for (int c = 0; c < CHANNELS; c++) read_all_channel(c);

  // every writable field, then back to the reset value
  for (int i = 0; i < RW_REGS; i++) begin
    if (RW_ADDRESS[i] == REG_ID || RW_ADDRESS[i] == REG_MEAS_PERIOD) continue;
    value = rnd();
    wr(RW_ADDRESS[i], value);
    rd(RW_ADDRESS[i], data);
    check(data === (value & RW_MASK[i]) || RW_MASK[i] == 0, $sformatf(
          "0x%03h reads 0x%08h after writing 0x%08h", RW_ADDRESS[i], data, value));
    wr(RW_ADDRESS[i], ~value);
    rd(RW_ADDRESS[i], data);
    wr(RW_ADDRESS[i], RW_RESET[i]);
  end

  // strobes other than 0xF, read-only and unmapped addresses, channel numbers above the last
  for (int i = 0; i < 6; i++) begin
    wr(REG_IF_STEP, rnd(), 4'(rnd_range(0, 14)));
    check(last_error, "write with a partial strobe without PSLVERR");
  end
  rd(REG_IF_STEP, data);
  foreach (unmapped[i]) begin
    logic [11:0] address;
    address = unmapped[i];
    wr(address, rnd());
    rd(address, data);
    check(!last_error && data == 0, $sformatf("unmapped 0x%03h: 0x%08h, PSLVERR %0b", address, data, last_error));
  end
  wr(REG_ID, rnd());
  wr(REG_STATUS, rnd());
  wr(channel_reg(4, CH_CARRIER), rnd());
  for (int c = CHANNELS; c < 16; c++) begin
    wr(REG_CH_CMD, cmd_start(c));
    check(last_error, $sformatf("CH_CMD start of channel %0d without PSLVERR", c));
    wr(REG_CH_CMD, cmd_stop(c));
  end
  wr(REG_CH_CMD, cmd_stop(2));
  wr(REG_BIT_POP, rnd());
  rd(REG_FLAGS, data);
  check(data[FLAG_POP_EMPTY], $sformatf("FLAGS 0x%02h after a pop of the empty FIFO", data));
  wr(REG_FLAGS, FLAGS_ALL);
  rd(REG_FLAGS, data);

  // measurement ticks by request and by period, and the live count
  wr(REG_CTRL, 32'h1);
  rd(REG_MEAS_TICK, data);
  check(data == 1, $sformatf("MEAS_TICK %0d after one request", data));
  rd(REG_MEAS_COUNT_LO, data);
  rd(REG_MEAS_COUNT_HI, data);
  wr(REG_MEAS_PERIOD, 32'd3000);
  fe_cycles(10000);
  rd(REG_MEAS_TICK, data);
  check(data >= 4, $sformatf("MEAS_TICK %0d after 10000 cycles of a 3000-sample period", data));
  wr(REG_MEAS_PERIOD, 32'd0);
  rd(REG_MEAS_TICK, value);
  fe_cycles(8000);
  rd(REG_MEAS_TICK, data);
  check(data == value, "a measurement tick with MEAS_PERIOD 0");
  rd(REG_COUNT_LO, data);
  rd(REG_COUNT_HI, data);
  rd(REG_IRQ_STATUS, data);
  wr(REG_IRQ_ENABLE, 32'(1 << IRQ_MEAS));
  fe_cycles(4);
  check(vif.irq === 1'b1, "irq low with IRQ_STATUS.MEAS set and enabled");
  wr(REG_IRQ_STATUS, 32'(1 << IRQ_MEAS));
  fe_cycles(4);
  check(vif.irq === 1'b0, "irq high after IRQ_STATUS.MEAS was cleared");
  read_globals();
endtask

// one channel from a hit to bit sync and bits checked against the signal's own bits
task test_one_channel();
  bit taken;
  longint hit_count;
  longint lock_count;
  longint sync_count;
  int popped;
  int want_bits;
  longint limit;
  logic [31:0] data;
  want_bits = 8;
  void'($value$plusargs("bits=%d", want_bits));
  power_on();
  wr(REG_IRQ_ENABLE, IRQ_ALL);
  fast_loops();
  tb_trk_bind_satellite(0, 0);
  truth_enabled = 1'b1;
  fe_cycles(rnd_range(2000, 30000));
  hit_on(0, satellite_prn[0], rnd_range(1000, 200000), taken);
  check(taken, "hit not taken");
  hit_count = fe_count;
  fe_cycles(1200);
  ch_read(0, CH_SOURCE, data);
  check(data[31:24] == 8'(satellite_prn[0]), $sformatf("CH_SOURCE 0x%08h after a hit on PRN %0d", data,
        satellite_prn[0]));
  wait_state(0, STATE_TRACK, 800, "lock", lock_count);
  wait_status_bit(0, CH_BIT_SYNC, 1500, "bit sync", sync_count);
  $display("tb_trk: hit at count %0d, track read at %0d, bit sync read at %0d", hit_count, lock_count,
           sync_count);
  limit = fe_count + longint'(want_bits + 4) * 20 * MS;
  while (tb_trk_truth_bits(0) < want_bits && fe_count < limit) begin
    fe_cycles(5 * MS);
    pop_bits(32, popped);
    read_all_channel(0);
  end
  wr(REG_CTRL, 32'h1);
  read_all_channel(0);
  check(tb_trk_truth_bits(0) >= want_bits, $sformatf(
        "%0d bits checked against the signal, %0d wanted", tb_trk_truth_bits(0), want_bits));
  check(lock_events == 1 && sync_events == 1, $sformatf(
        "%0d lock and %0d sync events on one channel", lock_events, sync_events));
  wr(REG_CH_CMD, cmd_stop(0));
  fe_cycles(UPDATE_LAG + 50);
  rd(REG_STATUS, data);
  check(data[0] == 1'b0, $sformatf("STATUS 0x%08h after the stop", data));
  read_all_channel(0);
  pop_bits(32, popped);
  rd(REG_IRQ_STATUS, data);
endtask

// twelve software starts with one start sample and equal steps, so every epoch falls in one cycle;
// with fill, the channels run to bit sync and the bit FIFO overflows
task test_twelve_channels(bit fill);
  longint start_sample;
  int code_frac;
  int carrier;
  longint reached;
  logic [31:0] data;
  int popped;
  longint limit;
  power_on();
  wr(REG_IRQ_ENABLE, IRQ_ALL);
  fast_loops();
  wr(REG_FIFO_CFG, 32'd24);
  start_sample = tb_trk_start_truth(0, fe_count + START_MARGIN + 4000, code_frac, carrier, if_step);
  for (int c = 0; c < CHANNELS; c++) begin
    sw_start_values(c, tb_trk_g2(satellite_prn[c]), start_sample, code_frac, carrier);
    if (fill) tb_trk_bind_satellite(c, c);
  end
  truth_enabled = fill;
  rd(REG_STATUS, data);
  check(data[11:0] == 12'hFFF, $sformatf("STATUS 0x%08h after twelve starts", data));
  wait_count(start_sample + 3 * MS);
  for (int c = 1; c < CHANNELS; c++)
    check(first_dump_count[c] == first_dump_count[0] && first_dump_count[c] > 0, $sformatf(
          "first dump of channel %0d at count %0d, channel 0 at %0d", c, first_dump_count[c],
          first_dump_count[0]));
  check(max_requests == CHANNELS, $sformatf("at most %0d requests waited at once", max_requests));
  wait_count(start_sample + 30 * MS);
  for (int c = 0; c < CHANNELS; c++) begin
    check(dumps_by_channel[c] >= 29, $sformatf("channel %0d: %0d dumps in 30 ms", c, dumps_by_channel[c]));
    read_all_channel(c);
  end
  wr(REG_CTRL, 32'h1);
  for (int c = 0; c < CHANNELS; c++) read_all_channel(c);

  if (fill) begin
    for (int c = 0; c < CHANNELS; c++) wait_status_bit(c, CH_BIT_SYNC, 1500, "bit sync", reached);
    limit = fe_count + 200 * MS;
    forever begin
      rd(REG_FIFO_DROPS, data);
      if (data != 0 || fe_count > limit) break;
      fe_cycles(5 * MS);
    end
    check(data != 0, "no bit entry dropped in 200 ms without a pop");
    rd(REG_FLAGS, data);
    check(data[FLAG_FIFO_FULL], $sformatf("FLAGS 0x%02h after drops", data));
    rd(REG_IRQ_STATUS, data);
    check(data[IRQ_FIFO_FULL] && data[IRQ_FIFO_LEVEL], $sformatf("IRQ_STATUS 0x%03h after drops", data));
    rd(REG_STATUS, data);
    check(data[STATUS_FIFO_LEVEL_LSB+:STATUS_FIFO_LEVEL_W] == BIT_FIFO_DEPTH, $sformatf(
          "STATUS 0x%08h with the FIFO full", data));
    pop_bits(40, popped);
    wr(REG_BIT_POP, rnd());
    rd(REG_FLAGS, data);
    wr(REG_FLAGS, FLAGS_ALL);
    wr(REG_FIFO_DROPS, rnd());
    rd(REG_FIFO_DROPS, data);
    wr(REG_IRQ_STATUS, IRQ_ALL);
    fe_cycles(40 * MS);
    pop_bits(40, popped);
    check(tb_trk_stat(STAT_BITS_DROPPED) > 0, "the model dropped no bit entry");
    begin
      longint total;
      total = 0;
      for (int c = 0; c < CHANNELS; c++) begin
        total += tb_trk_truth_bits(c);
        check(tb_trk_truth_bits(c) >= 1, $sformatf("channel %0d: no bit checked against the signal", c));
      end
      check(total >= 2 * CHANNELS, $sformatf("%0d bits checked against the signal on twelve channels", total));
    end
  end
  for (int c = 0; c < CHANNELS; c++) wr(REG_CH_CMD, cmd_stop(c));
  fe_cycles(UPDATE_LAG + 50);
  rd(REG_STATUS, data);
  check(data[11:0] == 0, $sformatf("STATUS 0x%08h after twelve stops", data));
  for (int c = 0; c < CHANNELS; c++) read_all_channel(c);
endtask

// every reason to drop a hit or refuse a start, and the counters' saturation
task test_hit_drops();
  bit taken;
  logic [31:0] data;
  int bad[8] = '{0, 33, 100, 119, 159, 192, 203, 255};
  longint start_sample;
  power_on();
  wr(REG_IRQ_ENABLE, IRQ_ALL);
  fe_cycles(60000);

  // every PRN value through the table: the 81 of GPS, SBAS and QZSS are dropped as ahead, the rest as unknown
  for (int prn = 0; prn < 256; prn++) begin
    offer_hit(prn, 0, 0, fe_count + 50000, taken);
    check(taken, "hit not taken");
  end
  rd(REG_DROP_COUNTS, data);
  check(data[15:8] == 8'd175 && data[23:16] == 8'd81, $sformatf("DROP_COUNTS 0x%08h after every PRN value", data));
  wr(REG_DROP_COUNTS, 32'd0);

  foreach (bad[i]) begin
    offer_hit(bad[i], rnd_range(0, 16367), rnd_range(-20, 20), fe_count - 1000, taken);
    check(taken, "hit not taken");
  end
  offer_hit(satellite_prn[0], 100, 0, fe_count + 50000, taken);
  wr(REG_HIT_AGE, 32'd20000);
  offer_hit(satellite_prn[0], 100, 0, fe_count - 30000, taken);
  rd(REG_FLAGS, data);
  check(data[FLAG_BAD_PRN] && data[FLAG_AHEAD] && data[FLAG_TOO_OLD], $sformatf(
        "FLAGS 0x%02h after bad, ahead and old hits", data));
  rd(REG_DROP_COUNTS, data);
  rd(REG_IRQ_STATUS, data);
  check(data[IRQ_HIT_DROP], $sformatf("IRQ_STATUS 0x%03h after dropped hits", data));
  wr(REG_HIT_AGE, HIT_AGE_RESET);

  // every channel armed far ahead, so no channel is idle
  start_sample = fe_count + 64'd1_000_000_000;
  for (int c = 0; c < CHANNELS; c++) sw_start_values(c, tb_trk_g2(c + 1), start_sample, 0, IF_STEP_RESET);
  hit_on(0, satellite_prn[0], 5000, taken);
  sw_start_values(3, tb_trk_g2(4), start_sample, 0, IF_STEP_RESET);
  rd(REG_FLAGS, data);
  check(data[FLAG_NO_CHANNEL] && data[FLAG_START_BUSY], $sformatf("FLAGS 0x%02h with every channel armed", data));

  // a start that is both busy and late
  wr(REG_FLAGS, FLAGS_ALL);
  sw_start_values(4, tb_trk_g2(5), fe_count + 100, 0, IF_STEP_RESET);
  rd(REG_FLAGS, data);
  check(data[FLAG_START_BUSY], $sformatf("FLAGS 0x%02h after a busy and late start", data));
  wr(REG_FLAGS, FLAGS_ALL);
  wr(REG_CH_CMD, cmd_stop(0));
  wr(REG_CH_CMD, cmd_stop(0) | cmd_start(0));
  fe_cycles(UPDATE_LAG + 20);
  sw_start_values(0, tb_trk_g2(1), fe_count + 100, 0, IF_STEP_RESET);
  rd(REG_FLAGS, data);
  check(data[FLAG_START_LATE], $sformatf("FLAGS 0x%02h after a late start", data));
  rd(REG_IRQ_STATUS, data);
  check(data[IRQ_START_ERROR], $sformatf("IRQ_STATUS 0x%03h after refused starts", data));
  for (int c = 0; c < CHANNELS; c++) read_all_channel(c);

  // W1C of each flag alone, then the counters up to saturation and cleared by a write
  for (int f = 0; f < 8; f++) begin
    wr(REG_FLAGS, 32'(1 << f));
    rd(REG_FLAGS, data);
  end
  for (int i = 0; i < 260; i++) offer_hit(bad[i%8], 0, 0, fe_count - 10, taken);
  rd(REG_DROP_COUNTS, data);
  check(data[15:8] == 8'd255, $sformatf("DROP_COUNTS 0x%08h after 260 bad hits", data));
  wr(REG_DROP_COUNTS, rnd());
  rd(REG_DROP_COUNTS, data);
  wr(REG_IRQ_STATUS, IRQ_ALL);
  rd(REG_IRQ_STATUS, data);
  for (int c = 0; c < CHANNELS; c++) wr(REG_CH_CMD, cmd_stop(c));
  fe_cycles(UPDATE_LAG + 20);
  rd(REG_STATUS, data);
endtask

// channel 5 stopped while its dump waits behind channels 0 to 4, then reused by a hit on
// another PRN 2 kHz away, which must lock
task test_tr01_reuse();
  longint start_sample;
  int code_frac;
  int carrier;
  longint stop_count;
  longint reached;
  logic [31:0] data;
  bit taken;
  power_on();
  wr(REG_IRQ_ENABLE, IRQ_ALL);
  fast_loops();
  start_sample = tb_trk_start_truth(0, fe_count + START_MARGIN + 3000, code_frac, carrier, if_step);
  for (int c = 0; c < 6; c++) sw_start_values(c, tb_trk_g2(satellite_prn[c]), start_sample, code_frac, carrier);
  wait_count(start_sample + MS - 200);
  while (!dump_waiting[5] && fe_count < start_sample + MS + 100) @(negedge vif.fe_clk);
  check(dump_waiting[5], "channel 5 never requested a dump");
  wr(REG_CH_CMD, cmd_stop(5));
  stop_count = last_cmd_count;
  check(last_take_count[5] < last_dump_count[5] || last_take_count[5] > stop_count, $sformatf(
        "the engine took the dump of channel 5 at count %0d, before the stop at %0d", last_take_count[5],
        stop_count));
  ch_read(5, CH_STATUS, data);
  check(data[CH_STOPPING], $sformatf("CH_STATUS 0x%08h of channel 5 after its stop", data));
  wait_count(stop_count + UPDATE_LAG + 10);
  ch_read(5, CH_END_LO, data);
  hit_on(6, satellite_prn[6], rnd_range(1000, 50000), taken);
  fe_cycles(1200);
  ch_read(5, CH_SOURCE, data);
  check(data[31:24] == 8'(satellite_prn[6]), $sformatf("CH_SOURCE 0x%08h of channel 5 after the hit", data));
  wait_state(5, STATE_TRACK, 800, "lock of the reused channel", reached);
  for (int c = 0; c < 6; c++) read_all_channel(c);
  for (int c = 0; c < 6; c++) wr(REG_CH_CMD, cmd_stop(c));
  fe_cycles(UPDATE_LAG + 20);
  rd(REG_STATUS, data);
endtask

// measurement requests between a dump's epoch and its commit, in pull-in and in track
task test_tr02_tick();
  longint start_sample;
  longint dump_count;
  longint reached;
  logic [31:0] data;
  int offsets[6] = '{0, 300, 1500, 2800, 3900, 4080};
  power_on();
  wr(REG_IRQ_ENABLE, IRQ_ALL);
  wr(REG_MEAS_PERIOD, 32'd0);
  fast_loops();
  sw_start(0, 0, satellite_prn[0], START_MARGIN + 2000, start_sample);
  for (int round = 0; round < 2; round++) begin
    foreach (offsets[i]) begin
      dump_count = last_dump_count[0];
      while (last_dump_count[0] == dump_count) @(negedge vif.fe_clk);
      dump_count = last_dump_count[0];
      wait_count(dump_count + offsets[i]);
      wr(REG_CTRL, 32'h1);
      rd(REG_MEAS_COUNT_LO, data);
      check(longint'(data) > dump_count - 1 && longint'(data) < dump_count - 8 + UPDATE_LAG || offsets[i] >= 3900,
            $sformatf("tick at count %0d, dump requested at %0d", data, dump_count));
      read_all_channel(0);
      rd(REG_MEAS_TICK, data);
    end
    if (round == 0) wait_state(0, STATE_TRACK, 800, "lock", reached);
  end
endtask

// a front-end reset alone in the middle of tracking, and an access right after it
task test_reset_fe();
  longint start_sample;
  longint reached;
  logic [31:0] data;
  power_on();
  wr(REG_IRQ_ENABLE, IRQ_ALL);
  fast_loops();
  sw_start(0, 0, satellite_prn[0], START_MARGIN + 2000, start_sample);
  wait_state(0, STATE_TRACK, 800, "lock", reached);
  fe_cycles(rnd_range(100, 20000));
  fork
    fe_reset(rnd_range(2, 6));
    begin
      fe_cycles(1);
      rd(REG_STATUS, data);
    end
  join
  apb_lenient = 1'b1;
  rd(REG_ID, data);
  check(last_error ? data == 0 : data == ID_VALUE, $sformatf(
        "ID 0x%08h with PSLVERR %0b in the first cycle after the front-end reset", data, last_error));
  wait_count(10);
  read_globals();
  for (int i = 0; i < RW_REGS; i++) begin
    rd(RW_ADDRESS[i], data);
    check(data === RW_RESET[i], $sformatf("0x%03h reads 0x%08h after the front-end reset",
          RW_ADDRESS[i], data));
  end
  read_all_channel(0);
  wr(REG_IRQ_ENABLE, IRQ_ALL);
  fast_loops();
  clear_channel_figures();
  sw_start(0, 0, satellite_prn[0], START_MARGIN + 2000, start_sample);
  wait_state(0, STATE_TRACK, 800, "lock after the front-end reset", reached);
  read_all_channel(0);
endtask

// a bus reset alone in the middle of tracking with a write and a hit in flight; the channel
// keeps tracking and the access right after the release is served
task test_reset_bus();
  longint start_sample;
  longint reached;
  int state;
  logic [31:0] data;
  bit taken;
  power_on();
  wr(REG_IRQ_ENABLE, IRQ_ALL);
  fast_loops();
  sw_start(0, 0, satellite_prn[0], START_MARGIN + 2000, start_sample);
  wait_state(0, STATE_TRACK, 800, "lock", reached);
  for (int round = 0; round < 4; round++) begin
    fork
      wr(REG_IRQ_ENABLE, 32'(rnd()) & IRQ_ALL);
      begin
        clocks(rnd_range(1, 12));
        bus_reset(rnd_range(2, 8));
      end
    join
    rd(REG_IRQ_ENABLE, data);
    check(!last_error, "PSLVERR on the first access after a bus reset");
    fork
      hit_on(0, satellite_prn[0], 1000, taken);
      begin
        clocks(rnd_range(1, 20));
        bus_reset(rnd_range(2, 8));
      end
    join
    rd(REG_DROP_COUNTS, data);
    fe_cycles(rnd_range(1000, 5 * MS));
    read_all_channel(0);
  end
  ch_state(0, state);
  check(state == STATE_TRACK, "the channel left track over bus resets");
  fe_cycles(30 * MS);
  read_all_channel(0);
  read_globals();
endtask

// APB and the hit port during a front-end reset, with fe_clk running and stopped
task test_tr05();
  logic [31:0] data;
  longint start_sample;
  bit taken;
  bit hit_done;
  int code_phase;
  int doppler;
  longint hit_start;
  power_on();
  wr(REG_IRQ_ENABLE, IRQ_ALL);
  sw_start(0, 0, satellite_prn[0], START_MARGIN + 2000, start_sample);
  wait_count(start_sample + 5 * MS);
  hit_start = fe_count - 1000;
  tb_trk_hit_truth(0, hit_start, code_phase, doppler);
  @(posedge vif.fe_clk);
  #(rnd_range(3000, FE_PERIOD - 3000));
  vif.fe_rst_n = 1'b0;
  fe_resets++;
  clocks(6);
  hit_done = 1'b0;
  fork
    begin
      offer_hit(satellite_prn[0], code_phase, doppler, hit_start, taken);
      hit_done = 1'b1;
    end
    begin
      for (int stopped = 0; stopped < 2; stopped++) begin
        if (stopped) begin
          @(negedge vif.fe_clk);
          vif.fe_run = 1'b0;
        end
        for (int i = 0; i < 6; i++) begin
          if (i % 2) wr(REG_IF_STEP, rnd());
          else rd(i == 0 ? REG_ID : channel_reg(0, CH_STATUS), data);
          check(last_error && last_waits == 0 && (i % 2 || data == 0), $sformatf(
                "access %0d in a front-end reset: PSLVERR %0b after %0d wait states, data 0x%08h", i,
                last_error, last_waits, data));
        end
        clocks(200);
        check(!hit_done, "hit taken in a front-end reset");
      end
      vif.fe_run = 1'b1;
      fe_cycles(3);
      #(rnd_range(3000, FE_PERIOD - 3000));
      vif.fe_rst_n = 1'b1;
      fe_releases++;
    end
  join
  wait_count(10);
  rd(REG_DROP_COUNTS, data);
  read_globals();
  read_all_channel(0);
endtask

// loss of lock when the signal is switched off
task test_loss();
  longint start_sample;
  longint reached;
  longint off_count;
  logic [31:0] data;
  logic [31:0] end_low;
  power_on();
  wr(REG_IRQ_ENABLE, IRQ_ALL);
  fast_loops(8, 20);
  sw_start(0, 0, satellite_prn[0], START_MARGIN + 2000, start_sample);
  wait_state(0, STATE_TRACK, 800, "lock", reached);
  wr(REG_IRQ_STATUS, IRQ_ALL);
  wr(REG_IRQ_ENABLE, 32'(1 << IRQ_LOSS));
  fe_cycles(20 * MS);
  off_count = tb_trk_satellite_off(0, stream_base + fe_count + 2 * BLOCK) - stream_base;
  while (loss_events == 0 && fe_count < off_count + 400 * MS) fe_cycles(MS);
  check(loss_events == 1, $sformatf("%0d loss events", loss_events));
  check(last_loss_count[0] >= off_count && last_loss_count[0] - off_count <= 200 * MS, $sformatf(
        "loss at count %0d, the signal went off at %0d", last_loss_count[0], off_count));
  fe_cycles(4);
  check(vif.irq === 1'b1, "irq low after the loss");
  ch_read(0, CH_END_LO, end_low);
  check(end_low == last_loss_count[0][31:0], $sformatf("CH_END_LO 0x%08h, loss at count %0d", end_low,
        last_loss_count[0]));
  rd(REG_STATUS, data);
  check(data[0] == 1'b0, $sformatf("STATUS 0x%08h after the loss", data));
  read_all_channel(0);
  rd(REG_IRQ_STATUS, data);
  check(data[IRQ_LOSS], $sformatf("IRQ_STATUS 0x%03h after the loss", data));
  wr(REG_IRQ_STATUS, 32'(1 << IRQ_LOSS));
  fe_cycles(4);
  check(vif.irq === 1'b0, "irq high after IRQ_STATUS.LOSS was cleared");
endtask
