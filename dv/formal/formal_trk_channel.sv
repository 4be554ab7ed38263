module formal_trk_channel (
    input wire         fe_clk,
    input wire         fe_rst_n,
    input wire [ 63:0] count,
    input wire         count_valid,
    input wire [  1:0] sample,
    input wire         start_valid,
    input wire [219:0] start_data,
    input wire         stop,
    input wire         take,
    input wire         done,
    input wire         res_valid,
    input wire [102:0] res_data
);

  `include "sacq_trk_defs.vh"

  // reset in the first cycle
  /* verilator lint_off PROCASSINIT */
  reg started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge fe_clk) begin
    started <= 1'b1;
  end

  wire              req;
  wire [       1:0] req_kind;
  wire [DUMP_W-1:0] dump;

  // The loop engine as the channel sees it: a take or done only for a
  // request of the channel, a done only for a start or stop, one dump in
  // flight from its take to its result, nothing else for the channel while
  // it is in flight, and the result named with the dump's generation.
  reg               in_flight_reg;
  reg  [ GEN_W-1:0] flight_generation_reg;

  always @(posedge fe_clk) begin
    if (!fe_rst_n) begin
      in_flight_reg <= 1'b0;
    end else if (take && req_kind == REQ_DUMP) begin
      in_flight_reg         <= 1'b1;
      flight_generation_reg <= dump[DUMP_GEN_LSB+:GEN_W];
    end else if (res_valid) begin
      in_flight_reg <= 1'b0;
    end
  end

`ifdef FORMAL
  always @(*) begin
    if (!started) begin
      assume (!fe_rst_n);
    end
    assume ({1'b0, take} + {1'b0, done} + {1'b0, res_valid} <= 2'd1);
    if (take) begin
      assume (req && !in_flight_reg);
    end
    if (done) begin
      assume (req && req_kind != REQ_DUMP && !in_flight_reg);
    end
    if (res_valid) begin
      assume (in_flight_reg && res_data[RES_GEN_LSB+:GEN_W] == flight_generation_reg);
    end
  end
`endif

  // outputs are checked by the bound properties
  /* verilator lint_off UNUSEDSIGNAL */
  wire         busy;
  wire         idle;
  wire [ 31:0] seed_doppler;
  wire         seed_no_bits;
  wire [ 31:0] status;
  wire [ 31:0] source;
  wire [ 63:0] start_sample;
  wire [ 63:0] end_sample;
  wire [ 31:0] carrier;
  wire [ 31:0] code;
  wire [223:0] meas;
  wire         lock_event;
  wire         sync_event;
  wire         loss_event;
  wire         overrun_event;
  wire         bit_valid;
  wire         bit_value;
  wire [ 15:0] bit_index;
  /* verilator lint_on UNUSEDSIGNAL */

  sacq_trk_channel dut (
      .fe_gclk      (fe_clk),
      .fe_rst_n     (fe_rst_n),
      .count        (count),
      .count_valid  (count_valid),
      .sample       (sample),
      .start_valid  (start_valid),
      .start_data   (start_data),
      .stop         (stop),
      .busy         (busy),
      .idle         (idle),
      .req          (req),
      .req_kind     (req_kind),
      .dump         (dump),
      .seed_doppler (seed_doppler),
      .seed_no_bits (seed_no_bits),
      .take         (take),
      .done         (done),
      .res_valid    (res_valid),
      .res_data     (res_data),
      .status       (status),
      .source       (source),
      .start_sample (start_sample),
      .end_sample   (end_sample),
      .carrier      (carrier),
      .code         (code),
      .meas         (meas),
      .lock_event   (lock_event),
      .sync_event   (sync_event),
      .loss_event   (loss_event),
      .overrun_event(overrun_event),
      .bit_valid    (bit_valid),
      .bit_value    (bit_value),
      .bit_index    (bit_index)
  );

endmodule
