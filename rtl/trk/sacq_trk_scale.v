module sacq_trk_scale (
    input  wire [37:0] value0,
    input  wire [37:0] value1,
    input  wire [37:0] value2,
    input  wire [37:0] value3,
    output wire [23:0] scaled0,
    output wire [23:0] scaled1,
    output wire [23:0] scaled2,
    output wire [23:0] scaled3
);

  `include "sacq_trk_defs.vh"

  localparam integer VALUE_W = 38;
  localparam integer LENGTH_W = 6;
  localparam [LENGTH_W-1:0] TARGET = SCALE_BITS[LENGTH_W-1:0];

  // magnitudes
  function [VALUE_W-1:0] magnitude_of;
    input [VALUE_W-1:0] value;
    begin
      magnitude_of = value[VALUE_W-1] ? (~value + 1'b1) : value;
    end
  endfunction

  wire [VALUE_W-1:0] magnitudes = magnitude_of(value0) | magnitude_of(value1) |
      magnitude_of(value2) | magnitude_of(value3);

  // bit length of the largest magnitude
  reg [LENGTH_W-1:0] length;
  integer position;

  always @(*) begin
    length = {LENGTH_W{1'b0}};
    for (position = 0; position < VALUE_W; position = position + 1) begin
      if (magnitudes[position]) begin
        length = position[LENGTH_W-1:0] + 1'b1;
      end
    end
  end

  // common shift
  wire                shift_left = (length <= TARGET);
  wire [LENGTH_W-1:0] left_amount = TARGET - length;
  wire [LENGTH_W-1:0] right_amount = length - TARGET;

  function [CORDIC_W-1:0] shifted;
    input signed [VALUE_W-1:0] value;
    input left;
    input [LENGTH_W-1:0] left_by;
    input [LENGTH_W-1:0] right_by;
    // a scaled value has at most 21 significant bits, so the high bits are not read
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [VALUE_W-1:0] result;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      result  = left ? (value <<< left_by) : (value >>> right_by);
      shifted = result[CORDIC_W-1:0];
    end
  endfunction

  assign scaled0 = shifted(value0, shift_left, left_amount, right_amount);
  assign scaled1 = shifted(value1, shift_left, left_amount, right_amount);
  assign scaled2 = shifted(value2, shift_left, left_amount, right_amount);
  assign scaled3 = shifted(value3, shift_left, left_amount, right_amount);

endmodule
