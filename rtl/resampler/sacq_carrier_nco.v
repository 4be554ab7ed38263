module sacq_carrier_nco (
    clk,
    load,
    restart,
    advance,
    short_window,
    step,
    phase_msbs
);

  /* verilator lint_off UNUSEDPARAM */
  `include "sacq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WINDOW_SAMPLES = 8;
  localparam integer MSB_W = WINDOW_SAMPLES * TRIG_W;

  input wire clk;
  input wire load;
  input wire restart;
  input wire advance;
  input wire short_window;
  input wire [NCO_W-1:0] step;
  output wire [MSB_W-1:0] phase_msbs;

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

  wire [NCO_W-1:0] increment = short_window ? step_x7_reg : step_reg << 3;

  // one accumulator per window position
  genvar position;
  generate
    for (position = 0; position < WINDOW_SAMPLES; position = position + 1) begin : g_phase
      reg [NCO_W-1:0] phase_reg;

      always @(posedge clk) begin
        if (load && restart) begin
          phase_reg <= multiples[position*NCO_W+:NCO_W];
        end else if (advance) begin
          phase_reg <= phase_reg + increment;
        end
      end

      assign phase_msbs[position*TRIG_W+:TRIG_W] = phase_reg[NCO_W-1:NCO_W-TRIG_W];
    end
  endgenerate

endmodule
