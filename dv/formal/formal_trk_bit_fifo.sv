module formal_trk_bit_fifo (
    input wire             fe_clk,
    input wire             fe_rst_n,
    input wire [     11:0] push_valid,
    input wire [     11:0] push_bit,
    input wire [12*16-1:0] push_index,
    input wire             pop,
    input wire [      5:0] threshold
);

  // reset in the first cycle
  /* verilator lint_off PROCASSINIT */
  reg started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge fe_clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) begin
      assume (!fe_rst_n);
    end
  end

  // outputs are checked by the bound properties
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] head;
  wire [ 5:0] level;
  wire        empty;
  wire        level_event;
  wire [ 3:0] dropped;
  /* verilator lint_on UNUSEDSIGNAL */

  sacq_trk_bit_fifo dut (
      .fe_clk     (fe_clk),
      .fe_rst_n   (fe_rst_n),
      .push_valid (push_valid),
      .push_bit   (push_bit),
      .push_index (push_index),
      .pop        (pop),
      .threshold  (threshold),
      .head       (head),
      .level      (level),
      .empty      (empty),
      .level_event(level_event),
      .dropped    (dropped)
  );

endmodule
