module sacq_ram_checker #(
    parameter ADDR_W = 4
) (
    input wire              clk,
    input wire              ce,
    input wire              we,
    input wire [ADDR_W-1:0] addr,
    input wire              awake
);

  // verilog_format: off
  // access only while awake
  a_access_awake :
  assert property (@(posedge clk) ce |-> awake)
  else $error("ram accessed while not awake");

  // known controls on access
  a_access_known :
  assert property (@(posedge clk) ce |-> !$isunknown({we, addr}))
  else $error("ram access with unknown we or addr");

  // verilog_format: on

endmodule

bind sacq_ram_sp sacq_ram_checker #(
    .ADDR_W(ADDR_W)
) u_ram_checker (
    .clk  (clk),
    .ce   (ce),
    .we   (we),
    .addr (addr),
    .awake(awake)
);
