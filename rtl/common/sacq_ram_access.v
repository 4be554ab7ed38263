module sacq_ram_access #(
    parameter DEPTH  = 16,
    parameter WIDTH  = 32,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              clear,
    input  wire              access,
    input  wire              write,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata,
    output wire              ram_ce,
    output wire              ram_we,
    output wire [ADDR_W-1:0] ram_addr,
    output wire [ WIDTH-1:0] ram_wdata,
    input  wire              sleep,
    output wire              awake
);

  reg              ce_reg;
  reg              we_reg;
  reg [ADDR_W-1:0] addr_reg;
  reg [ WIDTH-1:0] wdata_reg;

  always @(posedge clk) begin
    if (clear) begin
      ce_reg <= 1'b0;
    end else begin
      ce_reg <= access;
    end
  end

  // No reset here, so that a reset leaves the RAM pins where they are. Clear
  // does not stop a load, so a user keeps access low while its clear is high.
  always @(posedge clk) begin
    if (access) begin
      we_reg   <= write;
      addr_reg <= addr;
    end
    if (access && write) begin
      wdata_reg <= wdata;
    end
  end

  assign ram_ce    = ce_reg;
  assign ram_we    = we_reg;
  assign ram_addr  = addr_reg;
  assign ram_wdata = wdata_reg;

  sacq_ram_sp #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk  (clk),
      .ce   (ce_reg),
      .we   (we_reg),
      .addr (addr_reg),
      .wdata(wdata_reg),
      .rdata(rdata),
      .sleep(sleep),
      .awake(awake)
  );

endmodule
