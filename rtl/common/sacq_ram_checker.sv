module sacq_ram_checker #(
    parameter ADDR_W = 4,
    parameter WIDTH  = 32
) (
    input wire              clk,
    input wire              ce,
    input wire              we,
    input wire [ADDR_W-1:0] addr,
    input wire [ WIDTH-1:0] wdata,
    input wire              awake
);

  // The wrapper has no reset, so the first edge is skipped by an initial
  // value, because the users' access registers are cleared only by it. A user
  // that does not hold its inputs fails in every idle cycle, so only the first
  // failure of each property is printed.
  /* verilator lint_off PROCASSINIT */
  logic              sampled = 1'b0;
  int unsigned       control_failures = 0;
  int unsigned       wdata_failures = 0;
  /* verilator lint_on PROCASSINIT */

  // inputs at the previous edge
  logic              we_past;
  logic [ADDR_W-1:0] addr_past;
  logic [ WIDTH-1:0] wdata_past;

  always @(posedge clk) begin
    sampled    <= 1'b1;
    we_past    <= we;
    addr_past  <= addr;
    wdata_past <= wdata;
  end

  // verilog_format: off
  // access only while awake
  a_access_awake :
  assert property (@(posedge clk) sampled && ce |-> awake)
  else $error("ram accessed while not awake");

  // known controls on access
  a_access_known :
  assert property (@(posedge clk) sampled && ce |-> !$isunknown({we, addr}))
  else $error("ram access with unknown we or addr");

  // Inputs hold outside their accesses. The values are compared with ===,
  // so an input that has stayed unknown since power-up also holds.
  a_hold_control :
  assert property (@(posedge clk) sampled && !ce |-> we === we_past && addr === addr_past)
  else begin
    if (control_failures == 0) begin
      $error("ram we or addr moved without an access (we %b to %b, addr 'h%0h to 'h%0h)", we_past,
             we, addr_past, addr);
    end
    control_failures++;
  end

  a_hold_wdata :
  assert property (@(posedge clk) sampled && !(ce && we) |-> wdata === wdata_past)
  else begin
    if (wdata_failures == 0) begin
      $error("ram wdata moved without a write (ce %b we %b)", ce, we);
    end
    wdata_failures++;
  end

  final begin
    if (control_failures + wdata_failures > 1) begin
      $display("%m: %0d we or addr and %0d wdata hold failures", control_failures, wdata_failures);
    end
  end

  // verilog_format: on

endmodule

bind sacq_ram_sp sacq_ram_checker #(
    .ADDR_W(ADDR_W),
    .WIDTH (WIDTH)
) u_ram_checker (
    .clk  (clk),
    .ce   (ce),
    .we   (we),
    .addr (addr),
    .wdata(wdata),
    .awake(awake)
);
