module sacq_serial_multiplier #(
    parameter A_W = 28,
    parameter B_W = 39
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               clear,
    input  wire               start,
    input  wire [    A_W-1:0] a,
    input  wire [    B_W-1:0] b,
    output wire               busy,
    output wire               done,
    output wire [A_W+B_W-1:0] product
);

  // One 16 x 16 digit product per cycle, summed column by column so the
  // accumulator stays near 36 bits instead of the full product width. The
  // sum that takes a column's last digit product writes its low digit to the
  // product and keeps the rest as the next column's carry, so no select sits
  // before the adder.
  localparam integer DIGIT_W = 16;
  localparam integer A_DIGITS = (A_W + DIGIT_W - 1) / DIGIT_W;
  localparam integer B_DIGITS = (B_W + DIGIT_W - 1) / DIGIT_W;
  localparam integer COLUMNS = A_DIGITS + B_DIGITS - 1;
  localparam integer WIDE_A_W = A_DIGITS * DIGIT_W;
  localparam integer WIDE_B_W = B_DIGITS * DIGIT_W;
  localparam integer WIDE_P_W = (A_DIGITS + B_DIGITS) * DIGIT_W;
  localparam integer INDEX_W = 3;
  localparam integer COLUMN_W = 2 * DIGIT_W + 4;
  localparam integer A_LAST_INDEX = A_DIGITS - 1;
  localparam integer B_LAST_INDEX = B_DIGITS - 1;
  localparam integer COLUMN_LAST_INDEX = COLUMNS - 1;
  localparam [INDEX_W-1:0] A_LAST = A_LAST_INDEX[INDEX_W-1:0];
  localparam [INDEX_W-1:0] B_LAST = B_LAST_INDEX[INDEX_W-1:0];
  localparam [INDEX_W-1:0] COLUMN_LAST = COLUMN_LAST_INDEX[INDEX_W-1:0];
  localparam [INDEX_W-1:0] COLUMN_TOP = COLUMNS[INDEX_W-1:0];

  // operands
  reg [WIDE_A_W-1:0] a_reg;
  reg [WIDE_B_W-1:0] b_reg;

  always @(posedge clk) begin
    if (start) begin
      a_reg <= {{(WIDE_A_W - A_W) {1'b0}}, a};
      b_reg <= {{(WIDE_B_W - B_W) {1'b0}}, b};
    end
  end

  // digit walk
  reg                issue_reg;
  reg  [INDEX_W-1:0] column_reg;
  reg  [INDEX_W-1:0] index_reg;
  wire [INDEX_W-1:0] column_step = column_reg + 1'b1;
  wire [INDEX_W-1:0] high_index;
  wire [INDEX_W-1:0] low_index_step;
  wire [INDEX_W-1:0] b_index = column_reg - index_reg;
  wire               column_last = (index_reg == high_index);
  wire               walk_end = column_last && (column_reg == COLUMN_LAST);

  assign high_index = (column_reg < A_LAST) ? column_reg : A_LAST;
  assign low_index_step = (column_step >= B_LAST) ? column_step - B_LAST : {INDEX_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      issue_reg  <= 1'b0;
      column_reg <= {INDEX_W{1'b0}};
      index_reg  <= {INDEX_W{1'b0}};
    end else if (start) begin
      issue_reg  <= 1'b1;
      column_reg <= {INDEX_W{1'b0}};
      index_reg  <= {INDEX_W{1'b0}};
    end else if (issue_reg) begin
      if (column_last) begin
        column_reg <= column_step;
        index_reg  <= low_index_step;
        if (walk_end) begin
          issue_reg <= 1'b0;
        end
      end else begin
        index_reg <= index_reg + 1'b1;
      end
    end
  end

  // digit select, by constant slices so no index reads past a word
  reg [DIGIT_W-1:0] a_digit;
  reg [DIGIT_W-1:0] b_digit;

  integer digit;
  always @(*) begin
    a_digit = {DIGIT_W{1'b0}};
    b_digit = {DIGIT_W{1'b0}};
    for (digit = 0; digit < A_DIGITS; digit = digit + 1) begin
      if (index_reg == digit[INDEX_W-1:0]) begin
        a_digit = a_reg[digit*DIGIT_W+:DIGIT_W];
      end
    end
    for (digit = 0; digit < B_DIGITS; digit = digit + 1) begin
      if (b_index == digit[INDEX_W-1:0]) begin
        b_digit = b_reg[digit*DIGIT_W+:DIGIT_W];
      end
    end
  end

  reg               select_valid_reg;
  reg               select_last_reg;
  reg               select_end_reg;
  reg [INDEX_W-1:0] select_column_reg;
  reg [DIGIT_W-1:0] select_a_reg;
  reg [DIGIT_W-1:0] select_b_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      select_valid_reg <= 1'b0;
    end else begin
      select_valid_reg <= issue_reg;
    end
  end

  always @(posedge clk) begin
    if (issue_reg) begin
      select_last_reg   <= column_last;
      select_end_reg    <= walk_end;
      select_column_reg <= column_reg;
      select_a_reg      <= a_digit;
      select_b_reg      <= b_digit;
    end
  end

  // digit product
  reg                 partial_valid_reg;
  reg                 partial_last_reg;
  reg                 partial_end_reg;
  reg [  INDEX_W-1:0] partial_column_reg;
  reg [2*DIGIT_W-1:0] partial_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      partial_valid_reg <= 1'b0;
    end else begin
      partial_valid_reg <= select_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (select_valid_reg) begin
      partial_last_reg   <= select_last_reg;
      partial_end_reg    <= select_end_reg;
      partial_column_reg <= select_column_reg;
      partial_reg        <= select_a_reg * select_b_reg;
    end
  end

  // column sums
  reg [COLUMN_W-1:0] column_sum_reg;
  wire [COLUMN_W-1:0] column_total = column_sum_reg + {{(COLUMN_W - 2 * DIGIT_W) {1'b0}}, partial_reg};
  wire [COLUMN_W-1:0] column_carry = {{DIGIT_W{1'b0}}, column_total[COLUMN_W-1:DIGIT_W]};

  always @(posedge clk) begin
    if (start) begin
      column_sum_reg <= {COLUMN_W{1'b0}};
    end else if (partial_valid_reg) begin
      column_sum_reg <= partial_last_reg ? column_carry : column_total;
    end
  end

  // product digits
  // Digits above A_W + B_W bits are always zero and are not read.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [WIDE_P_W-1:0] product_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (partial_valid_reg && partial_last_reg) begin
      product_reg[partial_column_reg*DIGIT_W+:DIGIT_W] <= column_total[DIGIT_W-1:0];
    end
    if (partial_valid_reg && partial_end_reg) begin
      product_reg[COLUMN_TOP*DIGIT_W+:DIGIT_W] <= column_total[2*DIGIT_W-1:DIGIT_W];
    end
  end

  // done two cycles after the last digit product
  reg finish_reg;
  reg done_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      finish_reg <= 1'b0;
      done_reg   <= 1'b0;
    end else begin
      finish_reg <= partial_valid_reg && partial_end_reg;
      done_reg   <= finish_reg;
    end
  end

  assign busy = issue_reg | select_valid_reg | partial_valid_reg | finish_reg;
  assign done = done_reg;
  assign product = product_reg[A_W+B_W-1:0];

endmodule
