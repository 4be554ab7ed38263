module sacq_async_fifo #(
    parameter WIDTH  = 32,
    parameter ADDR_W = 5
) (
    input  wire             wr_clk,
    input  wire             wr_rst_n,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    input  wire             rd_clk,
    input  wire             rd_gclk,
    input  wire             rd_rst_n,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data,
    output wire [ ADDR_W:0] rd_level
);

  localparam DEPTH = 1 << ADDR_W;
  localparam PTR_W = ADDR_W + 1;

  reg  [PTR_W-1:0] wr_bin_reg;
  reg  [PTR_W-1:0] wr_gray_reg;
  reg              wr_full_reg;
  wire [PTR_W-1:0] rd_gray_sync;
  reg  [PTR_W-1:0] rd_bin_reg;
  reg  [PTR_W-1:0] rd_gray_reg;
  wire [PTR_W-1:0] wr_gray_sync;
  wire [PTR_W-1:0] wr_bin_sync;

  // write side
  wire             push = s_valid & ~wr_full_reg;
  wire [PTR_W-1:0] wr_bin_next = wr_bin_reg + {{(PTR_W - 1) {1'b0}}, push};
  wire [PTR_W-1:0] wr_gray_next = wr_bin_next ^ (wr_bin_next >> 1);
  wire [PTR_W-1:0] full_gray = rd_gray_sync ^ {2'b11, {(PTR_W - 2) {1'b0}}};

  always @(posedge wr_clk) begin
    if (!wr_rst_n) begin
      wr_bin_reg  <= {PTR_W{1'b0}};
      wr_gray_reg <= {PTR_W{1'b0}};
      wr_full_reg <= 1'b0;
    end else begin
      wr_bin_reg  <= wr_bin_next;
      wr_gray_reg <= wr_gray_next;
      wr_full_reg <= (wr_gray_next == full_gray);
    end
  end

  // storage, no reset
  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge wr_clk) begin
    if (push) begin
      mem[wr_bin_reg[ADDR_W-1:0]] <= s_data;
    end
  end

  // The front end can offer a word in the cycle its crossing enters reset, so
  // ready drops for reset as well as for full.
  assign s_ready = ~wr_full_reg & wr_rst_n;

  sacq_sync #(
      .WIDTH (PTR_W),
      .STAGES(2)
  ) u_rd_gray_sync (
      .clk  (wr_clk),
      .rst_n(wr_rst_n),
      .d    (rd_gray_reg),
      .q    (rd_gray_sync)
  );

  // write pointer into the read clock, free running so that the level is
  // current while the read pointer's clock is stopped
  sacq_sync #(
      .WIDTH (PTR_W),
      .STAGES(2)
  ) u_wr_gray_sync (
      .clk  (rd_clk),
      .rst_n(rd_rst_n),
      .d    (wr_gray_reg),
      .q    (wr_gray_sync)
  );

  // gray to binary
  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < PTR_W; bit_index = bit_index + 1) begin : g_gray_to_bin
      assign wr_bin_sync[bit_index] = ^wr_gray_sync[PTR_W-1:bit_index];
    end
  endgenerate

  // read side
  // The read pointer runs on rd_gclk, so m_ready may be high only in cycles
  // where rd_gclk has an edge. Empty and level are taken from the two
  // pointers without a register, which keeps them right in the first cycle
  // after the gated clock starts again.
  wire             pop = m_ready & m_valid;
  wire [PTR_W-1:0] rd_bin_next = rd_bin_reg + {{(PTR_W - 1) {1'b0}}, pop};
  wire [PTR_W-1:0] rd_gray_next = rd_bin_next ^ (rd_bin_next >> 1);

  always @(posedge rd_gclk) begin
    if (!rd_rst_n) begin
      rd_bin_reg  <= {PTR_W{1'b0}};
      rd_gray_reg <= {PTR_W{1'b0}};
    end else begin
      rd_bin_reg  <= rd_bin_next;
      rd_gray_reg <= rd_gray_next;
    end
  end

  // While the fifo is empty the output shows the last word popped, so m_data
  // holds between words. The writer reaches that slot again only after
  // filling every other one, which the read side sees long before.
  wire [ADDR_W-1:0] rd_index = rd_bin_reg[ADDR_W-1:0] - {{(ADDR_W - 1) {1'b0}}, !m_valid};

  assign m_valid  = (wr_gray_sync != rd_gray_reg);
  assign m_data   = mem[rd_index];
  assign rd_level = wr_bin_sync - rd_bin_reg;

endmodule
