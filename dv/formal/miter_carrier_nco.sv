module miter_carrier_nco (
    input wire        clk,
    input wire        rst_n,
    input wire        flush,
    input wire        capture,
    input wire        load,
    input wire        restart,
    input wire        advance_next,
    input wire        short_next,
    input wire [31:0] step
);

  `include "sacq_defs.vh"

  localparam integer WINDOW_SAMPLES = 8;
  localparam integer HALF_W = NCO_W / 2;
  localparam integer OUTPUT_W = WINDOW_SAMPLES * TRIG_W;

  // reset in the first cycle
  /* verilator lint_off PROCASSINIT */
  reg started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // command step as taken
  // The gold oscillator reads its step when a frame loads, and the new one
  // when the command is taken, so the gold one reads the last taken step.
  reg [NCO_W-1:0] taken_step;

  always @(posedge clk) begin
    if (capture) begin
      taken_step <= step;
    end
  end

  // the oscillator before and after the split, on the same inputs
  wire [OUTPUT_W-1:0] gold_out;
  wire [OUTPUT_W-1:0] gate_out;

  sacq_carrier_nco_gold gold (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .load        (load),
      .restart     (restart),
      .advance_next(advance_next),
      .short_next  (short_next),
      .step        (taken_step),
      .phase_msbs  (gold_out)
  );

  sacq_carrier_nco gate (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .capture     (capture),
      .load        (load),
      .restart     (restart),
      .advance_next(advance_next),
      .short_next  (short_next),
      .step        (step),
      .phase_msbs  (gate_out)
  );

  // The split oscillator's high half is the old phase's high half, its low
  // half and carry are those of the old phase plus the old registered
  // increment, and its registered high increment is the old one's high half.
  // Its registered multiples are those of the taken step. These lemmas make
  // the equal outputs provable by induction.
  always @(*) begin
    assert (gold_out == gate_out);
    assert (gate.taken_step_reg == taken_step);
    assert (gate.taken_x3_reg == taken_step * 3);
    assert (gate.taken_x5_reg == taken_step * 5);
    assert (gate.taken_x7_reg == taken_step * 7);
    assert (gold.step_reg == gate.step_reg);
    assert (gold.step_x7_reg == gate.step_x7_reg);
    assert (gold.increment_reg[NCO_W-1:HALF_W] == gate.increment_high_reg);
  end

  genvar position;
  generate
    for (position = 0; position < WINDOW_SAMPLES; position = position + 1) begin : g_position
      wire [NCO_W-1:0] phase = gold.g_phase[position].phase_reg;
      wire [HALF_W:0] low_next = {1'b0, phase[HALF_W-1:0]} + {1'b0, gold.increment_reg[HALF_W-1:0]};
      wire [NCO_W-1:0] start = gold.multiples[position*NCO_W+:NCO_W];
      wire [NCO_W-1:0] start_x8 = taken_step << 3;
      wire [HALF_W:0] start_ahead = {1'b0, start[HALF_W-1:0]} + {1'b0, start_x8[HALF_W-1:0]};

      always @(*) begin
        assert (gate.high_reg[position*HALF_W+:HALF_W] == phase[NCO_W-1:HALF_W]);
        assert (gate.low_reg[position*HALF_W+:HALF_W] == low_next[HALF_W-1:0]);
        assert (gate.carry_reg[position] == low_next[HALF_W]);
        assert (gate.taken_carry_reg[position] == start_ahead[HALF_W]);
      end

      if (position % 2 == 1) begin : g_odd
        always @(*) begin
          assert (gate.taken_odd_ahead_reg[(position/2)*HALF_W+:HALF_W] == start_ahead[HALF_W-1:0]);
        end
      end
    end
  endgenerate

  // a restart whose low halves carry into the high halves, for the cover task
  reg restarted;

  always @(posedge clk) begin
    if (!rst_n) begin
      restarted <= 1'b0;
    end else if (load && restart) begin
      restarted <= 1'b1;
    end
  end

  always @(*) begin
    cover (restarted && !load && gate.carry_reg == {WINDOW_SAMPLES{1'b1}} && gold_out != '0);
  end

endmodule
