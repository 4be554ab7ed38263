// The access registers of one RAM apply the access presented in the cycle
// before: the enable follows the access unless clear was high, and the write
// enable, address and write data are those of that access. The RAM is
// enabled only while it is awake.
module sacq_ram_access_props #(
    parameter ADDR_W = 4,
    parameter WIDTH  = 32
) (
    input wire              clk,
    input wire              clear,
    input wire              access,
    input wire              write,
    input wire [ADDR_W-1:0] addr,
    input wire [ WIDTH-1:0] wdata,
    input wire              ram_ce,
    input wire              ram_we,
    input wire [ADDR_W-1:0] ram_addr,
    input wire [ WIDTH-1:0] ram_wdata,
    input wire              awake
);

  reg              expected_ce;
  reg              expected_we;
  reg [ADDR_W-1:0] expected_addr;
  reg [ WIDTH-1:0] expected_wdata;

  // The users hold clear in the first cycle, so the properties are off until
  // these registers have seen one cycle.
  always @(posedge clk) begin
    expected_ce    <= !clear && access;
    expected_we    <= write;
    expected_addr  <= addr;
    expected_wdata <= wdata;
  end

  a_ram_access_enable :
  assert property (@(posedge clk) disable iff (clear)
      ram_ce == expected_ce && (!ram_ce || ram_we == expected_we));

  a_ram_access_addr :
  assert property (@(posedge clk) disable iff (clear) !ram_ce || ram_addr == expected_addr);

  a_ram_access_wdata :
  assert property (@(posedge clk) disable iff (clear)
      !(ram_ce && ram_we) || ram_wdata == expected_wdata);

  a_ram_access_awake :
  assert property (@(posedge clk) disable iff (clear) !ram_ce || awake);

endmodule

bind sacq_ram_access sacq_ram_access_props #(
    .ADDR_W(ADDR_W),
    .WIDTH (WIDTH)
) u_ram_access_props (
    .clk      (clk),
    .clear    (clear),
    .access   (access),
    .write    (write),
    .addr     (addr),
    .wdata    (wdata),
    .ram_ce   (ce_reg),
    .ram_we   (we_reg),
    .ram_addr (addr_reg),
    .ram_wdata(wdata_reg),
    .awake    (awake)
);
