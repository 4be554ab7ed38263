module sacq_capture_fe (
    input  wire        fe_clk,
    input  wire        fe_gclk,
    input  wire        fe_rst_n,
    input  wire        crossing_rst_n,
    input  wire        force_enable,
    input  wire [ 1:0] fe_sample,
    input  wire        cap_req,
    input  wire [ 4:0] cap_len,
    output wire        cap_ack,
    output wire        overflow,
    output wire [63:0] start_count,
    output wire        m_valid,
    input  wire        m_ready,
    output wire [31:0] m_data,
    output wire        fe_enable,
    output wire        fe_valid
);

  `include "sacq_defs.vh"

  localparam COUNT_W = 64;
  localparam LEN_W = 5;
  localparam SAMPLE_INDEX_W = 4;
  localparam WORD_INDEX_W = 10;
  localparam PACK_W = FIFO_WORD_W - SAMPLE_W;
  localparam integer LAST_SAMPLE_INDEX = FIFO_WORD_SAMPLES - 1;
  localparam integer LAST_WORD_INDEX = FIFO_WORDS_PER_MS - 1;
  localparam [SAMPLE_INDEX_W-1:0] LAST_SAMPLE = LAST_SAMPLE_INDEX[SAMPLE_INDEX_W-1:0];
  localparam [WORD_INDEX_W-1:0] LAST_WORD = LAST_WORD_INDEX[WORD_INDEX_W-1:0];

  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_CAPTURE = 2'd1;
  localparam [1:0] STATE_WAIT = 2'd2;

  // always-on control on fe_clk
  wire [       COUNT_W-1:0] sample_count;
  reg  [               1:0] state_reg;
  reg  [               1:0] state_next;
  reg                       ack_reg;
  reg                       overflow_reg;
  reg  [         LEN_W-1:0] len_reg;
  reg  [SAMPLE_INDEX_W-1:0] sample_index_reg;
  reg  [  WORD_INDEX_W-1:0] word_index_reg;
  reg  [         LEN_W-1:0] ms_index_reg;
  reg  [       COUNT_W-1:0] start_count_reg;
  reg                       req_late_reg;
  wire                      req_ahead;
  wire                      req_seen;

  // packing datapath on fe_gclk
  reg  [        PACK_W-1:0] shift_reg;
  reg  [   FIFO_WORD_W-1:0] word_reg;
  reg                       word_valid_reg;

  // sample counter
  sacq_sample_counter u_counter (
      .fe_clk  (fe_clk),
      .fe_rst_n(fe_rst_n),
      .count   (sample_count)
  );

  // request from the core
  sacq_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_req_sync (
      .clk  (fe_clk),
      .rst_n(crossing_rst_n),
      .d    (cap_req),
      .q    (req_ahead)
  );

  // The request is seen to fall one edge after the synchronizer, so that
  // req_ahead tells whether a word packed now will still be pushed.
  always @(posedge fe_clk) begin
    if (!crossing_rst_n) begin
      req_late_reg <= 1'b0;
    end else begin
      req_late_reg <= req_ahead;
    end
  end

  assign req_seen = req_ahead || req_late_reg;

  // capture control
  wire start = (state_reg == STATE_IDLE) && req_seen;
  wire capturing = (state_reg == STATE_CAPTURE) && req_seen;
  wire take_sample = start || capturing;
  wire word_end = capturing && (sample_index_reg == LAST_SAMPLE);
  wire ms_end = word_end && (word_index_reg == LAST_WORD);
  wire capture_end = ms_end && ({1'b0, ms_index_reg} + 1'b1 == {1'b0, len_reg});

  // A word is offered for exactly one edge. If the fifo cannot take it then,
  // the capture has overflowed.
  wire push_failed = word_valid_reg && req_seen && !m_ready;

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      STATE_IDLE: begin
        if (req_seen) begin
          state_next = STATE_CAPTURE;
        end
      end
      STATE_CAPTURE: begin
        if (!req_seen) begin
          state_next = STATE_IDLE;
        end else if (push_failed || capture_end) begin
          state_next = STATE_WAIT;
        end
      end
      default: begin
        if (!req_seen) begin
          state_next = STATE_IDLE;
        end
      end
    endcase
  end

  always @(posedge fe_clk) begin
    if (!crossing_rst_n) begin
      state_reg    <= STATE_IDLE;
      ack_reg      <= 1'b0;
      overflow_reg <= 1'b0;
    end else begin
      state_reg    <= state_next;
      ack_reg      <= (state_next != STATE_IDLE);
      overflow_reg <= req_seen && (overflow_reg || push_failed);
    end
  end

  // position in the snapshot
  always @(posedge fe_clk) begin
    if (!crossing_rst_n || start) begin
      sample_index_reg <= (start) ? {{(SAMPLE_INDEX_W - 1) {1'b0}}, 1'b1} : {SAMPLE_INDEX_W{1'b0}};
      word_index_reg   <= {WORD_INDEX_W{1'b0}};
      ms_index_reg     <= {LEN_W{1'b0}};
    end else if (capturing) begin
      sample_index_reg <= sample_index_reg + 1'b1;
      if (word_end) begin
        word_index_reg <= ms_end ? {WORD_INDEX_W{1'b0}} : word_index_reg + 1'b1;
      end
      if (ms_end) begin
        ms_index_reg <= ms_index_reg + 1'b1;
      end
    end
  end

  // The start count and length are loaded when the request is seen and stay
  // still until the next start, which the core can only ask for after it
  // has seen cap_ack low.
  always @(posedge fe_clk) begin
    if (start) begin
      start_count_reg <= sample_count;
      len_reg         <= cap_len;
    end
  end

  // clock enable of the packing datapath
  // word_valid_reg must see an edge after every word, including the one
  // cut off by an abort, or it would push a stale word at the next start.
  assign fe_enable = !crossing_rst_n || force_enable || take_sample || word_valid_reg;
  assign fe_valid  = (state_reg == STATE_CAPTURE) || word_valid_reg;

  // packing, first sample in the low bits
  always @(posedge fe_gclk) begin
    if (take_sample) begin
      shift_reg <= {fe_sample, shift_reg[PACK_W-1:SAMPLE_W]};
    end
  end

  // A word packed after req_ahead has fallen is never pushed, so it is not
  // loaded either, which keeps the fifo data input still.
  always @(posedge fe_gclk) begin
    if (word_end && req_ahead) begin
      word_reg <= {fe_sample, shift_reg};
    end
  end

  always @(posedge fe_gclk) begin
    if (!crossing_rst_n) begin
      word_valid_reg <= 1'b0;
    end else begin
      word_valid_reg <= word_end && !push_failed;
    end
  end

  // The push is gated with the request so that no word enters the fifo at
  // the edge where cap_ack falls. The core declares idle on seeing cap_ack
  // low and an empty fifo, which needs the last write one edge earlier.
  assign m_valid     = word_valid_reg && req_seen;
  assign m_data      = word_reg;
  assign cap_ack     = ack_reg;
  assign overflow    = overflow_reg;
  assign start_count = start_count_reg;

endmodule
