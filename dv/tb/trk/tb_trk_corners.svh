// one channel's measurement registers between two reads of MEAS_TICK; a tick between them
// overwrote the set while it was read
task read_measurement(input int channel, output bit overwritten);
  logic [31:0] first_tick;
  logic [31:0] last_tick;
  logic [31:0] data;
  rd(REG_MEAS_TICK, first_tick);
  for (int offset = MEAS_STATUS; offset < CHANNEL_STRIDE; offset += 4) ch_read(channel, 12'(offset), data);
  rd(REG_MEAS_TICK, last_tick);
  overwritten = last_tick != first_tick;
  if (overwritten) meas_overwrites++;
endtask

// carrier and code steps of a start from the specification's formulas
function automatic logic [31:0] code_step_of(logic [31:0] carrier, logic [31:0] if_value);
  logic [31:0] difference;
  longint aided;
  difference = carrier - if_value;
  aided = (longint'($signed(difference)) * 43577) >>> 26;
  return 32'h1000_0000 + 32'(aided);
endfunction

// loss in pull-in, a stop that meets a start waiting behind eleven dumps, starts at the last idle
// channel by command and by hit, and measurement sets overwritten while they are read
task test_corners();
  longint start_sample;
  longint late_sample;
  longint limit;
  longint dump_count;
  longint start_count;
  longint stop_count;
  int code_frac;
  int carrier;
  int late_frac;
  int late_carrier;
  bit taken;
  bit overwritten;
  logic [31:0] data;
  power_on();
  wr(REG_IRQ_ENABLE, IRQ_ALL);
  wr(REG_MEAS_PERIOD, 32'd0);

  // a code that the signal lacks, and a pull-in of 20 ms that runs out before 30 ms of lock
  fast_loops(30, 100);
  wr(REG_PULL_IN_CFG, pull_in_cfg(20, 2));
  sw_start_values(0, tb_trk_g2(30), fe_count + START_MARGIN + 1000, rnd(), if_step);
  limit = fe_count + 80 * MS;
  while (loss_events == 0 && fe_count < limit) fe_cycles(MS);
  check(loss_events == 1 && lock_events == 0, $sformatf(
        "%0d loss and %0d lock events on a code that the signal lacks", loss_events, lock_events));
  ch_read(0, CH_STATUS, data);
  check(data[STATE_LSB+:STATE_W] == STATE_IDLE, $sformatf("CH_STATUS 0x%08h after the pull-in ran out", data));
  read_all_channel(0);
  rd(REG_IRQ_STATUS, data);
  check(data[IRQ_LOSS] && !data[IRQ_LOCK], $sformatf("IRQ_STATUS 0x%03h after a loss in pull-in", data));
  wr(REG_IRQ_STATUS, IRQ_ALL);
  wr(REG_PULL_IN_CFG, pull_in_cfg(1500, 2));
  check(!last_error, "PULL_IN_CFG refused with every channel idle");

  // eleven channels with one epoch
  fast_loops();
  clear_channel_figures();
  start_sample = tb_trk_start_truth(0, fe_count + START_MARGIN + 4000, code_frac, carrier, if_step);
  for (int c = 0; c < CHANNELS - 1; c++)
    sw_start_values(c, tb_trk_g2(satellite_prn[c]), start_sample, code_frac, carrier);
  wait_count(start_sample + MS);

  // channel 11 started and stopped at once after an epoch, while its seeding waits for the dumps
  late_sample = tb_trk_start_truth(CHANNELS - 1, fe_count + START_MARGIN + 20000, late_frac, late_carrier,
                                   if_step);
  wr(REG_START_G2, 32'(tb_trk_g2(satellite_prn[CHANNELS-1])));
  wr(REG_START_SAMPLE_LO, late_sample[31:0]);
  wr(REG_START_SAMPLE_HI, late_sample[63:32]);
  wr(REG_START_CODE, 32'(late_frac));
  wr(REG_START_CARRIER, 32'(late_carrier));
  dump_count = last_dump_count[0];
  while (last_dump_count[0] == dump_count) @(negedge vif.fe_clk);
  wr(REG_CH_CMD, cmd_start(CHANNELS - 1));
  start_count = last_cmd_count;
  wr(REG_CH_CMD, cmd_stop(CHANNELS - 1));
  stop_count = last_cmd_count;
  check(start_count > last_dump_count[0] && stop_count - last_dump_count[0] < 12 * 100, $sformatf(
        "start at count %0d and stop at %0d, the eleven dumps were requested at %0d", start_count, stop_count,
        last_dump_count[0]));
  ch_read(CHANNELS - 1, CH_STATUS, data);
  check(data[CH_STOPPING] && data[STATE_LSB+:STATE_W] == STATE_IDLE, $sformatf(
        "CH_STATUS 0x%08h of channel 11 after its stop", data));
  read_all_channel(CHANNELS - 1);
  wait_count(stop_count + UPDATE_LAG + 20);
  rd(REG_STATUS, data);
  check(data[11:0] == 12'h7FF, $sformatf("STATUS 0x%08h after the stop of channel 11", data));
  read_all_channel(CHANNELS - 1);

  // a hit takes the one idle channel, and the next finds none
  hit_on(CHANNELS - 1, satellite_prn[CHANNELS-1], rnd_range(1000, 50000), taken);
  check(taken, "hit not taken");
  fe_cycles(1200);
  ch_read(CHANNELS - 1, CH_SOURCE, data);
  check(data[31:24] == 8'(satellite_prn[CHANNELS-1]), $sformatf(
        "CH_SOURCE 0x%08h of channel 11 after the hit", data));
  hit_on(0, satellite_prn[0], 1000, taken);
  rd(REG_FLAGS, data);
  check(data[FLAG_NO_CHANNEL], $sformatf("FLAGS 0x%02h after a hit with every channel busy", data));

  // ticks every 10 samples overwrite a set while it is read, and none does without ticks
  wr(REG_MEAS_PERIOD, 32'd10);
  for (int c = 0; c < 4; c++) read_measurement(c, overwritten);
  wr(REG_MEAS_PERIOD, 32'd0);
  check(meas_overwrites > 0, "no measurement tick between the reads of MEAS_TICK with a 10-sample period");
  wr(REG_CTRL, 32'h1);
  read_measurement(0, overwritten);
  check(!overwritten, "MEAS_TICK moved between two reads without a tick");

  for (int c = 0; c < CHANNELS; c++) wr(REG_CH_CMD, cmd_stop(c));
  fe_cycles(UPDATE_LAG + 50);
  rd(REG_STATUS, data);
  check(data[11:0] == 0, $sformatf("STATUS 0x%08h after twelve stops", data));
  read_globals();
  $display("tb_trk: corners: start of channel 11 at count %0d, its stop at %0d, %0d measurement sets overwritten",
           start_count, stop_count, meas_overwrites);
endtask

// hits at both ends of the Doppler field and a software start half a turn off the IF, whose
// carrier and code steps wrap
task test_doppler_limits();
  int dopplers[2] = '{-32768, 32767};
  longint hit_start;
  logic [31:0] carrier;
  logic [31:0] data;
  bit taken;
  power_on();
  wr(REG_IRQ_ENABLE, IRQ_ALL);
  fast_loops();
  foreach (dopplers[i]) begin
    hit_start = fe_count - rnd_range(1000, 400000);
    offer_hit(satellite_prn[0], rnd_range(0, 16367), dopplers[i], hit_start < 0 ? 0 : hit_start, taken);
    check(taken, "hit not taken");
    fe_cycles(1200);
    carrier = IF_STEP_RESET + 32'(longint'(65600) * dopplers[i]);
    ch_read(i, CH_CARRIER, data);
    check(data == carrier, $sformatf("CH_CARRIER 0x%08h after a hit with Doppler %0d, expected 0x%08h", data,
          dopplers[i], carrier));
    ch_read(i, CH_CODE, data);
    check(data == code_step_of(carrier, IF_STEP_RESET), $sformatf(
          "CH_CODE 0x%08h after a hit with Doppler %0d, expected 0x%08h", data, dopplers[i],
          code_step_of(carrier, IF_STEP_RESET)));
  end
  carrier = IF_STEP_RESET + 32'h8000_0000;
  sw_start_values(2, tb_trk_g2(satellite_prn[0]), fe_count + START_MARGIN + 500, rnd(), carrier);
  ch_read(2, CH_CODE, data);
  check(data == code_step_of(carrier, IF_STEP_RESET), $sformatf(
        "CH_CODE 0x%08h after a start with the carrier step 0x%08h, expected 0x%08h", data, carrier,
        code_step_of(carrier, IF_STEP_RESET)));

  // every dump and result of the three channels against the model for 12 ms
  fe_cycles(START_MARGIN + 12 * MS);
  check(dumps_by_channel[0] >= 8 && dumps_by_channel[1] >= 8 && dumps_by_channel[2] >= 8, $sformatf(
        "%0d, %0d and %0d dumps in 12 ms", dumps_by_channel[0], dumps_by_channel[1], dumps_by_channel[2]));
  wr(REG_CTRL, 32'h1);
  for (int c = 0; c < 3; c++) read_all_channel(c);
  for (int c = 0; c < 3; c++) wr(REG_CH_CMD, cmd_stop(c));
  fe_cycles(UPDATE_LAG + 50);
  for (int c = 0; c < 3; c++) read_all_channel(c);
  rd(REG_STATUS, data);
  check(data[11:0] == 0, $sformatf("STATUS 0x%08h after the stops", data));
endtask

// a quarter period after a rising edge of fe_clk, at count or later. An access started there meets
// clk at the same phase every time, so its crossing delay repeats.
task fe_phase_at(longint count);
  @(posedge vif.fe_clk);
  #(FE_PERIOD / 4);
  while (fe_count < count) begin
    @(posedge vif.fe_clk);
    #(FE_PERIOD / 4);
  end
endtask

// stop of a channel that acts at count target. The crossing delay is measured just before with a
// stop of an idle channel, which has no effect.
task stop_at(input int channel, input int idle_channel, input longint target, output longint acted);
  longint issue;
  longint delay;
  fe_phase_at(fe_count + 2);
  issue = fe_count;
  wr(REG_CH_CMD, cmd_stop(idle_channel));
  delay = last_cmd_count + 1 - issue;
  check(target - delay > fe_count + 2, $sformatf(
        "stop at count %0d: the crossing takes %0d samples and the count is already %0d", target, delay, fe_count));
  fe_phase_at(target - delay);
  wr(REG_CH_CMD, cmd_stop(channel));
  acted = last_cmd_count + 1;
endtask

// a stop of a channel in track one sample before, at or one sample after the commit sample of its
// next dump (offset -1, 0, 1), then every register of the channel while it stops and once idle
task stop_near_commit(int channel, int offset);
  longint epoch;
  longint last_epoch;
  longint target;
  longint acted;
  int carrier;
  int code;
  int loss;
  logic [31:0] carrier_before;
  logic [31:0] code_before;
  logic [31:0] data;
  logic [31:0] end_high;
  logic [31:0] expected_carrier;
  logic [31:0] expected_code;

  // the dump whose commit the stop meets, and the steps committed before it
  last_epoch = tb_trk_last_dump(channel, carrier, code, loss);
  epoch = last_epoch;
  while (epoch == last_epoch) begin
    @(negedge vif.fe_clk);
    epoch = tb_trk_last_dump(channel, carrier, code, loss);
  end
  check(!loss, $sformatf("channel %0d: the dump of epoch %0d is a loss", channel, epoch));
  target = epoch + UPDATE_LAG + offset;
  ch_read(channel, CH_CARRIER, carrier_before);
  ch_read(channel, CH_CODE, code_before);
  check(32'(carrier) != carrier_before || 32'(code) != code_before, $sformatf(
        "channel %0d: the dump of epoch %0d keeps the steps 0x%08h and 0x%08h, so its commit cannot be told apart",
        channel, epoch, carrier_before, code_before));

  stop_at(channel, CHANNELS - 1, target, acted);
  check(acted == target, $sformatf("channel %0d: stop acted at count %0d, aimed at %0d (epoch %0d + %0d)", channel,
        acted, target, epoch, UPDATE_LAG + offset));
  ch_read(channel, CH_END_LO, data);
  ch_read(channel, CH_END_HI, end_high);
  check({end_high, data} == 64'(target), $sformatf("channel %0d: CH_END %0d after a stop aimed at count %0d",
        channel, {end_high, data}, target));

  // a stop after the commit sample keeps that commit's steps, any earlier one the steps before it
  expected_carrier = offset > 0 ? 32'(carrier) : carrier_before;
  expected_code = offset > 0 ? 32'(code) : code_before;
  ch_read(channel, CH_STATUS, data);
  check(data[CH_STOPPING] && data[STATE_LSB+:STATE_W] == STATE_IDLE, $sformatf(
        "channel %0d: CH_STATUS 0x%08h after the stop", channel, data));
  ch_read(channel, CH_CARRIER, data);
  check(data == expected_carrier, $sformatf(
        "channel %0d: CH_CARRIER 0x%08h while stopping at commit sample %0s, expected 0x%08h (before 0x%08h, dump result 0x%08h)",
        channel, data, offset == 0 ? "+0" : offset > 0 ? "+1" : "-1", expected_carrier, carrier_before, carrier));
  ch_read(channel, CH_CODE, data);
  check(data == expected_code, $sformatf(
        "channel %0d: CH_CODE 0x%08h while stopping at commit sample %0s, expected 0x%08h (before 0x%08h, dump result 0x%08h)",
        channel, data, offset == 0 ? "+0" : offset > 0 ? "+1" : "-1", expected_code, code_before, code));
  read_all_channel(channel);
  rd(REG_STATUS, data);
  check(data[channel], $sformatf("STATUS 0x%08h while channel %0d stops", data, channel));
  $display("tb_trk: stop_commit: channel %0d stopped at count %0d, epoch %0d + %0d, steps 0x%08h 0x%08h before, 0x%08h 0x%08h of the dump",
           channel, acted, epoch, acted - epoch, carrier_before, code_before, carrier, code);

  wait_count(target + UPDATE_LAG + 20);
  read_all_channel(channel);
  rd(REG_STATUS, data);
  check(!data[channel], $sformatf("STATUS 0x%08h after channel %0d stopped", data, channel));
endtask

// a start on a code that the signal lacks, stopped one sample before, at or one sample after the
// commit sample of its loss when the pull-in runs out. A stop at or before it discards the loss, and
// a stop after it finds the channel idle and has no effect.
task stop_near_loss(int channel, int offset);
  longint start_sample;
  longint epoch;
  longint target;
  longint acted;
  longint losses;
  int carrier;
  int code;
  int loss;
  logic [31:0] data;
  logic [31:0] end_high;
  logic [31:0] irq_status;
  wr(REG_IRQ_STATUS, IRQ_ALL);
  losses = loss_events;
  start_sample = fe_count + START_MARGIN + rnd_range(500, 3000);
  sw_start_values(channel, tb_trk_g2(30), start_sample, rnd(), if_step);
  wait_count(start_sample);
  loss = 0;
  while (!loss) begin
    @(negedge vif.fe_clk);
    epoch = tb_trk_last_dump(channel, carrier, code, loss);
    if (epoch < start_sample) loss = 0;
  end
  target = epoch + UPDATE_LAG + offset;
  stop_at(channel, CHANNELS - 1, target, acted);
  check(acted == target, $sformatf("channel %0d: stop acted at count %0d, aimed at %0d (loss epoch %0d + %0d)",
        channel, acted, target, epoch, UPDATE_LAG + offset));
  ch_read(channel, CH_END_LO, data);
  ch_read(channel, CH_END_HI, end_high);
  rd(REG_IRQ_STATUS, irq_status);
  if (offset > 0) begin
    check({end_high, data} == 64'(epoch + UPDATE_LAG) && irq_status[IRQ_LOSS] && loss_events == losses + 1,
          $sformatf("channel %0d: CH_END %0d, IRQ_STATUS 0x%03h, %0d loss events after a stop one sample after the loss at %0d",
                    channel, {end_high, data}, irq_status, loss_events - losses, epoch + UPDATE_LAG));
    ch_read(channel, CH_STATUS, data);
    check(data[STATE_LSB+:STATE_W] == STATE_IDLE && !data[CH_STOPPING], $sformatf(
          "channel %0d: CH_STATUS 0x%08h after a stop of the channel already lost", channel, data));
  end else begin
    check({end_high, data} == 64'(target) && !irq_status[IRQ_LOSS] && loss_events == losses, $sformatf(
          "channel %0d: CH_END %0d, IRQ_STATUS 0x%03h, %0d loss events after a stop aimed at %0d, the loss at %0d",
          channel, {end_high, data}, irq_status, loss_events - losses, target, epoch + UPDATE_LAG));
    ch_read(channel, CH_STATUS, data);
    check(data[CH_STOPPING] && data[STATE_LSB+:STATE_W] == STATE_IDLE, $sformatf(
          "channel %0d: CH_STATUS 0x%08h after a stop that discards its loss", channel, data));
  end
  read_all_channel(channel);
  $display("tb_trk: stop_commit: channel %0d stopped at count %0d, loss epoch %0d + %0d", channel, acted, epoch,
           acted - epoch);
  wait_count(target + UPDATE_LAG + 20);
  read_all_channel(channel);
  rd(REG_STATUS, data);
  check(!data[channel], $sformatf("STATUS 0x%08h after channel %0d stopped", data, channel));
endtask

// three channels on one 52 dB-Hz signal with the reset loop settings, stopped in track at the
// commit sample of a dump and one sample either side. The channel stopped at the commit sample is
// started again and must follow the model from pull-in. Then the same stops meet a loss commit.
task test_stop_commit();
  longint start_sample;
  longint reached;
  int code_frac;
  int carrier;
  int offsets[3] = '{0, -1, 1};
  logic [31:0] data;
  power_on();
  wr(REG_IRQ_ENABLE, IRQ_ALL);
  read_globals();
  start_sample = tb_trk_start_truth(0, fe_count + START_MARGIN + 2000, code_frac, carrier, if_step);
  for (int c = 0; c < 3; c++) sw_start_values(c, tb_trk_g2(satellite_prn[0]), start_sample, code_frac, carrier);
  for (int c = 0; c < 3; c++) wait_state(c, STATE_TRACK, 800, "lock", reached);
  foreach (offsets[i]) begin
    stop_near_commit(i, offsets[i]);
    fe_cycles(rnd_range(2 * MS, 5 * MS));
  end

  start_sample = tb_trk_start_truth(0, fe_count + START_MARGIN + 2000, code_frac, carrier, if_step);
  sw_start_values(0, tb_trk_g2(satellite_prn[0]), start_sample, code_frac, carrier);
  wait_count(start_sample + 2);
  ch_read(0, CH_STATUS, data);
  check(data[STATE_LSB+:STATE_W] == STATE_PULL_IN, $sformatf("CH_STATUS 0x%08h of channel 0 after its new start",
        data));
  for (int i = 0; i < 6; i++) begin
    read_all_channel(0);
    fe_cycles(5 * MS);
  end
  wr(REG_CTRL, 32'h1);
  read_all_channel(0);
  wr(REG_CH_CMD, cmd_stop(0));
  fe_cycles(UPDATE_LAG + 50);
  rd(REG_STATUS, data);
  check(data[11:0] == 0, $sformatf("STATUS 0x%08h after the stops", data));

  // the same three stops at the commit of a loss, after a pull-in of 20 ms
  wr(REG_PULL_IN_CFG, PULL_IN_CFG_RESET & 32'hFFFF_0000 | 32'd20);
  check(!last_error, "PULL_IN_CFG refused with every channel idle");
  foreach (offsets[i]) stop_near_loss(i, offsets[i]);
  read_globals();
endtask
