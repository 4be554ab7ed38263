module sacq_fine_max #(
    parameter CELLS   = 105,
    parameter ACC_W   = 18,
    parameter POWER_W = 35,
    parameter SUM_W   = 40,
    parameter ROW_W   = 2,
    parameter TAP_W   = 6
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             flush,
    output wire             busy,
    input  wire             s_valid,
    input  wire             s_first,
    input  wire             s_final,
    input  wire             s_last,
    input  wire [ROW_W-1:0] s_row,
    input  wire [TAP_W-1:0] s_tap,
    input  wire [ACC_W-1:0] s_i,
    input  wire [ACC_W-1:0] s_q,
    output wire             m_valid,
    output wire [SUM_W-1:0] m_peak,
    output wire [ROW_W-1:0] m_row,
    output wire [TAP_W-1:0] m_tap
);

  // one millisecond stays within 17 magnitude bits per rail
  localparam MAGNITUDE_W = ACC_W - 1;
  localparam SQUARE_W = 2 * MAGNITUDE_W;

  // magnitudes
  reg magnitude_valid_reg;
  reg magnitude_first_reg;
  reg magnitude_final_reg;
  reg magnitude_last_reg;
  reg [ROW_W-1:0] magnitude_row_reg;
  reg [TAP_W-1:0] magnitude_tap_reg;
  reg [MAGNITUDE_W-1:0] magnitude_i_reg;
  reg [MAGNITUDE_W-1:0] magnitude_q_reg;

  wire [MAGNITUDE_W-1:0] magnitude_i = s_i[ACC_W-1] ? ~s_i[MAGNITUDE_W-1:0] + 1'b1 :
      s_i[MAGNITUDE_W-1:0];
  wire [MAGNITUDE_W-1:0] magnitude_q = s_q[ACC_W-1] ? ~s_q[MAGNITUDE_W-1:0] + 1'b1 :
      s_q[MAGNITUDE_W-1:0];

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      magnitude_valid_reg <= 1'b0;
    end else begin
      magnitude_valid_reg <= s_valid;
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      magnitude_first_reg <= s_first;
      magnitude_final_reg <= s_final;
      magnitude_last_reg  <= s_last;
      magnitude_row_reg   <= s_row;
      magnitude_tap_reg   <= s_tap;
      magnitude_i_reg     <= magnitude_i;
      magnitude_q_reg     <= magnitude_q;
    end
  end

  // squares
  reg                square_valid_reg;
  reg                square_first_reg;
  reg                square_final_reg;
  reg                square_last_reg;
  reg [   ROW_W-1:0] square_row_reg;
  reg [   TAP_W-1:0] square_tap_reg;
  reg [SQUARE_W-1:0] square_i_reg;
  reg [SQUARE_W-1:0] square_q_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      square_valid_reg <= 1'b0;
    end else begin
      square_valid_reg <= magnitude_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (magnitude_valid_reg) begin
      square_first_reg <= magnitude_first_reg;
      square_final_reg <= magnitude_final_reg;
      square_last_reg  <= magnitude_last_reg;
      square_row_reg   <= magnitude_row_reg;
      square_tap_reg   <= magnitude_tap_reg;
      square_i_reg     <= magnitude_i_reg * magnitude_i_reg;
      square_q_reg     <= magnitude_q_reg * magnitude_q_reg;
    end
  end

  // energy
  reg               energy_valid_reg;
  reg               energy_first_reg;
  reg               energy_final_reg;
  reg               energy_last_reg;
  reg [  ROW_W-1:0] energy_row_reg;
  reg [  TAP_W-1:0] energy_tap_reg;
  reg [POWER_W-1:0] energy_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      energy_valid_reg <= 1'b0;
    end else begin
      energy_valid_reg <= square_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (square_valid_reg) begin
      energy_first_reg <= square_first_reg;
      energy_final_reg <= square_final_reg;
      energy_last_reg <= square_last_reg;
      energy_row_reg <= square_row_reg;
      energy_tap_reg <= square_tap_reg;
      energy_reg       <= {{(POWER_W - SQUARE_W) {1'b0}}, square_i_reg} +
          {{(POWER_W - SQUARE_W) {1'b0}}, square_q_reg};
    end
  end

  // sum ring, the head cell comes back at the tail
  reg  [CELLS*SUM_W-1:0] ring_reg;
  wire [      SUM_W-1:0] ring_head = ring_reg[SUM_W-1:0];
  wire [      SUM_W-1:0] energy_wide = {{(SUM_W - POWER_W) {1'b0}}, energy_reg};
  wire [      SUM_W-1:0] sum_added = ring_head + energy_wide;
  // the first pass selects behind the adder, off its carry path
  wire [      SUM_W-1:0] sum_next = energy_first_reg ? energy_wide : sum_added;

  always @(posedge clk) begin
    if (energy_valid_reg) begin
      ring_reg <= {sum_next, ring_reg[CELLS*SUM_W-1:SUM_W]};
    end
  end

  // largest sum of the final pass, the earliest among equals
  reg sum_valid_reg;
  reg sum_first_cell_reg;
  reg sum_last_reg;
  reg [ROW_W-1:0] sum_row_reg;
  reg [TAP_W-1:0] sum_tap_reg;
  reg [SUM_W-1:0] sum_reg;
  wire first_cell = (energy_row_reg == {ROW_W{1'b0}}) && (energy_tap_reg == {TAP_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      sum_valid_reg <= 1'b0;
    end else begin
      sum_valid_reg <= energy_valid_reg & energy_final_reg;
    end
  end

  always @(posedge clk) begin
    if (energy_valid_reg && energy_final_reg) begin
      sum_first_cell_reg <= first_cell;
      sum_last_reg       <= energy_last_reg;
      sum_row_reg        <= energy_row_reg;
      sum_tap_reg        <= energy_tap_reg;
      sum_reg            <= sum_next;
    end
  end

  reg             best_done_reg;
  reg [SUM_W-1:0] best_sum_reg;
  reg [ROW_W-1:0] best_row_reg;
  reg [TAP_W-1:0] best_tap_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      best_done_reg <= 1'b0;
    end else begin
      best_done_reg <= sum_valid_reg & sum_last_reg;
    end
  end

  always @(posedge clk) begin
    if (sum_valid_reg && (sum_first_cell_reg || sum_reg > best_sum_reg)) begin
      best_sum_reg <= sum_reg;
      best_row_reg <= sum_row_reg;
      best_tap_reg <= sum_tap_reg;
    end
  end

  assign m_valid = best_done_reg;
  assign m_peak = best_sum_reg;
  assign m_row = best_row_reg;
  assign m_tap = best_tap_reg;
  assign busy    = magnitude_valid_reg | square_valid_reg | energy_valid_reg | sum_valid_reg |
      best_done_reg;

endmodule
