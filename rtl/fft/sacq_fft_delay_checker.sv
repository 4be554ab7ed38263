module sacq_fft_delay_checker #(
    parameter ADDR_W = 7,
    parameter WORD_W = 64
) (
    input wire              clk,
    input wire              rst_n,
    input wire              ram_access,
    input wire              ram_write,
    input wire [ADDR_W-1:0] ram_addr,
    input wire [WORD_W-1:0] ram_wdata
);

  // verilog_format: off
  // RAM inputs hold between accesses, from the second cycle out of reset
  a_ram_inputs_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && !ram_access && !$past(ram_access) |-> $stable({ram_write, ram_addr, ram_wdata}))
  else $error("fft delay line RAM inputs changed between accesses");
  // verilog_format: on

endmodule

bind sacq_fft_delay_ram sacq_fft_delay_checker #(
    .ADDR_W(ADDR_W),
    .WORD_W(WORD_W)
) u_delay_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .ram_access(ram_access),
    .ram_write (ram_write),
    .ram_addr  (ram_addr),
    .ram_wdata (word_reg)
);
