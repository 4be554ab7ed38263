// loop outcomes, stops and faults of each channel
module tb_trk_channel_cover (
    input logic fe_rst_n,
    input logic stop,
    input logic req,
    input logic [1:0] req_kind,
    input logic [31:0] status,
    input logic lock_event,
    input logic sync_event,
    input logic loss_event,
    input logic overrun_event
);

  import tb_trk_regs_pkg::STATE_LSB;
  import tb_trk_regs_pkg::STATE_W;
  import tb_trk_regs_pkg::STATE_PULL_IN;
  import tb_trk_regs_pkg::STATE_TRACK;
  import tb_trk_design_pkg::REQ_START;

  // the state of the cycle before, since a loss makes the channel idle at its commit sample. The
  // pulses of a loss come with the channel's clock stopped, so every point uses the free-running clock.
  logic [STATE_W-1:0] state_before = '0;

  always @(posedge tb_trk_pkg::fe_clock) state_before <= fe_rst_n ? status[STATE_LSB+:STATE_W] : '0;

  c_pull_in_to_track :
  cover property (@(posedge tb_trk_pkg::fe_clock) disable iff (!fe_rst_n) lock_event);
  c_loss_in_pull_in :
  cover property (@(posedge tb_trk_pkg::fe_clock) disable iff (!fe_rst_n) loss_event && state_before == STATE_W'(STATE_PULL_IN));
  c_loss_in_track :
  cover property (@(posedge tb_trk_pkg::fe_clock) disable iff (!fe_rst_n) loss_event && state_before == STATE_W'(STATE_TRACK));
  c_bit_sync :
  cover property (@(posedge tb_trk_pkg::fe_clock) disable iff (!fe_rst_n) sync_event);
  c_stop_during_start :
  cover property (@(posedge tb_trk_pkg::fe_clock) disable iff (!fe_rst_n) stop && req && req_kind == REQ_START);
  c_overrun :
  cover property (@(posedge tb_trk_pkg::fe_clock) disable iff (!fe_rst_n) overrun_event);

endmodule

// dropped hits and the last idle channel
module tb_trk_handoff_cover (
    input logic fe_clk,
    input logic fe_rst_n,
    input logic drop_no_channel,
    input logic drop_bad_prn,
    input logic drop_ahead,
    input logic drop_too_old,
    input logic [11:0] ch_idle,
    input logic [11:0] start_valid
);

  c_drop_no_channel :
  cover property (@(posedge fe_clk) disable iff (!fe_rst_n) drop_no_channel);
  c_drop_bad_prn :
  cover property (@(posedge fe_clk) disable iff (!fe_rst_n) drop_bad_prn);
  c_drop_ahead :
  cover property (@(posedge fe_clk) disable iff (!fe_rst_n) drop_ahead);
  c_drop_too_old :
  cover property (@(posedge fe_clk) disable iff (!fe_rst_n) drop_too_old);
  c_start_last_idle :
  cover property (@(posedge fe_clk) disable iff (!fe_rst_n)
      start_valid != 0 && start_valid == ch_idle);

endmodule

// bit FIFO
module tb_trk_fifo_cover (
    input logic fe_clk,
    input logic fe_rst_n,
    input logic [5:0] level,
    input logic [3:0] dropped
);

  import tb_trk_regs_pkg::BIT_FIFO_DEPTH;

  c_bit_fifo_full :
  cover property (@(posedge fe_clk) disable iff (!fe_rst_n) level == 6'(BIT_FIFO_DEPTH));
  c_bit_entry_dropped :
  cover property (@(posedge fe_clk) disable iff (!fe_rst_n) dropped != 0);

endmodule

// a front-end reset while a channel runs
module tb_trk_regs_cover (
    input logic fe_rst_n,
    input logic [12*32-1:0] ch_status
);

  import tb_trk_regs_pkg::CHANNELS;
  import tb_trk_regs_pkg::STATE_LSB;

  logic [CHANNELS-1:0] running;

  always_comb
    for (int c = 0; c < CHANNELS; c++) running[c] = ch_status[32*c+STATE_LSB+1];

  c_front_end_reset_running :
  cover property (@(negedge fe_rst_n) running != 0);

endmodule

// resets of either domain during accesses and hits, and a measurement tick between two reads
// of one channel's measurement registers
module tb_trk_top_cover (
    input logic clk,
    input logic rst_n,
    input logic fe_clk,
    input logic fe_rst_n,
    input logic s_apb_psel,
    input logic s_apb_penable,
    input logic s_hit_valid
);

  c_bus_reset_access :
  cover property (@(negedge rst_n) s_apb_psel);
  c_bus_reset_hit :
  cover property (@(negedge rst_n) s_hit_valid);
  c_front_end_reset_access :
  cover property (@(posedge clk) disable iff (!rst_n) !fe_rst_n && s_apb_psel && s_apb_penable);
  c_front_end_reset_hit :
  cover property (@(posedge clk) disable iff (!rst_n) !fe_rst_n && s_hit_valid);

  int overwrites_seen = 0;

  always @(posedge fe_clk) overwrites_seen <= tb_trk_pkg::meas_overwrites;

  c_measurement_overwrite :
  cover property (@(posedge fe_clk) tb_trk_pkg::meas_overwrites != overwrites_seen);

endmodule

bind sacq_trk_channel tb_trk_channel_cover u_tb_channel_cover (
    .fe_rst_n(fe_rst_n),
    .stop(stop),
    .req(req),
    .req_kind(req_kind),
    .status(status),
    .lock_event(lock_event),
    .sync_event(sync_event),
    .loss_event(loss_event),
    .overrun_event(overrun_event)
);

bind sacq_trk_handoff tb_trk_handoff_cover u_tb_handoff_cover (
    .fe_clk(fe_clk),
    .fe_rst_n(fe_rst_n),
    .drop_no_channel(drop_no_channel),
    .drop_bad_prn(drop_bad_prn),
    .drop_ahead(drop_ahead),
    .drop_too_old(drop_too_old),
    .ch_idle(ch_idle),
    .start_valid(start_valid)
);

bind sacq_trk_bit_fifo tb_trk_fifo_cover u_tb_fifo_cover (
    .fe_clk(fe_clk),
    .fe_rst_n(fe_rst_n),
    .level(level),
    .dropped(dropped)
);

bind sacq_trk_regs tb_trk_regs_cover u_tb_regs_cover (
    .fe_rst_n(fe_rst_n),
    .ch_status(ch_status)
);

bind sacq_trk tb_trk_top_cover u_tb_top_cover (
    .clk(clk),
    .rst_n(rst_n),
    .fe_clk(fe_clk),
    .fe_rst_n(fe_rst_n),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_hit_valid(s_hit_valid)
);
