module sacq_fifo #(
    parameter WIDTH   = 32,
    parameter DEPTH   = 4,
    parameter LEVEL_W = $clog2(DEPTH + 1)
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               flush,
    input  wire               s_valid,
    output wire               s_ready,
    input  wire [  WIDTH-1:0] s_data,
    output wire               m_valid,
    input  wire               m_ready,
    output wire [  WIDTH-1:0] m_data,
    output wire [LEVEL_W-1:0] level
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [PTR_W-1:0] LAST_ENTRY = LAST_INDEX[PTR_W-1:0];
  localparam [LEVEL_W-1:0] LAST_LEVEL = LAST_INDEX[LEVEL_W-1:0];
  localparam integer ONE_VALUE = 1;
  localparam [LEVEL_W-1:0] ONE_LEVEL = ONE_VALUE[LEVEL_W-1:0];


  reg  [  PTR_W-1:0] wr_ptr_reg;
  reg  [  PTR_W-1:0] rd_ptr_reg;
  reg  [LEVEL_W-1:0] level_reg;
  reg                full_reg;
  reg                empty_reg;

  wire               push = s_valid & ~full_reg;
  wire               pop = m_ready & ~empty_reg;
  wire [  PTR_W-1:0] wr_ptr_next;
  wire [  PTR_W-1:0] rd_ptr_next;
  reg  [LEVEL_W-1:0] level_next;

  // pointers wrap at DEPTH, which need not be a power of two
  assign wr_ptr_next = !push ? wr_ptr_reg :
      (wr_ptr_reg == LAST_ENTRY) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
  assign rd_ptr_next = !pop ? rd_ptr_reg :
      (rd_ptr_reg == LAST_ENTRY) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;

  always @(*) begin
    case ({
      push, pop
    })
      2'b10:   level_next = level_reg + 1'b1;
      2'b01:   level_next = level_reg - 1'b1;
      default: level_next = level_reg;
    endcase
  end

  // The flags compare the held level, so a late push or pop only selects
  // between them and never runs through the level adder.
  wire almost_full = level_reg == LAST_LEVEL;
  wire almost_empty = level_reg == ONE_LEVEL;
  wire full_next = (push && !pop) ? almost_full : (pop && !push) ? 1'b0 : full_reg;
  wire empty_next = (pop && !push) ? almost_empty : (push && !pop) ? 1'b0 : empty_reg;

  // storage, no reset
  // rounded up to a power of two, so no pointer value reads past the end
  reg [WIDTH-1:0] mem[0:(1 << PTR_W)-1];

  always @(posedge clk) begin
    if (push) begin
      mem[wr_ptr_reg] <= s_data;
    end
  end

  // A flush empties the fifo and also drops a word pushed in the same cycle.
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      level_reg  <= {LEVEL_W{1'b0}};
      full_reg   <= 1'b0;
      empty_reg  <= 1'b1;
    end else begin
      wr_ptr_reg <= wr_ptr_next;
      rd_ptr_reg <= rd_ptr_next;
      level_reg  <= level_next;
      full_reg   <= full_next;
      empty_reg  <= empty_next;
    end
  end

  // A read response can still arrive after its reader is flushed, so ready
  // drops for reset and flush as well as for full.
  assign s_ready = ~full_reg & ~flush & rst_n;
  assign m_valid = ~empty_reg;
  assign m_data  = mem[rd_ptr_reg];
  assign level   = level_reg;

endmodule
