module sacq_trk_loop_bits (
    fe_gclk,
    state,
    bitsync_margin,
    ms,
    ip,
    ipp,
    track,
    synced,
    no_bits,
    active,
    best,
    best_count,
    second,
    bin,
    bit_sum,
    bit_index,
    sync_write,
    bin_next,
    best_next,
    best_count_next,
    second_next,
    synced_next,
    active_write,
    active_next,
    bit_sum_write,
    bit_sum_next,
    bit_index_write,
    bit_index_next,
    result_valid,
    result_bit,
    result_index
);

  `include "sacq_trk_defs.vh"
  `include "sacq_trk_loop_defs.vh"

  localparam [HIST_W-1:0] HIST_MAX = {HIST_W{1'b1}};
  localparam integer LAST_MS_INDEX = MS_PER_BIT - 1;
  localparam [MS_W-1:0] LAST_MS = LAST_MS_INDEX[MS_W-1:0];

  input wire fe_gclk;
  input wire [STATE_CODE_W-1:0] state;
  input wire [HIST_W-1:0] bitsync_margin;
  input wire [MS_W-1:0] ms;
  input wire [ACC_W-1:0] ip;
  input wire [ACC_W-1:0] ipp;
  input wire track;
  input wire synced;
  input wire no_bits;
  input wire active;
  input wire [MS_W-1:0] best;
  input wire [HIST_W-1:0] best_count;
  input wire [HIST_W-1:0] second;
  input wire [HIST_W-1:0] bin;
  input wire [BIT_SUM_W-1:0] bit_sum;
  input wire [BIT_INDEX_W-1:0] bit_index;
  output wire sync_write;
  output wire [HIST_W-1:0] bin_next;
  output reg [MS_W-1:0] best_next;
  output reg [HIST_W-1:0] best_count_next;
  output reg [HIST_W-1:0] second_next;
  output wire synced_next;
  output wire active_write;
  output wire active_next;
  output wire bit_sum_write;
  output wire [BIT_SUM_W-1:0] bit_sum_next;
  output wire bit_index_write;
  output wire [BIT_INDEX_W-1:0] bit_index_next;
  output wire result_valid;
  output wire result_bit;
  output wire [BIT_INDEX_W-1:0] result_index;

  wire update = (state == ST_UPDATE);

  // bit synchronizer
  wire sign_change = ip[ACC_W-1] != ipp[ACC_W-1];
  wire bit_sync_run = track && !synced && !no_bits;

  assign bin_next = (sign_change && bin != HIST_MAX) ? bin + 1'b1 : bin;

  always @(*) begin
    best_next       = best;
    best_count_next = best_count;
    second_next     = second;
    if (ms == best) begin
      best_count_next = bin_next;
    end else if (bin_next > best_count) begin
      second_next     = best_count;
      best_next       = ms;
      best_count_next = bin_next;
    end else if (bin_next > second) begin
      second_next = bin_next;
    end
  end

  wire [HIST_W:0] sync_floor = {1'b0, second_next} + {1'b0, bitsync_margin};

  assign synced_next = ({1'b0, best_count_next} >= sync_floor);
  assign sync_write  = update && bit_sync_run;

  // data bits
  wire [MS_W-1:0] bit_last_ms = (best == {MS_W{1'b0}}) ? LAST_MS : best - 1'b1;
  wire bit_first = (ms == best);
  wire [BIT_SUM_W-1:0] ip_wide = {{(BIT_SUM_W - ACC_W) {ip[ACC_W-1]}}, ip};
  wire bit_complete = synced && active_next && (ms == bit_last_ms);

  assign active_next = bit_first || active;
  assign bit_sum_next = bit_first ? ip_wide : bit_sum + ip_wide;
  assign active_write = update && synced;
  assign bit_sum_write = update && synced && active_next;
  assign bit_index_write = update && synced && bit_complete;
  assign bit_index_next = bit_index + 1'b1;

  // data bit of the result
  reg result_valid_reg;
  reg result_bit_reg;
  reg [BIT_INDEX_W-1:0] result_index_reg;

  always @(posedge fe_gclk) begin
    if (update) begin
      result_valid_reg <= bit_complete;
      result_bit_reg   <= bit_complete && bit_sum_next[BIT_SUM_W-1];
      result_index_reg <= bit_complete ? bit_index : {BIT_INDEX_W{1'b0}};
    end
  end

  assign result_valid = result_valid_reg;
  assign result_bit   = result_bit_reg;
  assign result_index = result_index_reg;

endmodule
