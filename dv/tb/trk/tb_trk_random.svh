// random traffic against the model: hits, software starts, stops, pops, register accesses and
// resets of both domains
int random_hits = 0;
int random_starts = 0;
int random_stops = 0;
int random_pops = 0;
int random_reads = 0;
int random_writes = 0;
int random_loop_writes = 0;
int random_loop_refused = 0;
int random_fe_resets = 0;
int random_bus_resets = 0;
bit hit_busy = 1'b0;
longint last_hit_cycle = 0;

task random_hit();
  bit taken;
  int satellite;
  int code_phase;
  int doppler;
  int prn;
  longint start_count;
  int kind;
  hit_busy = 1'b1;
  satellite = rnd_range(0, satellite_prn.size() - 1);
  prn = satellite_prn[satellite];
  start_count = fe_count - rnd_range(0, 400000);
  if (start_count < 0) start_count = 0;
  tb_trk_hit_truth(satellite, start_count, code_phase, doppler);
  kind = rnd_range(0, 19);
  if (kind == 0) prn = rnd_range(0, 255);
  if (kind == 1) start_count = fe_count + rnd_range(1, 100000);
  if (kind == 2) start_count = fe_count - rnd_range(0, 20_000_000);
  if (kind == 3) doppler += rnd_range(-2, 2);
  if (start_count < 0) start_count = 0;
  offer_hit(prn, code_phase, doppler, start_count, taken);
  random_hits++;
  last_hit_cycle = vif.fe_cycles;
  hit_busy = 1'b0;
endtask

task random_start();
  int channel;
  int satellite;
  int code_frac;
  int carrier;
  longint start_sample;
  logic [31:0] value;
  rd(REG_IF_STEP, value);
  if (!last_error) if_step = value;
  channel = rnd_range(0, 15) % CHANNELS;
  satellite = rnd_range(0, satellite_prn.size() - 1);
  start_sample = tb_trk_start_truth(satellite, fe_count + START_MARGIN + rnd_range(-3000, 40000), code_frac,
                                    carrier, if_step);
  case (rnd_range(0, 7))
    0: start_sample = fe_count + rnd_range(-100, START_MARGIN);
    1: carrier = carrier + rnd_range(-200000, 200000);
    2: code_frac = rnd();
    default: ;
  endcase
  if (start_sample < 0) start_sample = 0;
  sw_start_values(channel, rnd_range(0, 9) == 0 ? rnd_range(0, 1023) : tb_trk_g2(satellite_prn[satellite]),
                  start_sample, code_frac, carrier);
  random_starts++;
endtask

task random_write();
  logic [31:0] value;
  case (rnd_range(0, 13))
    0: wr(REG_IRQ_ENABLE, rnd());
    1: wr(REG_IRQ_STATUS, rnd());
    2: wr(REG_FLAGS, rnd());
    3: wr(REG_DROP_COUNTS, rnd());
    4: wr(REG_FIFO_DROPS, rnd());
    5: wr(REG_FIFO_CFG, rnd_range(0, 40));
    6: wr(REG_POWER_FORCE, rnd_range(0, 3) == 0 ? rnd() : 0);
    7: wr(REG_HIT_AGE, rnd_range(0, 3) == 0 ? rnd_range(0, 1000000) : HIT_AGE_RESET);
    8: wr(REG_MEAS_PERIOD, rnd_range(0, 4) == 0 ? 0 : rnd_range(1, 200000));
    9: wr(REG_CTRL, rnd());
    10: wr(REG_CH_CMD, rnd() & 32'h0000_0F0F | 32'h200);
    11: wr(REG_START_CODE, rnd());
    12: wr(12'(rnd_range(0, 1023) * 4), rnd(), rnd_range(0, 3) == 0 ? 4'(rnd()) : 4'hF);
    default: begin
      value = rnd();
      wr(REG_IF_STEP, value, 4'(rnd_range(0, 14)));
    end
  endcase
  random_writes++;
endtask

// loop registers, refused while a channel is busy
task random_loop_write();
  case (rnd_range(0, 7))
    0: begin
      wr(REG_IF_STEP, IF_STEP_RESET + rnd_range(-3000, 3000));
    end
    1: wr(REG_LOCK_CFG, lock_cfg(rnd_range(64, 200), rnd_range(0, 100), rnd_range(0, 15)));
    2: wr(REG_LOCK_TIME, lock_time(rnd_range(0, 60), rnd_range(0, 120)));
    3: wr(REG_PULL_IN_CFG, pull_in_cfg(rnd_range(0, 400), rnd_range(0, 8)));
    4: wr(REG_CN0_CFG, {16'(rnd_range(-3000, 3000)), 12'd0, 4'(rnd_range(0, 15))});
    5: wr(REG_PLL_PULL_IN, rnd());
    6: wr(REG_DLL_GAIN, rnd());
    default: wr(REG_FLL_GAIN, rnd());
  endcase
  random_loop_writes++;
  if (last_error) random_loop_refused++;
endtask

task test_random();
  longint target;
  longint first;
  int kcycles;
  int action;
  int popped;
  logic [31:0] data;
  kcycles = 1000;
  void'($value$plusargs("random_kcycles=%d", kcycles));
  target = longint'(kcycles) * 1000;
  vif.test_en = rnd_range(0, 7) == 0;
  power_on();
  first = vif.fe_cycles;
  wr(REG_IRQ_ENABLE, rnd());
  fast_loops(rnd_range(2, 20), rnd_range(10, 60), rnd_range(1, 4), rnd_range(1, 5));
  while (vif.fe_cycles - first < target) begin
    action = rnd_range(0, 99);
    if (action < 3) vif.clk_period = rnd_range(0, 2) == 0 ? rnd_range(2777, 40000) : 2777;
    if (action < 16) begin
      // the flag is set here because the forked process starts only when this one waits
      if (!hit_busy) begin
        hit_busy = 1'b1;
        fork
          random_hit();
        join_none
      end
    end else if (action < 28) random_start();
    else if (action < 35) begin
      wr(REG_CH_CMD, cmd_stop(rnd_range(0, CHANNELS - 1)));
      random_stops++;
    end else if (action < 47) begin
      pop_bits(rnd_range(1, 40), popped);
      random_pops++;
    end else if (action < 70) begin
      if (rnd_range(0, 1)) rd(channel_reg(rnd_range(0, CHANNELS - 1), 12'(4 * rnd_range(0, 15))), data);
      else rd(12'(4 * rnd_range(0, 40)), data);
      random_reads++;
    end else if (action < 82) random_write();
    else if (action < 86) random_loop_write();
    else if (action == 86 && rnd_range(0, 1) == 0) begin
      fe_reset(rnd_range(2, 6));
      random_fe_resets++;
      wait_count(2);
      if_step = IF_STEP_RESET;
    end else if (action == 87) begin
      fork
        if (rnd_range(0, 1)) wr(REG_IRQ_ENABLE, rnd());
        else rd(REG_STATUS, data);
        begin
          clocks(rnd_range(1, 10));
          bus_reset(rnd_range(2, 8));
        end
      join
      random_bus_resets++;
    end
    fe_cycles(rnd_range(0, 3) == 0 ? rnd_range(0, 30) : rnd_range(100, 2500));
  end
  wait (!hit_busy);
  vif.clk_period = 2777;
  fe_cycles(UPDATE_LAG * 2);
  for (int c = 0; c < CHANNELS; c++) read_all_channel(c);
  read_globals();
  $display("tb_trk: random traffic of %0d fe_clk cycles: %0d hits, %0d starts, %0d stops, %0d pops, %0d reads, %0d writes, %0d loop writes (%0d refused), %0d front-end and %0d bus resets, %0d dumps, %0d locks, %0d bit entries",
           vif.fe_cycles - first, random_hits, random_starts, random_stops, random_pops, random_reads,
           random_writes, random_loop_writes, random_loop_refused, random_fe_resets, random_bus_resets, dump_events, lock_events,
           bit_events);
  check(random_hits > 0 && random_starts > 0 && random_stops > 0 && random_pops > 0 && random_fe_resets > 0 &&
        random_bus_resets > 0 && dump_events > 0, "random traffic left out hits, starts, stops, pops, a reset or dumps");
endtask
