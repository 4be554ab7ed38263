module sacq_fine_samples #(
    parameter BANK_W = 4,
    parameter ADDR_W = 8,
    parameter WORD_W = 128,
    parameter M_W = 5,
    parameter PARALLEL = 4,
    parameter LAST_WORD_SAMPLES = 48,
    parameter FIFO_DEPTH = 2
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       flush,
    output wire                       busy,
    input  wire                       load,
    input  wire [            M_W-1:0] banks,
    input  wire                       active,
    output wire                       m_snap_valid,
    input  wire                       m_snap_ready,
    output wire [         BANK_W-1:0] m_snap_bank,
    output wire [         ADDR_W-1:0] m_snap_addr,
    input  wire                       s_snap_rvalid,
    input  wire [         WORD_W-1:0] s_snap_rdata,
    output wire                       group_ok,
    input  wire                       take,
    output wire [PARALLEL*2-1:0] group
);

  localparam GROUP_W = PARALLEL * 2;
  localparam WORD_GROUPS = WORD_W / GROUP_W;
  localparam POINTER_W = $clog2(WORD_GROUPS);
  localparam LEVEL_W = $clog2(FIFO_DEPTH + 1);
  localparam CLAIM_W = LEVEL_W + 1;
  localparam [ADDR_W-1:0] LAST_ADDR = {ADDR_W{1'b1}};
  localparam integer LAST_POINTER_VALUE = WORD_GROUPS - 1;
  localparam integer LAST_WORD_POINTER_VALUE = LAST_WORD_SAMPLES / PARALLEL - 1;
  localparam [POINTER_W-1:0] LAST_POINTER = LAST_POINTER_VALUE[POINTER_W-1:0];
  localparam [POINTER_W-1:0] LAST_WORD_POINTER = LAST_WORD_POINTER_VALUE[POINTER_W-1:0];
  localparam [CLAIM_W-1:0] CLAIM_LIMIT = FIFO_DEPTH;

  // word requests, banks 0 to M-1 in address order; the address moves only
  // with a new request, so it holds while the port is idle
  wire request_accept = m_snap_valid & m_snap_ready;
  wire [LEVEL_W-1:0] fifo_level;
  wire fifo_valid;
  wire [WORD_W-1:0] fifo_word;
  wire fifo_pop;
  // the read credits keep the fifo from filling, so its ready is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire fifo_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  reg request_valid_reg;
  reg request_done_reg;
  reg [BANK_W-1:0] request_bank_reg;
  reg [ADDR_W-1:0] request_addr_reg;
  reg [BANK_W-1:0] bank_next_reg;
  reg [ADDR_W-1:0] addr_next_reg;
  reg [CLAIM_W-1:0] outstanding_reg;
  wire [CLAIM_W-1:0] claimed = outstanding_reg + {{(CLAIM_W - LEVEL_W) {1'b0}}, fifo_level} +
      {{(CLAIM_W - 1) {1'b0}}, request_valid_reg};
  wire request_waiting = request_valid_reg & ~m_snap_ready;
  wire request_new = ~request_waiting & ~flush & active & ~request_done_reg & (claimed < CLAIM_LIMIT);
  wire next_last_bank = ({1'b0, bank_next_reg} == banks - 1'b1);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      request_valid_reg <= 1'b0;
    end else begin
      request_valid_reg <= request_waiting | request_new;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      request_done_reg <= 1'b1;
    end else if (load) begin
      request_done_reg <= 1'b0;
    end else if (request_new && addr_next_reg == LAST_ADDR && next_last_bank) begin
      request_done_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || load) begin
      bank_next_reg <= {BANK_W{1'b0}};
      addr_next_reg <= {ADDR_W{1'b0}};
    end else if (request_new) begin
      addr_next_reg <= addr_next_reg + 1'b1;
      if (addr_next_reg == LAST_ADDR) begin
        bank_next_reg <= bank_next_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (request_new) begin
      request_bank_reg <= bank_next_reg;
      request_addr_reg <= addr_next_reg;
    end
  end

  // Responses of reads accepted before a flush still arrive and are dropped.
  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= {CLAIM_W{1'b0}};
    end else begin
      outstanding_reg <= outstanding_reg + {{(CLAIM_W - 1) {1'b0}}, request_accept} -
          {{(CLAIM_W - 1) {1'b0}}, s_snap_rvalid};
    end
  end

  sacq_fifo #(
      .WIDTH(WORD_W),
      .DEPTH(FIFO_DEPTH)
  ) u_word_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush | ~active),
      .s_valid(s_snap_rvalid & active),
      .s_ready(fifo_ready),
      .s_data (s_snap_rdata),
      .m_valid(fifo_valid),
      .m_ready(fifo_pop),
      .m_data (fifo_word),
      .level  (fifo_level)
  );

  // group select, the first group of a word straight from the fifo
  reg  [   WORD_W-1:0] word_reg;
  reg                  word_valid_reg;
  reg  [POINTER_W-1:0] pointer_reg;
  reg  [   ADDR_W-1:0] word_addr_reg;
  wire [POINTER_W-1:0] word_last = (word_addr_reg == LAST_ADDR) ? LAST_WORD_POINTER : LAST_POINTER;
  wire [  GROUP_W-1:0] word_group = word_reg[pointer_reg*GROUP_W+:GROUP_W];

  assign fifo_pop = take & ~word_valid_reg;

  always @(posedge clk) begin
    if (!rst_n || flush || load) begin
      word_valid_reg <= 1'b0;
    end else if (take) begin
      word_valid_reg <= ~word_valid_reg | (pointer_reg != word_last);
    end
  end

  always @(posedge clk) begin
    if (!rst_n || load) begin
      word_addr_reg <= {ADDR_W{1'b0}};
    end else if (take && word_valid_reg && pointer_reg == word_last) begin
      word_addr_reg <= word_addr_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (fifo_pop) begin
      word_reg <= fifo_word;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pointer_reg <= {POINTER_W{1'b0}};
    end else if (fifo_pop) begin
      pointer_reg <= {{(POINTER_W - 1) {1'b0}}, 1'b1};
    end else if (take) begin
      pointer_reg <= pointer_reg + 1'b1;
    end
  end

  assign group_ok     = word_valid_reg | fifo_valid;
  assign group        = word_valid_reg ? word_group : fifo_word[GROUP_W-1:0];
  assign m_snap_valid = request_valid_reg;
  assign m_snap_bank  = request_bank_reg;
  assign m_snap_addr  = request_addr_reg;
  assign busy         = request_valid_reg | (outstanding_reg != {CLAIM_W{1'b0}});

endmodule
