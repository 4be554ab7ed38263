module sacq_trk_bit_fifo (
    input  wire             fe_clk,
    input  wire             fe_rst_n,
    input  wire [     11:0] push_valid,
    input  wire [     11:0] push_bit,
    input  wire [12*16-1:0] push_index,
    input  wire             pop,
    input  wire [      5:0] threshold,
    output wire [     31:0] head,
    output wire [      5:0] level,
    output wire             empty,
    output wire             level_event,
    output wire [      3:0] dropped
);

  `include "sacq_trk_defs.vh"

  localparam integer CH = TRK_CHANNELS;
  localparam integer PTR_W = BIT_FIFO_LEVEL_W - 1;
  localparam integer RANK_W = 4;
  localparam integer STORED_W = TRK_CHANNEL_W + 1 + BIT_INDEX_W;
  localparam integer DEPTH_VALUE = BIT_FIFO_DEPTH;
  localparam [BIT_FIFO_LEVEL_W-1:0] FULL_LEVEL = DEPTH_VALUE[BIT_FIFO_LEVEL_W-1:0];

  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [BIT_FIFO_LEVEL_W-1:0] level_reg;
  wire [BIT_FIFO_DEPTH*STORED_W-1:0] entries;

  // pop first, so a full fifo still takes one entry in the cycle of a pop
  wire popped = pop && (level_reg != {BIT_FIFO_LEVEL_W{1'b0}});
  wire [BIT_FIFO_LEVEL_W-1:0] space = FULL_LEVEL - level_reg + {{(BIT_FIFO_LEVEL_W - 1) {1'b0}}, popped};

  // Each channel's entry goes to the slot after those of the lower channels
  // of the same cycle, and is kept while that rank is below the free space.
  reg [CH*RANK_W-1:0] rank;
  reg [CH-1:0] accepted;
  reg [RANK_W-1:0] offered_count;
  reg [RANK_W-1:0] accepted_count;
  integer channel;

  always @(*) begin
    offered_count  = {RANK_W{1'b0}};
    accepted_count = {RANK_W{1'b0}};
    for (channel = 0; channel < CH; channel = channel + 1) begin
      rank[channel*RANK_W+:RANK_W] = offered_count;
      accepted[channel] = push_valid[channel] &&
          ({{(BIT_FIFO_LEVEL_W - RANK_W) {1'b0}}, offered_count} < space);
      offered_count = offered_count + {{(RANK_W - 1) {1'b0}}, push_valid[channel]};
      accepted_count = accepted_count + {{(RANK_W - 1) {1'b0}}, accepted[channel]};
    end
  end

  wire [BIT_FIFO_LEVEL_W-1:0] level_next = level_reg - {{(BIT_FIFO_LEVEL_W - 1) {1'b0}}, popped} +
      {{(BIT_FIFO_LEVEL_W - RANK_W) {1'b0}}, accepted_count};

  always @(posedge fe_clk) begin
    if (!fe_rst_n) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      level_reg  <= {BIT_FIFO_LEVEL_W{1'b0}};
    end else begin
      wr_ptr_reg <= wr_ptr_reg + accepted_count;
      rd_ptr_reg <= rd_ptr_reg + {{(PTR_W - 1) {1'b0}}, popped};
      level_reg  <= level_next;
    end
  end

  // storage, no reset
  genvar slot;
  generate
    for (slot = 0; slot < BIT_FIFO_DEPTH; slot = slot + 1) begin : g_slot
      localparam [PTR_W-1:0] SLOT_INDEX = slot;

      reg                    write;
      reg     [STORED_W-1:0] data;
      reg     [STORED_W-1:0] entry_reg;
      integer                source;

      always @(*) begin
        write = 1'b0;
        data  = {STORED_W{1'b0}};
        for (source = 0; source < CH; source = source + 1) begin
          if (accepted[source] && (wr_ptr_reg + rank[source*RANK_W+:RANK_W] == SLOT_INDEX)) begin
            write = 1'b1;
            data = {
              push_index[source*BIT_INDEX_W+:BIT_INDEX_W],
              push_bit[source],
              source[TRK_CHANNEL_W-1:0]
            };
          end
        end
      end

      always @(posedge fe_clk) begin
        if (write) begin
          entry_reg <= data;
        end
      end

      assign entries[slot*STORED_W+:STORED_W] = entry_reg;
    end
  endgenerate

  wire [STORED_W-1:0] head_entry = entries[rd_ptr_reg*STORED_W+:STORED_W];

  assign empty = (level_reg == {BIT_FIFO_LEVEL_W{1'b0}});
  assign head = empty ? {ENTRY_W{1'b0}} : {
    head_entry[STORED_W-1-:BIT_INDEX_W],
    {(ENTRY_INDEX_LSB - ENTRY_BIT - 1) {1'b0}},
    head_entry[ENTRY_BIT],
    head_entry[TRK_CHANNEL_W-1:0]
  };
  assign level = level_reg;
  assign level_event = (accepted_count != {RANK_W{1'b0}}) && (level_next >= threshold);
  assign dropped = offered_count - accepted_count;

endmodule
