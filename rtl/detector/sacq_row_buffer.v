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
  wire [     HALVES-1:0] half_read;
  wire [     HALVES-1:0] half_write;
  wire [     HALVES-1:0] half_skid_load;
  wire [     HALVES-1:0] half_awake;
  wire [     HALVES-1:0] half_ce;
  wire [     HALVES-1:0] half_we;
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
      wire access = half_read[half] | half_write[half] | (request_open & skid_valid_reg[half]);
      wire [HALF_ADDR_W-1:0] access_addr = half_read[half] ? rd_index[INDEX_W-1:1] :
          skid_valid_reg[half] ? skid_addr_reg[half] : wr_index[INDEX_W-1:1];
      wire [WIDTH-1:0] access_wdata = skid_valid_reg[half] ? skid_data_reg[half] : wr_data;

      /* verilator lint_off PINCONNECTEMPTY */
      sacq_ram_access #(
          .DEPTH(HALF_DEPTH),
          .WIDTH(WIDTH)
      ) u_ram (
          .clk      (clk),
          .clear    (!request_open),
          .access   (access),
          .write    (!half_read[half]),
          .addr     (access_addr),
          .wdata    (access_wdata),
          .rdata    (half_rdata[half]),
          .ram_ce   (half_ce[half]),
          .ram_we   (half_we[half]),
          .ram_addr (),
          .ram_wdata(),
          .sleep    (sleep),
          .awake    (half_awake[half])
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  endgenerate

  // read data select
  wire read_access = |(half_ce & ~half_we);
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
      read_half_reg <= half_ce[1] & ~half_we[1];
    end
    if (read_pending_reg) begin
      read_half_late_reg <= read_half_reg;
    end
  end

  assign rd_data = read_half_late_reg ? half_rdata[1] : half_rdata[0];
  assign awake   = &half_awake;
  assign busy    = |(skid_valid_reg | half_ce);

endmodule
