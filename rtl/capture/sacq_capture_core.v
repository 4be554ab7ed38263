module sacq_capture_core #(
    parameter BANKS = 4,
    parameter LEVEL_W = 6,
    parameter WAKE_LEVEL = 24
) (
    input  wire               clk,
    input  wire               gclk,
    input  wire               rst_n,
    input  wire               crossing_rst_n,
    input  wire               force_enable,
    input  wire               cap_start,
    input  wire [        4:0] cap_len,
    input  wire               cap_stop,
    output wire               cap_idle,
    output wire               cap_running,
    output wire [  BANKS-1:0] cap_filled,
    output wire               cap_done,
    output wire               cap_overflow,
    output wire               cap_fe_reset,
    output wire [       63:0] cap_start_count,
    output wire               cap_count_valid,
    output wire               cap_req,
    output wire [        4:0] req_len,
    input  wire               cap_ack,
    input  wire               fe_overflow,
    input  wire [       63:0] fe_start_count,
    input  wire               s_valid,
    output wire               s_ready,
    input  wire [       31:0] s_data,
    input  wire [LEVEL_W-1:0] s_level,
    output wire               m_wr_valid,
    input  wire               m_wr_ready,
    output wire [        3:0] m_wr_bank,
    output wire [        7:0] m_wr_addr,
    output wire [      127:0] m_wr_data,
    output wire               core_enable,
    output wire               core_valid
);

  `include "sacq_defs.vh"

  localparam COUNT_W = 64;
  localparam LEN_W = 5;
  localparam BANK_W = 4;
  localparam LANE_W = 2;
  localparam HELD_W = BANK_WORD_W - FIFO_WORD_W;
  localparam POSITION_W = BANK_ADDR_W + LANE_W;
  localparam integer LAST_ADDR_INDEX = BANK_WORDS - 1;
  localparam [BANK_ADDR_W-1:0] LAST_ADDR = LAST_ADDR_INDEX[BANK_ADDR_W-1:0];
  localparam [LANE_W-1:0] LAST_LANE = 2'd3;
  localparam [LANE_W-1:0] LAST_LANE_SHORT = 2'd2;
  localparam [LEVEL_W-1:0] WORD_FULL = 4;
  localparam [LEVEL_W-1:0] WORD_SHORT = 3;
  localparam [LEVEL_W-1:0] WAKE = WAKE_LEVEL[LEVEL_W-1:0];

  // unit state, cleared by the core reset only
  reg                    active_reg;
  reg  [      BANKS-1:0] filled_reg;
  reg  [    COUNT_W-1:0] start_count_reg;
  reg                    count_valid_reg;
  reg                    done_reg;
  reg                    overflow_reg;
  reg                    fe_reset_reg;

  // crossing state, held while either side of the crossing is in reset
  reg                    req_reg;
  reg                    release_reg;
  reg  [      LEN_W-1:0] len_reg;
  reg                    burst_reg;
  wire                   ack_seen;
  wire                   overflow_seen;

  // datapath on gclk
  reg  [     LANE_W-1:0] lane_reg;
  reg  [BANK_ADDR_W-1:0] addr_reg;
  reg  [     BANK_W-1:0] bank_reg;
  reg                    received_all_reg;
  reg  [     HELD_W-1:0] held_reg;
  reg                    out_valid_reg;
  reg  [BANK_WORD_W-1:0] out_data_reg;
  reg  [BANK_ADDR_W-1:0] out_addr_reg;
  reg  [     BANK_W-1:0] out_bank_reg;
  reg                    out_last_reg;

  // handshake inputs
  sacq_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_ack_sync (
      .clk  (clk),
      .rst_n(crossing_rst_n),
      .d    (cap_ack),
      .q    (ack_seen)
  );

  sacq_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_overflow_sync (
      .clk  (clk),
      .rst_n(crossing_rst_n),
      .d    (fe_overflow),
      .q    (overflow_seen)
  );

  // capture events
  wire start_accepted = cap_start && cap_idle && !cap_stop;
  wire write_accepted = out_valid_reg && m_wr_ready;
  wire fe_reset_event = active_reg && !crossing_rst_n;
  wire stop_event = active_reg && crossing_rst_n && cap_stop;
  wire overflow_event = active_reg && crossing_rst_n && !cap_stop && overflow_seen;
  wire done_event = active_reg && crossing_rst_n && !cap_stop && !overflow_seen &&
      write_accepted && out_last_reg;
  wire end_event = fe_reset_event || stop_event || overflow_event || done_event;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg   <= 1'b0;
      done_reg     <= 1'b0;
      overflow_reg <= 1'b0;
      fe_reset_reg <= 1'b0;
    end else begin
      active_reg   <= start_accepted || (active_reg && !end_event);
      done_reg     <= done_event;
      overflow_reg <= overflow_event;
      fe_reset_reg <= fe_reset_event;
    end
  end

  // The request is lowered only after cap_ack has been seen high. An abort
  // before that leaves it high until then, because a shorter pulse could
  // be missed by the front end and the handshake would never close.
  wire release_request = release_reg || end_event;

  always @(posedge clk) begin
    if (!crossing_rst_n) begin
      req_reg     <= 1'b0;
      release_reg <= 1'b0;
    end else begin
      req_reg     <= start_accepted || (req_reg && !(release_request && ack_seen));
      release_reg <= req_reg && release_request && !ack_seen;
    end
  end

  always @(posedge clk) begin
    if (start_accepted) begin
      len_reg <= cap_len;
    end
  end

  // word assembly
  wire receiving = active_reg && !received_all_reg;
  wire dropping = !active_reg;
  wire assembling = (lane_reg != {LANE_W{1'b0}});
  wire completing = (lane_reg == LAST_LANE) ||
      ((lane_reg == LAST_LANE_SHORT) && (addr_reg == LAST_ADDR));
  wire last_bank = ({1'b0, bank_reg} + 1'b1 == len_reg);
  wire position_clear = !assembling && (addr_reg == {BANK_ADDR_W{1'b0}}) &&
      (bank_reg == {BANK_W{1'b0}}) && !received_all_reg;

  // bursts
  // A bank word is started only when all its fifo words are in, so a burst
  // always ends on a bank word boundary and no partial word waits between
  // bursts. The last word of a bank has three fifo words.
  wire [LEVEL_W-1:0] word_size = (addr_reg == LAST_ADDR) ? WORD_SHORT : WORD_FULL;
  wire [POSITION_W-1:0] bank_left = ~{addr_reg, lane_reg};
  wire word_in = (s_level >= word_size);
  wire level_wake = (s_level >= WAKE);
  wire end_wake = last_bank && ({{(POSITION_W - LEVEL_W) {1'b0}}, s_level} >= bank_left);
  wire word_start = burst_reg && receiving && !assembling && word_in;

  // Words are dropped while no capture runs, which empties the fifo after an
  // abort or overflow. The completing word waits until the write register is
  // free, judged from the register alone to keep m_wr_ready off this path.
  assign s_ready = crossing_rst_n && (dropping ||
      (receiving && (assembling || word_start) && (!completing || !out_valid_reg)));

  wire read = s_valid && s_ready;
  wire take = read && receiving;
  wire take_last = take && completing && (addr_reg == LAST_ADDR) && last_bank;

  always @(posedge clk) begin
    if (!crossing_rst_n || !receiving) begin
      burst_reg <= 1'b0;
    end else begin
      burst_reg <= level_wake || end_wake || (burst_reg && (take || assembling));
    end
  end

  // datapath clock enable
  // After a capture ends the position registers still need one edge to
  // clear, or the next capture would start in the old bank.
  assign core_enable = !crossing_rst_n || force_enable || out_valid_reg || assembling ||
      word_start || (dropping && (s_valid || !position_clear));
  assign core_valid = read || assembling || out_valid_reg;

  always @(posedge gclk) begin
    if (!crossing_rst_n || !active_reg) begin
      lane_reg         <= {LANE_W{1'b0}};
      addr_reg         <= {BANK_ADDR_W{1'b0}};
      bank_reg         <= {BANK_W{1'b0}};
      received_all_reg <= 1'b0;
    end else if (take) begin
      lane_reg <= completing ? {LANE_W{1'b0}} : lane_reg + 1'b1;
      if (completing) begin
        addr_reg <= addr_reg + 1'b1;
        if (addr_reg == LAST_ADDR) begin
          bank_reg <= bank_reg + 1'b1;
        end
      end
      received_all_reg <= take_last;
    end
  end

  always @(posedge gclk) begin
    if (take && !completing) begin
      held_reg[lane_reg*FIFO_WORD_W+:FIFO_WORD_W] <= s_data;
    end
  end

  // bank write register
  always @(posedge gclk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= (take && completing) || (out_valid_reg && !m_wr_ready);
    end
  end

  // The last word of a bank holds 48 samples, so its top lane is zero.
  always @(posedge gclk) begin
    if (take && completing) begin
      out_data_reg <= (lane_reg == LAST_LANE) ? {s_data, held_reg} :
          {{FIFO_WORD_W{1'b0}}, s_data, held_reg[HELD_W-FIFO_WORD_W-1:0]};
      out_addr_reg <= addr_reg;
      out_bank_reg <= bank_reg;
      out_last_reg <= (addr_reg == LAST_ADDR) && last_bank;
    end
  end

  // filled flags
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_filled
      localparam [BANK_W-1:0] BANK_INDEX = bank;

      always @(posedge clk) begin
        if (!rst_n || start_accepted) begin
          filled_reg[bank] <= 1'b0;
        end else if (active_reg && write_accepted && (out_addr_reg == LAST_ADDR) &&
                     (out_bank_reg == BANK_INDEX)) begin
          filled_reg[bank] <= 1'b1;
        end
      end
    end
  endgenerate

  // The front end holds its start count from the rise of cap_ack until the
  // handshake closes, so it is loaded once, after cap_ack is seen.
  always @(posedge clk) begin
    if (!rst_n || start_accepted) begin
      count_valid_reg <= 1'b0;
    end else if (ack_seen && crossing_rst_n) begin
      count_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (ack_seen && crossing_rst_n && !count_valid_reg) begin
      start_count_reg <= fe_start_count;
    end
  end

  // outputs
  assign cap_idle = crossing_rst_n && !req_reg && !ack_seen && !active_reg && !s_valid &&
      !out_valid_reg && position_clear;
  assign cap_running = active_reg;
  assign cap_filled = filled_reg;
  assign cap_done = done_reg;
  assign cap_overflow = overflow_reg;
  assign cap_fe_reset = fe_reset_reg;
  assign cap_start_count = start_count_reg;
  assign cap_count_valid = count_valid_reg;
  assign cap_req = req_reg;
  assign req_len = len_reg;
  assign m_wr_valid = out_valid_reg;
  assign m_wr_bank = out_bank_reg;
  assign m_wr_addr = out_addr_reg;
  assign m_wr_data = out_data_reg;

endmodule
