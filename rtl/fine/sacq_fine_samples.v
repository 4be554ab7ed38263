module sacq_fine_samples #(
    parameter BANK_W = 4,
    parameter ADDR_W = 8,
    parameter WORD_W = 128,
    parameter M_W = 5,
    parameter LAST_WORD_SAMPLES = 48,
    parameter FIFO_DEPTH = 2
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              flush,
    output wire              busy,
    input  wire              load,
    input  wire [   M_W-1:0] banks,
    input  wire              active,
    output wire              m_snap_valid,
    input  wire              m_snap_ready,
    output wire [BANK_W-1:0] m_snap_bank,
    output wire [ADDR_W-1:0] m_snap_addr,
    input  wire              s_snap_rvalid,
    input  wire [WORD_W-1:0] s_snap_rdata,
    output wire              sample_ok,
    input  wire              take,
    output wire [       1:0] sample
);

  localparam SAMPLE_W = 2;
  localparam WORD_SAMPLES = WORD_W / SAMPLE_W;
  localparam POINTER_W = $clog2(WORD_SAMPLES);
  localparam LEVEL_W = $clog2(FIFO_DEPTH + 1);
  localparam OUTSTANDING_W = LEVEL_W + 1;
  localparam [ADDR_W-1:0] LAST_ADDR = {ADDR_W{1'b1}};
  localparam integer LAST_POINTER_VALUE = WORD_SAMPLES - 1;
  localparam integer LAST_WORD_POINTER_VALUE = LAST_WORD_SAMPLES - 1;
  localparam [POINTER_W-1:0] LAST_POINTER = LAST_POINTER_VALUE[POINTER_W-1:0];
  localparam [POINTER_W-1:0] LAST_WORD_POINTER = LAST_WORD_POINTER_VALUE[POINTER_W-1:0];

  // word requests, banks 0 to M-1 in address order
  wire request_accept = m_snap_valid & m_snap_ready;
  wire [LEVEL_W-1:0] fifo_level;
  wire fifo_valid;
  wire [WORD_W-1:0] fifo_word;
  wire fifo_pop;
  // credits keep the fifo from filling, so its ready is only checked
  /* verilator lint_off UNUSEDSIGNAL */
  wire fifo_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  reg request_valid_reg;
  reg request_done_reg;
  reg [BANK_W-1:0] request_bank_reg;
  reg [ADDR_W-1:0] request_addr_reg;
  reg [OUTSTANDING_W-1:0] outstanding_reg;
  wire [OUTSTANDING_W-1:0] reserved = outstanding_reg + {{(OUTSTANDING_W - LEVEL_W) {1'b0}}, fifo_level};
  wire request_last_bank = ({1'b0, request_bank_reg} == banks - 1'b1);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      request_valid_reg <= 1'b0;
    end else if (request_valid_reg) begin
      request_valid_reg <= ~m_snap_ready;
    end else begin
      request_valid_reg <= active && !request_done_reg && (reserved < FIFO_DEPTH);
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      request_done_reg <= 1'b1;
    end else if (load) begin
      request_done_reg <= 1'b0;
    end else if (request_accept && request_addr_reg == LAST_ADDR && request_last_bank) begin
      request_done_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      request_bank_reg <= {BANK_W{1'b0}};
      request_addr_reg <= {ADDR_W{1'b0}};
    end else if (request_accept) begin
      request_addr_reg <= request_addr_reg + 1'b1;
      if (request_addr_reg == LAST_ADDR) begin
        request_bank_reg <= request_bank_reg + 1'b1;
      end
    end
  end

  // Responses of reads accepted before a flush still arrive and are dropped.
  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= {OUTSTANDING_W{1'b0}};
    end else begin
      outstanding_reg <= outstanding_reg + {{(OUTSTANDING_W - 1) {1'b0}}, request_accept} -
          {{(OUTSTANDING_W - 1) {1'b0}}, s_snap_rvalid};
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

  // sample select, the first sample of a word straight from the fifo
  reg  [   WORD_W-1:0] word_reg;
  reg                  word_valid_reg;
  reg  [POINTER_W-1:0] pointer_reg;
  reg  [   ADDR_W-1:0] word_addr_reg;
  wire [POINTER_W-1:0] word_last = (word_addr_reg == LAST_ADDR) ? LAST_WORD_POINTER : LAST_POINTER;
  wire [ SAMPLE_W-1:0] word_sample = word_reg[{pointer_reg, 1'b0}+:SAMPLE_W];

  assign fifo_pop = take & ~word_valid_reg;

  always @(posedge clk) begin
    if (!rst_n || flush || load) begin
      word_valid_reg <= 1'b0;
    end else if (take) begin
      word_valid_reg <= ~word_valid_reg | (pointer_reg != word_last);
    end
  end

  always @(posedge clk) begin
    if (load) begin
      word_addr_reg <= {ADDR_W{1'b0}};
    end else if (take && word_valid_reg && pointer_reg == word_last) begin
      word_addr_reg <= word_addr_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (fifo_pop) begin
      word_reg    <= fifo_word;
      pointer_reg <= {{(POINTER_W - 1) {1'b0}}, 1'b1};
    end else if (take) begin
      pointer_reg <= pointer_reg + 1'b1;
    end
  end

  assign sample_ok    = word_valid_reg | fifo_valid;
  assign sample       = word_valid_reg ? word_sample : fifo_word[SAMPLE_W-1:0];
  assign m_snap_valid = request_valid_reg;
  assign m_snap_bank  = request_bank_reg;
  assign m_snap_addr  = request_addr_reg;
  assign busy         = request_valid_reg | (outstanding_reg != {OUTSTANDING_W{1'b0}});

endmodule
