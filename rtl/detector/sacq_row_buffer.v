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

  // Requests are registered into each half's access registers, so a half
  // is accessed one cycle after its request and its inputs hold between
  // accesses. A write that meets a read of its half waits one cycle in that
  // half's skid register. Within a frame the halves alternate, so this only
  // happens when a frame starts one cycle after the previous one ended.
  reg  [     HALVES-1:0] skid_valid_reg;
  reg  [HALF_ADDR_W-1:0] skid_addr_reg  [0:HALVES-1];
  reg  [      WIDTH-1:0] skid_data_reg  [0:HALVES-1];
  reg  [     HALVES-1:0] ce_reg;
  reg  [     HALVES-1:0] we_reg;
  reg  [HALF_ADDR_W-1:0] addr_reg       [0:HALVES-1];
  reg  [      WIDTH-1:0] wdata_reg      [0:HALVES-1];
  wire [     HALVES-1:0] half_read;
  wire [     HALVES-1:0] half_write;
  wire [     HALVES-1:0] half_skid_load;
  wire [     HALVES-1:0] half_awake;
  wire [      WIDTH-1:0] half_rdata     [0:HALVES-1];

  wire request_open = rst_n & ~flush;

  genvar half;
  generate
    for (half = 0; half < HALVES; half = half + 1) begin : g_half
      localparam HALF_BIT = half;

      assign half_read[half] = request_open & rd_valid & (rd_index[0] == HALF_BIT[0]);
      assign half_write[half] = request_open & wr_valid & (wr_index[0] == HALF_BIT[0]);
      assign half_skid_load[half] = half_write[half] & (half_read[half] | skid_valid_reg[half]);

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

      // access registers, read first, then the skid, then a new write
      always @(posedge clk) begin
        if (!rst_n || flush) begin
          ce_reg[half] <= 1'b0;
        end else begin
          ce_reg[half] <= half_read[half] | half_write[half] | skid_valid_reg[half];
        end
      end

      always @(posedge clk) begin
        if (half_read[half]) begin
          we_reg[half]   <= 1'b0;
          addr_reg[half] <= rd_index[INDEX_W-1:1];
        end else if (request_open && skid_valid_reg[half]) begin
          we_reg[half]    <= 1'b1;
          addr_reg[half]  <= skid_addr_reg[half];
          wdata_reg[half] <= skid_data_reg[half];
        end else if (half_write[half]) begin
          we_reg[half]    <= 1'b1;
          addr_reg[half]  <= wr_index[INDEX_W-1:1];
          wdata_reg[half] <= wr_data;
        end
      end

      sacq_ram_sp #(
          .DEPTH(HALF_DEPTH),
          .WIDTH(WIDTH)
      ) u_ram (
          .clk  (clk),
          .ce   (ce_reg[half]),
          .we   (we_reg[half]),
          .addr (addr_reg[half]),
          .wdata(wdata_reg[half]),
          .rdata(half_rdata[half]),
          .sleep(sleep),
          .awake(half_awake[half])
      );
    end
  endgenerate

  // read data select
  wire read_access = |(ce_reg & ~we_reg);
  reg  read_pending_reg;
  reg  read_half_reg;
  reg  read_half_late_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_pending_reg <= 1'b0;
    end else begin
      read_pending_reg <= read_access;
    end
  end

  always @(posedge clk) begin
    if (read_access) begin
      read_half_reg <= ce_reg[1] & ~we_reg[1];
    end
    if (read_pending_reg) begin
      read_half_late_reg <= read_half_reg;
    end
  end

  assign rd_data = read_half_late_reg ? half_rdata[1] : half_rdata[0];
  assign awake   = &half_awake;
  assign busy    = |(skid_valid_reg | ce_reg);

endmodule
