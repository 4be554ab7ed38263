module sacq_trk_log (
    input  wire [55:0] value,
    output wire [ 5:0] exponent,
    output wire [17:0] mantissa_db
);

  localparam integer VALUE_W = 56;
  localparam integer EXPONENT_W = 6;
  localparam integer FRACTION_W = 6;
  localparam [EXPONENT_W-1:0] FRACTION_BITS = FRACTION_W[EXPONENT_W-1:0];

  // highest set bit
  reg [EXPONENT_W-1:0] top;
  integer position;

  always @(*) begin
    top = {EXPONENT_W{1'b0}};
    for (position = 0; position < VALUE_W; position = position + 1) begin
      if (value[position]) begin
        top = position[EXPONENT_W-1:0];
      end
    end
  end

  // six bits below it, the leading one and above left unread
  /* verilator lint_off UNUSEDSIGNAL */
  wire [VALUE_W-1:0] aligned = (top >= FRACTION_BITS) ? (value >> (top - FRACTION_BITS)) :
      (value << (FRACTION_BITS - top));
  /* verilator lint_on UNUSEDSIGNAL */
  wire [FRACTION_W-1:0] fraction = aligned[FRACTION_W-1:0];

  sacq_trk_log_table u_table (
      .index(fraction),
      .value(mantissa_db)
  );

  assign exponent = top;

endmodule
