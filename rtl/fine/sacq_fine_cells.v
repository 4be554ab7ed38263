module sacq_fine_cells #(
    parameter TAPS = 35,
    parameter ROWS = 3,
    parameter PARALLEL = 4,
    parameter ACC_W = 18,
    parameter MIX_W = 4
) (
    input  wire                           clk,
    input  wire                           valid,
    input  wire [      TAPS+PARALLEL-2:0] line,
    input  wire [ROWS*PARALLEL*MIX_W-1:0] i_pos,
    input  wire [ROWS*PARALLEL*MIX_W-1:0] i_neg,
    input  wire [ROWS*PARALLEL*MIX_W-1:0] q_pos,
    input  wire [ROWS*PARALLEL*MIX_W-1:0] q_neg,
    input  wire                           accumulate,
    input  wire                           restart,
    input  wire                           dump,
    input  wire                           shift,
    output wire [              ACC_W-1:0] head_i,
    output wire [              ACC_W-1:0] head_q
);

  localparam CELLS = ROWS * TAPS;
  localparam GROUP_SUM_W = MIX_W + $clog2(PARALLEL);

  // Cell k = row x TAPS + tap. A group's four products are added first and
  // the sum enters the accumulator a cycle later. A dump copies every
  // accumulator into the shadow chain, which then shifts out one cell per
  // cycle while the accumulators run on from the next millisecond's first
  // group.
  wire [CELLS*ACC_W-1:0] acc_i;
  wire [CELLS*ACC_W-1:0] acc_q;

  genvar row;
  genvar tap;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_tap
        reg  [GROUP_SUM_W-1:0] group_i_reg;
        reg  [GROUP_SUM_W-1:0] group_q_reg;
        reg  [      ACC_W-1:0] acc_i_reg;
        reg  [      ACC_W-1:0] acc_q_reg;
        wire [      ACC_W-1:0] base_i = restart ? {ACC_W{1'b0}} : acc_i_reg;
        wire [      ACC_W-1:0] base_q = restart ? {ACC_W{1'b0}} : acc_q_reg;

        // sample k of the group meets line bit PARALLEL - 1 - k + tap
        always @(posedge clk) begin
          if (valid) begin
            group_i_reg <= group_sum(line[tap+:PARALLEL], i_pos[row*PARALLEL*MIX_W+:PARALLEL*MIX_W],
                                     i_neg[row*PARALLEL*MIX_W+:PARALLEL*MIX_W]);
            group_q_reg <= group_sum(line[tap+:PARALLEL], q_pos[row*PARALLEL*MIX_W+:PARALLEL*MIX_W],
                                     q_neg[row*PARALLEL*MIX_W+:PARALLEL*MIX_W]);
          end
        end

        always @(posedge clk) begin
          if (accumulate) begin
            acc_i_reg <= base_i + {{(ACC_W - GROUP_SUM_W) {group_i_reg[GROUP_SUM_W-1]}}, group_i_reg};
            acc_q_reg <= base_q + {{(ACC_W - GROUP_SUM_W) {group_q_reg[GROUP_SUM_W-1]}}, group_q_reg};
          end
        end

        assign acc_i[(row*TAPS+tap)*ACC_W+:ACC_W] = acc_i_reg;
        assign acc_q[(row*TAPS+tap)*ACC_W+:ACC_W] = acc_q_reg;
      end
    end
  endgenerate

  // chip bit 1 is the value -1; chips holds the group's PARALLEL line bits,
  // sample PARALLEL - 1 at bit 0
  function [GROUP_SUM_W-1:0] group_sum;
    input [PARALLEL-1:0] chips;
    input [PARALLEL*MIX_W-1:0] positive;
    input [PARALLEL*MIX_W-1:0] negative;
    integer k;
    reg [MIX_W-1:0] term;
    begin
      group_sum = {GROUP_SUM_W{1'b0}};
      for (k = 0; k < PARALLEL; k = k + 1) begin
        term = chips[PARALLEL-1-k] ? negative[k*MIX_W+:MIX_W] : positive[k*MIX_W+:MIX_W];
        group_sum = group_sum + {{(GROUP_SUM_W - MIX_W) {term[MIX_W-1]}}, term};
      end
    end
  endfunction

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
