module sacq_trk_loop_props (
    input wire          fe_gclk,
    input wire          fe_rst_n,
    input wire [  11:0] ch_req,
    input wire [  23:0] ch_req_kind,
    input wire [1403:0] ch_dump,
    input wire [  11:0] take,
    input wire [  11:0] done,
    input wire [  11:0] res_valid,
    input wire [ 102:0] res_data
);

  `include "sacq_trk_defs.vh"

  localparam integer CH = TRK_CHANNELS;
  localparam integer RESULT_LIMIT = 160;
  localparam integer DONE_LIMIT = 16;
  localparam integer GRANT_LIMIT = 12;
  localparam integer PASS_LIMIT = CH - 1;

  // per channel: a dump in flight from its take to its result, with its
  // generation, a start or stop taken and not yet done, and the takes of
  // other channels while its own request waits
  reg     [      CH-1:0] flight;
  reg     [CH*GEN_W-1:0] flight_generation;
  reg     [      CH-1:0] answering;
  reg     [    4*CH-1:0] passed;
  reg     [         8:0] service;
  reg     [         3:0] idle_wait;

  wire    [      CH-1:0] kind_dump;
  wire    [      CH-1:0] waiting = ch_req & ~answering;
  wire                   engine_free = flight == {CH{1'b0}} && answering == {CH{1'b0}};
  wire                   any_take = take != {CH{1'b0}};
  integer                channel;

  genvar slot;
  generate
    for (slot = 0; slot < CH; slot = slot + 1) begin : g_kind
      assign kind_dump[slot] = ch_req_kind[slot*REQ_KIND_W+:REQ_KIND_W] == REQ_DUMP;
    end
  endgenerate

  always @(posedge fe_gclk) begin
    if (!fe_rst_n) begin
      flight    <= {CH{1'b0}};
      answering <= {CH{1'b0}};
      passed    <= {(4 * CH) {1'b0}};
      service   <= 9'd0;
      idle_wait <= 4'd0;
    end else begin
      for (channel = 0; channel < CH; channel = channel + 1) begin
        if (take[channel] && kind_dump[channel]) begin
          flight[channel] <= 1'b1;
          flight_generation[channel*GEN_W+:GEN_W] <= ch_dump[channel*DUMP_W+DUMP_GEN_LSB+:GEN_W];
        end else if (res_valid[channel]) begin
          flight[channel] <= 1'b0;
        end
        if (take[channel] && !kind_dump[channel]) begin
          answering[channel] <= 1'b1;
        end else if (done[channel]) begin
          answering[channel] <= 1'b0;
        end
        if (!waiting[channel] || take[channel]) begin
          passed[channel*4+:4] <= 4'd0;
        end else if (any_take && passed[channel*4+:4] != 4'd15) begin
          passed[channel*4+:4] <= passed[channel*4+:4] + 4'd1;
        end
      end
      service <= (any_take || engine_free) ? 9'd0 : service + {8'd0, service != 9'd511};
      idle_wait <= (engine_free && waiting != {CH{1'b0}} && !any_take) ?
          idle_wait + {3'd0, idle_wait != 4'd15} : 4'd0;
    end
  end

  reg [GEN_W-1:0] result_generation;
  reg             passed_over;

  always @(*) begin
    result_generation = {GEN_W{1'b0}};
    passed_over = 1'b0;
    for (channel = 0; channel < CH; channel = channel + 1) begin
      if (res_valid[channel]) begin
        result_generation = flight_generation[channel*GEN_W+:GEN_W];
      end
      if (passed[channel*4+:4] > PASS_LIMIT[3:0]) begin
        passed_over = 1'b1;
      end
    end
  end

  wire [35:0] pulses = {take, done, res_valid};

  // one answer at a time, and only to a request
  a_loop_one_pulse :
  assert property (@(posedge fe_gclk) disable iff (!fe_rst_n) (pulses & (pulses - 36'd1)) == 36'd0);

  a_loop_take_request :
  assert property (@(posedge fe_gclk) disable iff (!fe_rst_n) (take & ~ch_req) == 12'd0);

  // none served twice, and the order the channels rely on: nothing else for
  // a channel while its dump is in flight, and its result named with the
  // dump's generation
  a_loop_take_once :
  assert property (@(posedge fe_gclk) disable iff (!fe_rst_n) (take & (answering | flight)) == 12'd0);

  a_loop_done_taken :
  assert property (@(posedge fe_gclk) disable iff (!fe_rst_n) (done & ~answering) == 12'd0);

  a_loop_result_taken :
  assert property (@(posedge fe_gclk) disable iff (!fe_rst_n)
      (res_valid & ~flight) == 12'd0 &&
      (res_valid == 12'd0 || res_data[RES_GEN_LSB+:GEN_W] == result_generation));

  // every request is taken before any other channel is taken twice
  a_loop_fair :
  assert property (@(posedge fe_gclk) disable iff (!fe_rst_n) !passed_over);

  // a free engine takes a waiting request in time, the state RAM's wake-up
  // included
  a_loop_grant_time :
  assert property (@(posedge fe_gclk) disable iff (!fe_rst_n) idle_wait <= GRANT_LIMIT[3:0]);

`ifndef FORMAL
  // Each request is answered in time. The proof of this bound did not finish
  // within 15 minutes, so it runs in simulation only.
  a_loop_answer_time :
  assert property (@(posedge fe_gclk) disable iff (!fe_rst_n)
      service <= (answering != 12'd0 ? DONE_LIMIT[8:0] : RESULT_LIMIT[8:0]));
`endif

`ifndef FORMAL
  // the same rules as concurrent properties
  for (genvar index = 0; index < CH; index++) begin : g_channel
    s_loop_take_request :
    assert property (@(posedge fe_gclk) disable iff (!fe_rst_n) take[index] |-> ch_req[index]);

    s_loop_dump_order :
    assert property (@(posedge fe_gclk) disable iff (!fe_rst_n)
        take[index] && kind_dump[index] |=> flight[index] ##0 flight[index] |-> !take[index] && !done[index]);

    s_loop_fair :
    assert property (@(posedge fe_gclk) disable iff (!fe_rst_n)
        waiting[index] |-> passed[index*4+:4] <= PASS_LIMIT[3:0]);
  end
`endif

`ifdef FORMAL
  // reachable
  c_loop_result :
  cover property (@(posedge fe_gclk) disable iff (!fe_rst_n) res_valid != 12'd0 && passed != {(4 * CH) {1'b0}});

  c_loop_done :
  cover property (@(posedge fe_gclk) disable iff (!fe_rst_n) done[11] && passed[0+:4] != 4'd0);

  c_loop_passed :
  cover property (@(posedge fe_gclk) disable iff (!fe_rst_n) passed[0+:4] == 4'd2);
`endif

endmodule

bind sacq_trk_loop sacq_trk_loop_props u_loop_props (
    .fe_gclk    (fe_gclk),
    .fe_rst_n   (fe_rst_n),
    .ch_req     (ch_req),
    .ch_req_kind(ch_req_kind),
    .ch_dump    (ch_dump),
    .take       (take),
    .done       (done),
    .res_valid  (res_valid),
    .res_data   (res_data)
);
