module sacq_fft_delay_checker #(
    parameter ADDR_W = 7,
    parameter WORD_W = 64
) (
    input wire              clk,
    input wire              ram_access,
    input wire              ram_write,
    input wire [ADDR_W-1:0] ram_addr,
    input wire [WORD_W-1:0] ram_wdata
);

  // The first edge is skipped by an initial value, and the inputs are
  // compared with ===, so inputs that stay unknown from power-up also hold.
  /* verilator lint_off PROCASSINIT */
  logic              sampled = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic              write_past;
  logic [ADDR_W-1:0] addr_past;
  logic [WORD_W-1:0] wdata_past;

  always @(posedge clk) begin
    sampled    <= 1'b1;
    write_past <= ram_write;
    addr_past  <= ram_addr;
    wdata_past <= ram_wdata;
  end

  // verilog_format: off
  // RAM inputs move only with an access, write data only with a write
  a_ram_control_held :
  assert property (@(posedge clk) sampled && !ram_access |-> ram_write === write_past && ram_addr === addr_past)
  else $error("fft delay line RAM we or addr moved without an access");

  a_ram_wdata_held :
  assert property (@(posedge clk) sampled && !(ram_access && ram_write) |-> ram_wdata === wdata_past)
  else $error("fft delay line RAM wdata moved without a write");
  // verilog_format: on

endmodule

bind sacq_fft_delay_ram sacq_fft_delay_checker #(
    .ADDR_W(ADDR_W),
    .WORD_W(WORD_W)
) u_delay_checker (
    .clk       (clk),
    .ram_access(ram_access),
    .ram_write (ram_write),
    .ram_addr  (ram_addr),
    .ram_wdata (ram_wdata)
);
