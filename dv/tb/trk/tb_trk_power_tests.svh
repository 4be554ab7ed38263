// clock edges of idle channels, the engine's enable against its cycles with a request or a
// result, and the state RAM with nothing running; then with POWER_FORCE, which every count
// must show
function automatic bit power_monitors_bound();
  return tb_trk_power_pkg::power_monitors == 1 && tb_trk_power_pkg::engine_monitors == 1 &&
      tb_trk_power_pkg::handoff_monitors == 1;
endfunction

task power_window(input longint length);
  tb_trk_power_pkg::clear_window();
  tb_trk_power_pkg::window = 1'b1;
  fe_cycles(length);
  tb_trk_power_pkg::window = 1'b0;
endtask

function automatic void power_report(string what);
  real ratio;
  ratio = tb_trk_power_pkg::engine_valid == 0 ? 0.0 :
      100.0 * real'(tb_trk_power_pkg::engine_enabled) / real'(tb_trk_power_pkg::engine_valid);
  $display("tb_trk: power %s: %0d cycles, idle channels %0d clock edges in %0d channel cycles (%0d in the first idle cycle), engine enable %0d cycles, data %0d cycles, %.2f%% (%0d enabled cycles without data), state RAM awake %0d of %0d cycles with nothing busy (%0d in the first such cycle)",
           what, tb_trk_power_pkg::cycles, tb_trk_power_pkg::idle_channel_edges,
           tb_trk_power_pkg::idle_channel_cycles, tb_trk_power_pkg::idle_entry_edges,
           tb_trk_power_pkg::engine_enabled, tb_trk_power_pkg::engine_valid, ratio,
           tb_trk_power_pkg::engine_enabled_idle, tb_trk_power_pkg::quiet_awake, tb_trk_power_pkg::quiet_cycles,
           tb_trk_power_pkg::quiet_entry_awake);
endfunction

function automatic void power_check_quiet(string what);
  check(tb_trk_power_pkg::idle_channel_edges == 0 && tb_trk_power_pkg::engine_enabled == 0 &&
          tb_trk_power_pkg::quiet_awake == 0 && tb_trk_power_pkg::quiet_cycles == tb_trk_power_pkg::cycles,
        $sformatf("%s: %0d idle channel clock edges, %0d engine clock edges, RAM awake %0d of %0d quiet cycles in %0d",
                  what, tb_trk_power_pkg::idle_channel_edges, tb_trk_power_pkg::engine_enabled,
                  tb_trk_power_pkg::quiet_awake, tb_trk_power_pkg::quiet_cycles, tb_trk_power_pkg::cycles));
endfunction

localparam int ENGINE_PERCENT = 105;
localparam longint IDLE_WINDOW = 10000;

task test_power();
  longint start_sample;
  longint limit;
  bit taken;
  logic [31:0] data;
  if (!power_monitors_bound()) begin
    fail($sformatf("power monitors bound: %0d power, %0d engine, %0d handoff", tb_trk_power_pkg::power_monitors,
                   tb_trk_power_pkg::engine_monitors, tb_trk_power_pkg::handoff_monitors));
    return;
  end
  power_on();
  wr(REG_IRQ_ENABLE, IRQ_ALL);
  fast_loops(8, 20);
  fe_cycles(20);
  power_window(IDLE_WINDOW);
  power_report("idle after the reset");
  power_check_quiet("idle after the reset");

  // two software starts and a hit, stops in turn, then two starts that must be lost when a pull-in
  // of 20 ms runs out before 30 ms of lock
  tb_trk_power_pkg::clear_window();
  tb_trk_power_pkg::window = 1'b1;
  sw_start(0, 0, satellite_prn[0], START_MARGIN + 2000, start_sample);
  sw_start(1, 1, satellite_prn[1], START_MARGIN + 6000, start_sample);
  hit_on(2, satellite_prn[2], rnd_range(1000, 100000), taken);
  check(taken, "hit not taken");
  fe_cycles(START_MARGIN + 20 * MS);
  wr(REG_CH_CMD, cmd_stop(1));
  fe_cycles(10 * MS);
  wr(REG_CH_CMD, cmd_stop(0));
  fe_cycles(5 * MS);
  wr(REG_CH_CMD, cmd_stop(2));
  fe_cycles(UPDATE_LAG + 200);
  wr(REG_LOCK_TIME, lock_time(30, 100));
  wr(REG_PULL_IN_CFG, pull_in_cfg(20, 2));
  check(!last_error, "PULL_IN_CFG refused with every channel idle");
  sw_start(0, 0, satellite_prn[0], START_MARGIN + 2000, start_sample);
  sw_start_values(1, tb_trk_g2(30), fe_count + START_MARGIN + 3000, rnd(), if_step);
  limit = fe_count + START_MARGIN + 60 * MS;
  while (loss_events < 2 && fe_count < limit) fe_cycles(MS);
  fe_cycles(200);
  tb_trk_power_pkg::window = 1'b0;
  power_report("with traffic");
  check(loss_events == 2 && dump_events > 0, $sformatf("%0d losses and %0d dumps in the traffic window", loss_events,
        dump_events));
  check(tb_trk_power_pkg::idle_channel_edges == 0, $sformatf(
        "%0d clock edges of idle channels with traffic", tb_trk_power_pkg::idle_channel_edges));
  check(tb_trk_power_pkg::engine_valid > 0 &&
          tb_trk_power_pkg::engine_enabled * 100 <= tb_trk_power_pkg::engine_valid * ENGINE_PERCENT, $sformatf(
        "engine enable %0d cycles, %0d cycles with a request or result, limit %0d%%",
        tb_trk_power_pkg::engine_enabled, tb_trk_power_pkg::engine_valid, ENGINE_PERCENT));
  check(tb_trk_power_pkg::quiet_cycles > 0 && tb_trk_power_pkg::quiet_awake == 0, $sformatf(
        "state RAM awake %0d of %0d cycles with no channel busy and the engine idle",
        tb_trk_power_pkg::quiet_awake, tb_trk_power_pkg::quiet_cycles));
  rd(REG_STATUS, data);
  check(data[11:0] == 0, $sformatf("STATUS 0x%08h after the stops", data));

  power_window(IDLE_WINDOW);
  power_report("idle after the traffic");
  power_check_quiet("idle after the traffic");

  // every gate held open: the same counts must see it
  wr(REG_POWER_FORCE, 32'h3FFF);
  fe_cycles(4);
  tb_trk_power_pkg::forced = 1'b1;
  power_window(2000);
  tb_trk_power_pkg::forced = 1'b0;
  power_report("with POWER_FORCE");
  check(tb_trk_power_pkg::idle_channel_edges == tb_trk_power_pkg::idle_channel_cycles &&
          tb_trk_power_pkg::engine_enabled == tb_trk_power_pkg::cycles &&
          tb_trk_power_pkg::quiet_awake == tb_trk_power_pkg::quiet_cycles && tb_trk_power_pkg::cycles > 0,
        "POWER_FORCE did not show in every count");
  wr(REG_POWER_FORCE, 32'h0);
  fe_cycles(20);
  power_window(IDLE_WINDOW);
  power_report("idle after POWER_FORCE");
  power_check_quiet("idle after POWER_FORCE");
  read_globals();
  $display("tb_trk: power: ch_idle against the model's idle channels in %0d cycles, %0d differ",
           tb_trk_power_pkg::idle_compared, tb_trk_power_pkg::idle_mismatches);
  check(tb_trk_power_pkg::idle_compared > 0 && tb_trk_power_pkg::idle_mismatches == 0, $sformatf(
        "the handoff's idle channels differ from the model's in %0d of %0d cycles", tb_trk_power_pkg::idle_mismatches,
        tb_trk_power_pkg::idle_compared));
endtask
