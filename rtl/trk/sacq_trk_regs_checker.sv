module sacq_trk_regs_checker (
    input wire         fe_clk,
    input wire         fe_rst_n,
    input wire [ 63:0] count,
    input wire         reg_req,
    input wire         reg_write,
    input wire [ 11:0] reg_addr,
    input wire         reg_strb_ok,
    input wire         reg_resp,
    input wire [ 31:0] reg_rdata,
    input wire         reg_slverr,
    input wire [ 11:0] busy,
    input wire [287:0] loop_registers,
    input wire         sw_start,
    input wire [ 11:0] ch_stop,
    input wire         irq,
    input wire [  8:0] irq_status,
    input wire [  8:0] irq_enable,
    input wire [  8:0] irq_set,
    input wire         irq_clear,
    input wire [  7:0] flags,
    input wire [  7:0] flag_set,
    input wire         flags_clear,
    input wire         tick,
    input wire [ 31:0] meas_tick,
    input wire [ 63:0] meas_count,
    input wire [ 31:0] drop_counts,
    input wire [  3:0] drop_event,
    input wire         drops_clear,
    input wire [  7:0] fifo_drops,
    input wire [  3:0] fifo_dropped,
    input wire         fifo_drops_clear,
    input wire [ 31:0] count_hi
);

  localparam logic [11:0] CH_CMD = 12'h064;
  localparam logic [11:0] COUNT_LO = 12'h08C;

  // The disable condition of a property is taken at current values, so a
  // property using $past stays off for one more edge after a reset ends.
  logic rst_n_past;

  always @(posedge fe_clk) begin
    rst_n_past <= fe_rst_n;
  end

  wire reset_off = !fe_rst_n || rst_n_past !== 1'b1;
  wire loop_address = reg_addr inside {12'h014, 12'h018, 12'h01C, 12'h020, 12'h024, 12'h028,
      12'h02C, 12'h030, 12'h034};

  // verilog_format: off
  // register port
  a_resp_follows :
  assert property (@(posedge fe_clk) disable iff (reset_off) reg_req |=> reg_resp)
  else $error("no reg_resp one cycle after reg_req");

  a_resp_cause :
  assert property (@(posedge fe_clk) disable iff (reset_off) reg_resp |-> $past(reg_req))
  else $error("reg_resp without reg_req");

  a_write_reads_zero :
  assert property (@(posedge fe_clk) disable iff (reset_off)
      reg_req && reg_write |=> reg_rdata == 32'd0)
  else $error("write answered with read data");

  a_strobe_error :
  assert property (@(posedge fe_clk) disable iff (reset_off)
      reg_req && reg_write && !reg_strb_ok |=> reg_slverr)
  else $error("partial write not refused");

  a_read_no_error :
  assert property (@(posedge fe_clk) disable iff (reset_off) reg_req && !reg_write |=> !reg_slverr)
  else $error("read answered with an error");

  a_loop_refused :
  assert property (@(posedge fe_clk) disable iff (reset_off)
      reg_req && reg_write && loop_address && busy != '0 |=> reg_slverr)
  else $error("loop register write not refused while a channel is busy");

  a_loop_fixed :
  assert property (@(posedge fe_clk) disable iff (reset_off) $past(busy) != '0 |-> $stable(loop_registers))
  else $error("loop register changed while a channel was busy");

  // commands
  a_start_pulse :
  assert property (@(posedge fe_clk) disable iff (reset_off) sw_start |=> !sw_start)
  else $error("sw_start longer than one cycle");

  a_stop_pulse :
  assert property (@(posedge fe_clk) disable iff (reset_off) ch_stop != '0 |=> ch_stop == '0)
  else $error("ch_stop longer than one cycle");

  a_stop_one_hot :
  assert property (@(posedge fe_clk) disable iff (reset_off) $onehot0(ch_stop))
  else $error("ch_stop names more than one channel");

  a_start_or_stop :
  assert property (@(posedge fe_clk) disable iff (reset_off) !(sw_start && ch_stop != '0))
  else $error("start and stop from one command");

  a_command_cause :
  assert property (@(posedge fe_clk) disable iff (reset_off)
      sw_start || ch_stop != '0 |-> $past(reg_req && reg_write && reg_strb_ok && reg_addr == CH_CMD))
  else $error("command without a CH_CMD write");

  // sticky status and interrupt
  a_irq_register :
  assert property (@(posedge fe_clk) disable iff (reset_off) irq == $past(|(irq_status & irq_enable)))
  else $error("irq is not the registered status and enable");

  a_irq_set_wins :
  assert property (@(posedge fe_clk) disable iff (reset_off) (irq_status & $past(irq_set)) == $past(irq_set))
  else $error("interrupt event lost");

  a_irq_clear_by_write :
  assert property (@(posedge fe_clk) disable iff (reset_off)
      ($past(irq_status) & ~irq_status) != '0 |-> $past(irq_clear))
  else $error("interrupt status cleared without a write");

  a_flag_set_wins :
  assert property (@(posedge fe_clk) disable iff (reset_off) (flags & $past(flag_set)) == $past(flag_set))
  else $error("flag event lost");

  a_flag_clear_by_write :
  assert property (@(posedge fe_clk) disable iff (reset_off)
      ($past(flags) & ~flags) != '0 |-> $past(flags_clear))
  else $error("flag cleared without a write");

  // measurement ticks
  a_tick_counted :
  assert property (@(posedge fe_clk) disable iff (reset_off)
      tick |=> meas_tick == $past(meas_tick) + 32'd1 && meas_count == $past(count))
  else $error("tick not counted");

  a_tick_only :
  assert property (@(posedge fe_clk) disable iff (reset_off) !tick |=> $stable({meas_tick, meas_count}))
  else $error("tick count changed without a tick");

  // saturating counters, an increment wins over a clear
  for (genvar reason = 0; reason < 4; reason++) begin : g_drop
    a_drop_counted :
    assert property (@(posedge fe_clk) disable iff (reset_off)
        drop_event[reason] |=> drop_counts[reason*8+:8] != 8'd0)
    else $error("drop %0d not counted", reason);

    a_drop_saturates :
    assert property (@(posedge fe_clk) disable iff (reset_off)
        drop_counts[reason*8+:8] == 8'hFF && !drops_clear |=> drop_counts[reason*8+:8] == 8'hFF)
    else $error("drop counter %0d wrapped", reason);

    a_drop_falls_on_clear :
    assert property (@(posedge fe_clk) disable iff (reset_off)
        drop_counts[reason*8+:8] < $past(drop_counts[reason*8+:8]) |-> $past(drops_clear))
    else $error("drop counter %0d fell without a clear", reason);
  end

  a_fifo_drops_counted :
  assert property (@(posedge fe_clk) disable iff (reset_off)
      fifo_dropped != '0 |=> fifo_drops >= 8'($past(fifo_dropped)))
  else $error("fifo drops not counted");

  a_fifo_drops_falls_on_clear :
  assert property (@(posedge fe_clk) disable iff (reset_off) fifo_drops < $past(fifo_drops) |-> $past(fifo_drops_clear))
  else $error("fifo drop counter fell without a clear");

  a_count_hi_copy :
  assert property (@(posedge fe_clk) disable iff (reset_off)
      reg_req && !reg_write && reg_addr == COUNT_LO |=> count_hi == $past(count[63:32]))
  else $error("COUNT_HI not copied by the read of COUNT_LO");
  // verilog_format: on

endmodule

bind sacq_trk_regs sacq_trk_regs_checker u_regs_checker (
    .fe_clk(fe_clk),
    .fe_rst_n(fe_rst_n),
    .count(count),
    .reg_req(reg_req),
    .reg_write(reg_write),
    .reg_addr(reg_addr),
    .reg_strb_ok(reg_strb_ok),
    .reg_resp(reg_resp),
    .reg_rdata(reg_rdata),
    .reg_slverr(reg_slverr),
    .busy(busy),
    .loop_registers({
      if_step, pll_pull_in, pll_track, fll_gain, dll_gain, lock_cfg, lock_time, pull_in_cfg, cn0_cfg
    }),
    .sw_start(sw_start),
    .ch_stop(ch_stop),
    .irq(irq),
    .irq_status(irq_status_reg),
    .irq_enable(irq_enable_reg),
    .irq_set(irq_set),
    .irq_clear(irq_clear),
    .flags(flags_reg),
    .flag_set(flag_set),
    .flags_clear(flags_clear),
    .tick(tick),
    .meas_tick(meas_tick_reg),
    .meas_count(meas_count_reg),
    .drop_counts(drop_counts_reg),
    .drop_event(drop_event),
    .drops_clear(drops_clear),
    .fifo_drops(fifo_drops_reg),
    .fifo_dropped(fifo_dropped),
    .fifo_drops_clear(fifo_drops_clear),
    .count_hi(count_hi_reg)
);
