// The resampler's carrier oscillator before its accumulators were split into
// halves and its step multiples were registered with the command, kept
// unchanged as the reference of miter_carrier_nco.sv.
module sacq_carrier_nco_gold (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        flush,
    input  wire        load,
    input  wire        restart,
    input  wire        advance_next,
    input  wire        short_next,
    input  wire [31:0] step,
    output wire [23:0] phase_msbs
);

  `include "sacq_defs.vh"

  localparam integer WINDOW_SAMPLES = 8;

  // step multiples
  wire [NCO_W-1:0] step_x2 = step << 1;
  wire [NCO_W-1:0] step_x3 = step_x2 + step;
  wire [NCO_W-1:0] step_x4 = step << 2;
  wire [NCO_W-1:0] step_x5 = step_x4 + step;
  wire [NCO_W-1:0] step_x6 = step_x3 << 1;
  wire [NCO_W-1:0] step_x8 = step << 3;
  wire [NCO_W-1:0] step_x7 = step_x8 - step;
  wire [WINDOW_SAMPLES*NCO_W-1:0] multiples = {
    step_x7, step_x6, step_x5, step_x4, step_x3, step_x2, step, {NCO_W{1'b0}}
  };

  // frame increments
  reg [NCO_W-1:0] step_reg;
  reg [NCO_W-1:0] step_x7_reg;

  always @(posedge clk) begin
    if (load) begin
      step_reg    <= step;
      step_x7_reg <= step_x7;
    end
  end

  // increment of the next cycle
  // The increment is registered and is zero while the walk stands, so the
  // phase adders have no enable and no window flag fans out into them.
  reg [NCO_W-1:0] increment_reg;

  always @(posedge clk) begin
    if (!rst_n || flush || !advance_next) begin
      increment_reg <= {NCO_W{1'b0}};
    end else if (load) begin
      increment_reg <= step_x8;
    end else if (short_next) begin
      increment_reg <= step_x7_reg;
    end else begin
      increment_reg <= step_reg << 3;
    end
  end

  // one accumulator per window position
  genvar position;
  generate
    for (position = 0; position < WINDOW_SAMPLES; position = position + 1) begin : g_phase
      reg [NCO_W-1:0] phase_reg;

      always @(posedge clk) begin
        if (load && restart) begin
          phase_reg <= multiples[position*NCO_W+:NCO_W];
        end else begin
          phase_reg <= phase_reg + increment_reg;
        end
      end

      assign phase_msbs[position*TRIG_W+:TRIG_W] = phase_reg[NCO_W-1:NCO_W-TRIG_W];
    end
  endgenerate

endmodule
