module sacq_fine_cells #(
    parameter TAPS  = 35,
    parameter ROWS  = 3,
    parameter ACC_W = 18,
    parameter MIX_W = 4
) (
    input  wire                  clk,
    input  wire                  clear,
    input  wire                  valid,
    input  wire [      TAPS-1:0] line,
    input  wire [ROWS*MIX_W-1:0] i_pos,
    input  wire [ROWS*MIX_W-1:0] i_neg,
    input  wire [ROWS*MIX_W-1:0] q_pos,
    input  wire [ROWS*MIX_W-1:0] q_neg,
    input  wire                  dump,
    input  wire                  shift,
    output wire [     ACC_W-1:0] head_i,
    output wire [     ACC_W-1:0] head_q
);

  localparam CELLS = ROWS * TAPS;

  // Cell k = row x TAPS + tap. A dump copies every accumulator into the
  // shadow chain and restarts it, and the chain then shifts out one cell
  // per cycle while the accumulators run on.
  wire [CELLS*ACC_W-1:0] acc_i;
  wire [CELLS*ACC_W-1:0] acc_q;
  wire                   restart = clear | dump;

  genvar row;
  genvar tap;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      wire [MIX_W-1:0] row_i_pos = i_pos[row*MIX_W+:MIX_W];
      wire [MIX_W-1:0] row_i_neg = i_neg[row*MIX_W+:MIX_W];
      wire [MIX_W-1:0] row_q_pos = q_pos[row*MIX_W+:MIX_W];
      wire [MIX_W-1:0] row_q_neg = q_neg[row*MIX_W+:MIX_W];

      for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_tap
        reg  [ACC_W-1:0] acc_i_reg;
        reg  [ACC_W-1:0] acc_q_reg;

        // chip bit 1 is the value -1
        wire [MIX_W-1:0] term_i = line[tap] ? row_i_neg : row_i_pos;
        wire [MIX_W-1:0] term_q = line[tap] ? row_q_neg : row_q_pos;
        wire [ACC_W-1:0] base_i = restart ? {ACC_W{1'b0}} : acc_i_reg;
        wire [ACC_W-1:0] base_q = restart ? {ACC_W{1'b0}} : acc_q_reg;

        always @(posedge clk) begin
          if (valid) begin
            acc_i_reg <= base_i + {{(ACC_W - MIX_W) {term_i[MIX_W-1]}}, term_i};
            acc_q_reg <= base_q + {{(ACC_W - MIX_W) {term_q[MIX_W-1]}}, term_q};
          end else if (restart) begin
            acc_i_reg <= {ACC_W{1'b0}};
            acc_q_reg <= {ACC_W{1'b0}};
          end
        end

        assign acc_i[(row*TAPS+tap)*ACC_W+:ACC_W] = acc_i_reg;
        assign acc_q[(row*TAPS+tap)*ACC_W+:ACC_W] = acc_q_reg;
      end
    end
  endgenerate

  // shadow chain, cell 0 at the head
  reg [CELLS*ACC_W-1:0] shadow_i_reg;
  reg [CELLS*ACC_W-1:0] shadow_q_reg;

  always @(posedge clk) begin
    if (dump) begin
      shadow_i_reg <= acc_i;
      shadow_q_reg <= acc_q;
    end else if (shift) begin
      shadow_i_reg <= {{ACC_W{1'b0}}, shadow_i_reg[CELLS*ACC_W-1:ACC_W]};
      shadow_q_reg <= {{ACC_W{1'b0}}, shadow_q_reg[CELLS*ACC_W-1:ACC_W]};
    end
  end

  assign head_i = shadow_i_reg[ACC_W-1:0];
  assign head_q = shadow_q_reg[ACC_W-1:0];

endmodule
