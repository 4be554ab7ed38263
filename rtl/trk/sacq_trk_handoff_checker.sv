module sacq_trk_handoff_checker (
    input wire        fe_clk,
    input wire        fe_rst_n,
    input wire        hit_valid,
    input wire        hit_take,
    input wire        stepping,
    input wire        hit_issue,
    input wire [63:0] limit,
    input wire        sw_start,
    input wire        sw_accept,
    input wire [11:0] sw_pick,
    input wire [11:0] reserved,
    input wire [11:0] ch_idle,
    input wire [11:0] start_valid,
    input wire [63:0] start_sample,
    input wire [ 1:0] refusals,
    input wire [ 3:0] drops
);

  `include "sacq_trk_defs.vh"

  localparam integer STEP_LIMIT = 1100;

  // cycles spent stepping the current hit
  int unsigned step_cycles;

  always @(posedge fe_clk) begin
    if (!fe_rst_n || !stepping) begin
      step_cycles <= 0;
    end else begin
      step_cycles <= step_cycles + 1;
    end
  end

  // verilog_format: off

  a_take_with_valid :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n) hit_take |-> hit_valid)
  else $error("handoff took a hit that was not offered");

  a_step_limit :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n) stepping |-> step_cycles < STEP_LIMIT)
  else $error("handoff stepping past %0d cycles", STEP_LIMIT);

  // start bus
  a_start_one_hot :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n) $onehot0(start_valid))
  else $error("start_valid %b is not one-hot", start_valid);

  a_start_idle :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n) (start_valid & ~ch_idle) == '0)
  else $error("start of a channel that is not idle, start_valid %b idle %b", start_valid, ch_idle);

  a_start_reserved :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n) (start_valid & ~reserved) == '0)
  else $error("start of a channel that was not reserved");

  a_software_next_cycle :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n) sw_accept |=> start_valid == $past(sw_pick))
  else $error("software start not issued in the cycle after its judgement");

  a_hit_after_margin :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n) hit_issue |=> start_sample >= limit)
  else $error("hit start sample %0d before its margin %0d", start_sample, limit);

  // refusals and drops come with their judgement
  a_refusal_judged :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n) refusals != '0 |-> sw_start && !sw_accept)
  else $error("software start refusal without a refused start");

  a_drop_with_take :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n) drops != '0 |-> hit_take)
  else $error("hit drop outside a take");

  a_one_drop :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n) $onehot0(drops))
  else $error("hit dropped for two reasons");

  // verilog_format: on

endmodule

bind sacq_trk_handoff sacq_trk_handoff_checker u_handoff_checker (
    .fe_clk      (fe_clk),
    .fe_rst_n    (fe_rst_n),
    .hit_valid   (hit_valid),
    .hit_take    (hit_take),
    .stepping    (stepping_reg),
    .hit_issue   (hit_issue),
    .limit       (limit_reg),
    .sw_start    (sw_start),
    .sw_accept   (sw_accept),
    .sw_pick     (sw_pick),
    .reserved    (reserved_reg),
    .ch_idle     (ch_idle),
    .start_valid (start_valid),
    .start_sample(start_data[START_SAMPLE_LSB+:COUNT_W]),
    .refusals    ({sw_refused_busy, sw_refused_late}),
    .drops       ({drop_no_channel, drop_bad_prn, drop_ahead, drop_too_old})
);
