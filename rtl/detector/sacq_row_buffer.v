module sacq_row_buffer #(
    parameter INDEX_W = 11,
    parameter WIDTH   = 28
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               flush,
    input  wire               sleep,
    output wire               awake,
    output wire               busy,
    input  wire               rd_valid,
    input  wire [INDEX_W-1:0] rd_index,
    output wire [  WIDTH-1:0] rd_data,
    input  wire               wr_valid,
    input  wire [INDEX_W-1:0] wr_index,
    input  wire [  WIDTH-1:0] wr_data
);

  localparam HALVES = 2;
  localparam HALF_ADDR_W = INDEX_W - 1;
  localparam HALF_DEPTH = 1 << HALF_ADDR_W;

  // A write that meets a read of its half waits one cycle in that half's
  // skid register. Within a frame the halves alternate, so this only happens
  // when a frame starts one cycle after the previous one ended.
  reg  [     HALVES-1:0] skid_valid_reg;
  reg  [HALF_ADDR_W-1:0] skid_addr_reg  [0:HALVES-1];
  reg  [      WIDTH-1:0] skid_data_reg  [0:HALVES-1];
  wire [     HALVES-1:0] half_read;
  wire [     HALVES-1:0] half_write;
  wire [     HALVES-1:0] half_skid_load;
  wire [     HALVES-1:0] half_awake;
  wire [      WIDTH-1:0] half_rdata     [0:HALVES-1];

  genvar half;
  generate
    for (half = 0; half < HALVES; half = half + 1) begin : g_half
      localparam HALF_BIT = half;

      wire                   ram_ce;
      wire                   ram_we;
      wire [HALF_ADDR_W-1:0] ram_addr;
      wire [      WIDTH-1:0] ram_wdata;

      assign half_read[half] = rd_valid & (rd_index[0] == HALF_BIT[0]);
      assign half_write[half] = wr_valid & (wr_index[0] == HALF_BIT[0]);
      assign half_skid_load[half] = half_write[half] & (half_read[half] | skid_valid_reg[half]);

      // the request registers hold random values until the first reset edge
      assign ram_ce = rst_n & (half_read[half] | half_write[half] | skid_valid_reg[half]);
      assign ram_we = ~half_read[half];
      assign ram_addr = half_read[half] ? rd_index[INDEX_W-1:1] :
          skid_valid_reg[half] ? skid_addr_reg[half] : wr_index[INDEX_W-1:1];
      assign ram_wdata = skid_valid_reg[half] ? skid_data_reg[half] : wr_data;

      // skid register
      always @(posedge clk) begin
        if (!rst_n || flush) begin
          skid_valid_reg[half] <= 1'b0;
        end else begin
          skid_valid_reg[half] <= half_skid_load[half] | (skid_valid_reg[half] & half_read[half]);
        end
      end

      always @(posedge clk) begin
        if (half_skid_load[half]) begin
          skid_addr_reg[half] <= wr_index[INDEX_W-1:1];
          skid_data_reg[half] <= wr_data;
        end
      end

      sacq_ram_sp #(
          .DEPTH(HALF_DEPTH),
          .WIDTH(WIDTH)
      ) u_ram (
          .clk  (clk),
          .ce   (ram_ce),
          .we   (ram_we),
          .addr (ram_addr),
          .wdata(ram_wdata),
          .rdata(half_rdata[half]),
          .sleep(sleep),
          .awake(half_awake[half])
      );
    end
  endgenerate

  // read data select
  reg read_pending_reg;
  reg read_half_reg;
  reg read_half_late_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_pending_reg <= 1'b0;
    end else begin
      read_pending_reg <= rd_valid;
    end
  end

  always @(posedge clk) begin
    if (rd_valid) begin
      read_half_reg <= rd_index[0];
    end
    if (read_pending_reg) begin
      read_half_late_reg <= read_half_reg;
    end
  end

  assign rd_data = read_half_late_reg ? half_rdata[1] : half_rdata[0];
  assign awake   = &half_awake;
  assign busy    = |skid_valid_reg;

endmodule
