module sacq_trk_loop_state (
    fe_gclk,
    fe_rst_n,
    ram_sleep,
    awake,
    ram_access,
    channel,
    take,
    take_dump,
    seed,
    seed_doppler,
    seed_no_bits,
    write_issue,
    write_word,
    last_write,
    loaded,
    w,
    ipp,
    qpp,
    lf,
    ok,
    bad,
    block_active,
    ib,
    qb,
    ih,
    qh,
    ab,
    imax,
    imin,
    ibp,
    maxp,
    minp,
    abp,
    ihp,
    qhp,
    average,
    pull,
    mode_count,
    track,
    synced,
    no_bits,
    active,
    best,
    best_count,
    second,
    bin_index,
    bin,
    bit_sum,
    bit_index,
    s1,
    s2,
    cn0_count,
    cn0,
    w_write,
    w_next,
    prompt_write,
    ipp_next,
    qpp_next,
    block_write,
    block_active_next,
    ib_next,
    qb_next,
    ih_next,
    qh_next,
    ab_next,
    imax_next,
    imin_next,
    prior_block_write,
    prior_half_write,
    average_write,
    average_next,
    lf_write,
    lf_next,
    ok_next,
    bad_next,
    lock_write,
    pull_next,
    mode_count_next,
    track_next,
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
    sums_write,
    s1_next,
    s2_next,
    cn0_count_next,
    cn0_write,
    cn0_next
);

  `include "sacq_trk_defs.vh"
  `include "sacq_trk_loop_defs.vh"

  localparam integer CHANNEL_W = TRK_CHANNEL_W;

  // state RAM: twelve 64-bit words per channel, word w of channel c at 16 c + w,
  // in one 256 x 64 macro
  localparam integer RAM_DEPTH = 256;
  localparam integer RAM_ADDR_W = CHANNEL_W + WORD_W;
  localparam integer WORDS = 12;
  localparam integer STATE_W = WORDS * RAM_WIDTH;
  localparam integer READ_LATENCY = 3;
  localparam integer LAST_WORD_INDEX = WORDS - 1;
  localparam [WORD_W-1:0] LAST_WORD = LAST_WORD_INDEX[WORD_W-1:0];

  // field layout
  localparam integer W_LSB = 0;
  localparam integer IPP_LSB = W_LSB + FREQ_W;
  localparam integer QPP_LSB = IPP_LSB + ACC_W;
  localparam integer LF_LSB = QPP_LSB + ACC_W;
  localparam integer PULL_LSB = LF_LSB + LOCK_FILTER_W;
  localparam integer MODE_COUNT_LSB = PULL_LSB + COUNTER_W;
  localparam integer TRACK_BIT = MODE_COUNT_LSB + COUNTER_W;
  localparam integer SYNCED_BIT = TRACK_BIT + 1;
  localparam integer NO_BITS_BIT = SYNCED_BIT + 1;
  localparam integer ACTIVE_BIT = NO_BITS_BIT + 1;
  localparam integer OK_BIT = ACTIVE_BIT + 1;
  localparam integer BAD_BIT = OK_BIT + 1;
  localparam integer BLOCK_BIT = BAD_BIT + 1;
  localparam integer BEST_LSB = BLOCK_BIT + 1;
  localparam integer BEST_COUNT_LSB = BEST_LSB + MS_W;
  localparam integer SECOND_LSB = BEST_COUNT_LSB + HIST_W;
  localparam integer BIT_SUM_LSB = SECOND_LSB + HIST_W;
  localparam integer BIT_INDEX_LSB = BIT_SUM_LSB + BIT_SUM_W;
  localparam integer IB_LSB = BIT_INDEX_LSB + BIT_INDEX_W;
  localparam integer QB_LSB = IB_LSB + BLOCK_SUM_W;
  localparam integer IH_LSB = QB_LSB + BLOCK_SUM_W;
  localparam integer QH_LSB = IH_LSB + BLOCK_SUM_W;
  localparam integer AB_LSB = QH_LSB + BLOCK_SUM_W;
  localparam integer S1_LSB = AB_LSB + BLOCK_SUM_W;
  localparam integer S2_LSB = S1_LSB + CN0_S1_W;
  localparam integer CN0_COUNT_LSB = S2_LSB + CN0_S2_W;
  localparam integer CN0_LSB = CN0_COUNT_LSB + COUNT_CN0_W;
  localparam integer IMAX_LSB = CN0_LSB + CN0_W;
  localparam integer IMIN_LSB = IMAX_LSB + PREFIX_W;
  localparam integer MAXP_LSB = IMIN_LSB + PREFIX_W;
  localparam integer MINP_LSB = MAXP_LSB + PREFIX_W;
  localparam integer ABP_LSB = MINP_LSB + PREFIX_W;
  localparam integer IHP_LSB = ABP_LSB + BLOCK_SUM_W;
  localparam integer QHP_LSB = IHP_LSB + BLOCK_SUM_W;
  localparam integer AVERAGE_LSB = QHP_LSB + BLOCK_SUM_W;
  localparam integer SPARE_LSB = AVERAGE_LSB + AVERAGE_W;
  // the histogram fills the top of the state, and the bits between the average and it are spare
  localparam integer HIST_LSB = STATE_W - MS_PER_BIT * HIST_W;

  // IBP is used only before bit sync and bit_sum only after it, and the data
  // bit step loads bit_sum before its first use, so they share bits
  localparam integer IBP_LSB = BIT_SUM_LSB;

  input wire fe_gclk;
  input wire fe_rst_n;
  input wire ram_sleep;
  output wire awake;
  output wire ram_access;
  input wire [CHANNEL_W-1:0] channel;
  input wire take;
  input wire take_dump;
  input wire seed;
  input wire [STEP_W-1:0] seed_doppler;
  input wire seed_no_bits;
  input wire write_issue;
  input wire [WORD_W-1:0] write_word;
  output wire last_write;
  output wire loaded;

  // fields
  output wire [FREQ_W-1:0] w;
  output wire [ACC_W-1:0] ipp;
  output wire [ACC_W-1:0] qpp;
  output wire [LOCK_FILTER_W-1:0] lf;
  output wire ok;
  output wire bad;
  output wire block_active;
  output wire [BLOCK_SUM_W-1:0] ib;
  output wire [BLOCK_SUM_W-1:0] qb;
  output wire [BLOCK_SUM_W-1:0] ih;
  output wire [BLOCK_SUM_W-1:0] qh;
  output wire [BLOCK_SUM_W-1:0] ab;
  output wire [PREFIX_W-1:0] imax;
  output wire [PREFIX_W-1:0] imin;
  output wire [BLOCK_SUM_W-1:0] ibp;
  output wire [PREFIX_W-1:0] maxp;
  output wire [PREFIX_W-1:0] minp;
  output wire [BLOCK_SUM_W-1:0] abp;
  output wire [BLOCK_SUM_W-1:0] ihp;
  output wire [BLOCK_SUM_W-1:0] qhp;
  output wire [AVERAGE_W-1:0] average;
  output wire [COUNTER_W-1:0] pull;
  output wire [COUNTER_W-1:0] mode_count;
  output wire track;
  output wire synced;
  output wire no_bits;
  output wire active;
  output wire [MS_W-1:0] best;
  output wire [HIST_W-1:0] best_count;
  output wire [HIST_W-1:0] second;
  input wire [MS_W-1:0] bin_index;
  output wire [HIST_W-1:0] bin;
  output wire [BIT_SUM_W-1:0] bit_sum;
  output wire [BIT_INDEX_W-1:0] bit_index;
  output wire [CN0_S1_W-1:0] s1;
  output wire [CN0_S2_W-1:0] s2;
  output wire [COUNT_CN0_W-1:0] cn0_count;
  output wire [CN0_W-1:0] cn0;

  // field writes
  input wire w_write;
  input wire [FREQ_W-1:0] w_next;
  input wire prompt_write;
  input wire [ACC_W-1:0] ipp_next;
  input wire [ACC_W-1:0] qpp_next;
  input wire block_write;
  input wire block_active_next;
  input wire [BLOCK_SUM_W-1:0] ib_next;
  input wire [BLOCK_SUM_W-1:0] qb_next;
  input wire [BLOCK_SUM_W-1:0] ih_next;
  input wire [BLOCK_SUM_W-1:0] qh_next;
  input wire [BLOCK_SUM_W-1:0] ab_next;
  input wire [PREFIX_W-1:0] imax_next;
  input wire [PREFIX_W-1:0] imin_next;
  input wire prior_block_write;
  input wire prior_half_write;
  input wire average_write;
  input wire [AVERAGE_W-1:0] average_next;
  input wire lf_write;
  input wire [LOCK_FILTER_W-1:0] lf_next;
  input wire ok_next;
  input wire bad_next;
  input wire lock_write;
  input wire [COUNTER_W-1:0] pull_next;
  input wire [COUNTER_W-1:0] mode_count_next;
  input wire track_next;
  input wire sync_write;
  input wire [HIST_W-1:0] bin_next;
  input wire [MS_W-1:0] best_next;
  input wire [HIST_W-1:0] best_count_next;
  input wire [HIST_W-1:0] second_next;
  input wire synced_next;
  input wire active_write;
  input wire active_next;
  input wire bit_sum_write;
  input wire [BIT_SUM_W-1:0] bit_sum_next;
  input wire bit_index_write;
  input wire [BIT_INDEX_W-1:0] bit_index_next;
  input wire sums_write;
  input wire [CN0_S1_W-1:0] s1_next;
  input wire [CN0_S2_W-1:0] s2_next;
  input wire [COUNT_CN0_W-1:0] cn0_count_next;
  input wire cn0_write;
  input wire [CN0_W-1:0] cn0_next;

  // the fields must end below the histogram, and IBP must fit the bits of bit_sum
  generate
    if (SPARE_LSB > HIST_LSB || BLOCK_SUM_W > BIT_SUM_W) begin : g_layout_overlap
      sacq_trk_loop_state_overlap u_overlap ();
    end
  endgenerate

  reg [STATE_W-1:0] loop_reg;

  // field views
  assign w = loop_reg[W_LSB+:FREQ_W];
  assign ipp = loop_reg[IPP_LSB+:ACC_W];
  assign qpp = loop_reg[QPP_LSB+:ACC_W];
  assign lf = loop_reg[LF_LSB+:LOCK_FILTER_W];
  assign ok = loop_reg[OK_BIT];
  assign bad = loop_reg[BAD_BIT];
  assign block_active = loop_reg[BLOCK_BIT];
  assign ib = loop_reg[IB_LSB+:BLOCK_SUM_W];
  assign qb = loop_reg[QB_LSB+:BLOCK_SUM_W];
  assign ih = loop_reg[IH_LSB+:BLOCK_SUM_W];
  assign qh = loop_reg[QH_LSB+:BLOCK_SUM_W];
  assign ab = loop_reg[AB_LSB+:BLOCK_SUM_W];
  assign imax = loop_reg[IMAX_LSB+:PREFIX_W];
  assign imin = loop_reg[IMIN_LSB+:PREFIX_W];
  assign ibp = loop_reg[IBP_LSB+:BLOCK_SUM_W];
  assign maxp = loop_reg[MAXP_LSB+:PREFIX_W];
  assign minp = loop_reg[MINP_LSB+:PREFIX_W];
  assign abp = loop_reg[ABP_LSB+:BLOCK_SUM_W];
  assign ihp = loop_reg[IHP_LSB+:BLOCK_SUM_W];
  assign qhp = loop_reg[QHP_LSB+:BLOCK_SUM_W];
  assign average = loop_reg[AVERAGE_LSB+:AVERAGE_W];
  assign pull = loop_reg[PULL_LSB+:COUNTER_W];
  assign mode_count = loop_reg[MODE_COUNT_LSB+:COUNTER_W];
  assign track = loop_reg[TRACK_BIT];
  assign synced = loop_reg[SYNCED_BIT];
  assign no_bits = loop_reg[NO_BITS_BIT];
  assign active = loop_reg[ACTIVE_BIT];
  assign best = loop_reg[BEST_LSB+:MS_W];
  assign best_count = loop_reg[BEST_COUNT_LSB+:HIST_W];
  assign second = loop_reg[SECOND_LSB+:HIST_W];
  assign bit_sum = loop_reg[BIT_SUM_LSB+:BIT_SUM_W];
  assign bit_index = loop_reg[BIT_INDEX_LSB+:BIT_INDEX_W];
  assign s1 = loop_reg[S1_LSB+:CN0_S1_W];
  assign s2 = loop_reg[S2_LSB+:CN0_S2_W];
  assign cn0_count = loop_reg[CN0_COUNT_LSB+:COUNT_CN0_W];
  assign cn0 = loop_reg[CN0_LSB+:CN0_W];

  // histogram bin of the dump's millisecond, zero past the last bin
  localparam integer BINS_PAD = 1 << MS_W;
  wire [BINS_PAD*HIST_W-1:0] bins_padded = {
    {((BINS_PAD - MS_PER_BIT) * HIST_W) {1'b0}}, loop_reg[HIST_LSB+:MS_PER_BIT*HIST_W]
  };

  assign bin = bins_padded[bin_index*HIST_W+:HIST_W];

  // state RAM reader, which runs beside the phase discriminator
  reg reading_reg;
  reg loaded_reg;
  reg [WORD_W-1:0] read_word_reg;
  reg [READ_LATENCY-1:0] read_pipe_reg;
  reg [WORD_W-1:0] read_pipe_word_reg[0:READ_LATENCY-1];
  wire read_issue = reading_reg && awake;

  always @(posedge fe_gclk) begin
    if (!fe_rst_n) begin
      reading_reg   <= 1'b0;
      loaded_reg    <= 1'b0;
      read_word_reg <= {WORD_W{1'b0}};
      read_pipe_reg <= {READ_LATENCY{1'b0}};
    end else begin
      read_pipe_reg <= {read_pipe_reg[READ_LATENCY-2:0], read_issue};
      if (take) begin
        reading_reg   <= take_dump;
        loaded_reg    <= 1'b0;
        read_word_reg <= {WORD_W{1'b0}};
      end else begin
        if (read_issue) begin
          read_word_reg <= read_word_reg + 1'b1;
          if (read_word_reg == LAST_WORD) begin
            reading_reg <= 1'b0;
          end
        end
        if (read_pipe_reg[READ_LATENCY-1] && read_pipe_word_reg[READ_LATENCY-1] == LAST_WORD) begin
          loaded_reg <= 1'b1;
        end
      end
    end
  end

  always @(posedge fe_gclk) begin
    if (read_issue) begin
      read_pipe_word_reg[0] <= read_word_reg;
    end
    if (read_pipe_reg[0]) begin
      read_pipe_word_reg[1] <= read_pipe_word_reg[0];
    end
    if (read_pipe_reg[1]) begin
      read_pipe_word_reg[2] <= read_pipe_word_reg[1];
    end
  end

  // state RAM port
  wire [WORD_W-1:0] access_word = write_issue ? write_word : read_word_reg;
  wire [RAM_ADDR_W-1:0] access_addr = {channel, access_word};
  localparam integer WORDS_PAD = 1 << WORD_W;
  wire [WORDS_PAD*RAM_WIDTH-1:0] words_padded = {
    {((WORDS_PAD - WORDS) * RAM_WIDTH) {1'b0}}, loop_reg
  };
  wire [RAM_WIDTH-1:0] write_data = words_padded[access_word*RAM_WIDTH+:RAM_WIDTH];
  wire [RAM_WIDTH-1:0] read_data;
  // the RAM pins are for the bound checkers and a probe, the engine does not read them back
  /* verilator lint_off UNUSEDSIGNAL */
  wire ram_ce;
  wire ram_we;
  wire [RAM_ADDR_W-1:0] ram_addr;
  wire [RAM_WIDTH-1:0] ram_wdata;
  /* verilator lint_on UNUSEDSIGNAL */

  assign loaded = loaded_reg;
  assign ram_access = read_issue || write_issue;
  assign last_write = write_issue && (write_word == LAST_WORD);

  sacq_ram_access #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RAM_WIDTH)
  ) u_state_ram (
      .clk      (fe_gclk),
      .clear    (!fe_rst_n),
      .access   (ram_access),
      .write    (write_issue),
      .addr     (access_addr),
      .wdata    (write_data),
      .rdata    (read_data),
      .ram_ce   (ram_ce),
      .ram_we   (ram_we),
      .ram_addr (ram_addr),
      .ram_wdata(ram_wdata),
      .sleep    (ram_sleep),
      .awake    (awake)
  );

  // seeded state: the Doppler into W, the lock filter at a quarter turn and
  // the no-bits flag, all else zero
  localparam [LOCK_FILTER_W-1:0] LF_START = LOCK_FILTER_START[LOCK_FILTER_W-1:0];
  wire [STATE_W-1:0] seed_state = ({{(STATE_W - FREQ_W) {1'b0}}, seed_doppler, {FREQ_SHIFT{1'b0}}}) |
      ({{(STATE_W - LOCK_FILTER_W) {1'b0}}, LF_START} << LF_LSB) |
      ({{(STATE_W - 1) {1'b0}}, seed_no_bits} << NO_BITS_BIT);

  // field updates, in the order of the sequencer steps
  always @(posedge fe_gclk) begin
    if (seed) begin
      loop_reg <= seed_state;
    end
    if (read_pipe_reg[READ_LATENCY-1]) begin
      loop_reg[read_pipe_word_reg[READ_LATENCY-1]*RAM_WIDTH+:RAM_WIDTH] <= read_data;
    end
    if (w_write) begin
      loop_reg[W_LSB+:FREQ_W] <= w_next;
    end
    if (average_write) begin
      loop_reg[AVERAGE_LSB+:AVERAGE_W] <= average_next;
    end
    if (block_write) begin
      loop_reg[BLOCK_BIT] <= block_active_next;
      loop_reg[IB_LSB+:BLOCK_SUM_W] <= ib_next;
      loop_reg[QB_LSB+:BLOCK_SUM_W] <= qb_next;
      loop_reg[IH_LSB+:BLOCK_SUM_W] <= ih_next;
      loop_reg[QH_LSB+:BLOCK_SUM_W] <= qh_next;
      loop_reg[AB_LSB+:BLOCK_SUM_W] <= ab_next;
      loop_reg[IMAX_LSB+:PREFIX_W] <= imax_next;
      loop_reg[IMIN_LSB+:PREFIX_W] <= imin_next;
    end
    if (lf_write) begin
      loop_reg[LF_LSB+:LOCK_FILTER_W] <= lf_next;
      loop_reg[OK_BIT] <= ok_next;
      loop_reg[BAD_BIT] <= bad_next;
    end
    // the closing half becomes the earlier half of the next window
    if (prior_block_write) begin
      loop_reg[IBP_LSB+:BLOCK_SUM_W] <= loop_reg[IB_LSB+:BLOCK_SUM_W];
      loop_reg[MAXP_LSB+:PREFIX_W]   <= loop_reg[IMAX_LSB+:PREFIX_W];
      loop_reg[MINP_LSB+:PREFIX_W]   <= loop_reg[IMIN_LSB+:PREFIX_W];
      loop_reg[ABP_LSB+:BLOCK_SUM_W] <= loop_reg[AB_LSB+:BLOCK_SUM_W];
    end
    if (prior_half_write) begin
      loop_reg[IHP_LSB+:BLOCK_SUM_W] <= loop_reg[IH_LSB+:BLOCK_SUM_W];
      loop_reg[QHP_LSB+:BLOCK_SUM_W] <= loop_reg[QH_LSB+:BLOCK_SUM_W];
    end
    if (prompt_write) begin
      loop_reg[IPP_LSB+:ACC_W] <= ipp_next;
      loop_reg[QPP_LSB+:ACC_W] <= qpp_next;
    end
    if (lock_write) begin
      loop_reg[PULL_LSB+:COUNTER_W] <= pull_next;
      loop_reg[MODE_COUNT_LSB+:COUNTER_W] <= mode_count_next;
      loop_reg[TRACK_BIT] <= track_next;
    end
    // The histogram ends at the top of the state word, so the write of a
    // millisecond above the last bin, which no channel sends, is dropped.
    if (sync_write) begin
      loop_reg[HIST_LSB+bin_index*HIST_W+:HIST_W] <= bin_next;
      loop_reg[BEST_LSB+:MS_W] <= best_next;
      loop_reg[BEST_COUNT_LSB+:HIST_W] <= best_count_next;
      loop_reg[SECOND_LSB+:HIST_W] <= second_next;
      loop_reg[SYNCED_BIT] <= synced_next;
      // the block in progress straddles the new bit edges, so the
      // synchronizing dump drops it
      if (synced_next) begin
        loop_reg[BLOCK_BIT] <= 1'b0;
      end
    end
    if (active_write) begin
      loop_reg[ACTIVE_BIT] <= active_next;
    end
    if (bit_sum_write) begin
      loop_reg[BIT_SUM_LSB+:BIT_SUM_W] <= bit_sum_next;
    end
    if (bit_index_write) begin
      loop_reg[BIT_INDEX_LSB+:BIT_INDEX_W] <= bit_index_next;
    end
    if (sums_write) begin
      loop_reg[S1_LSB+:CN0_S1_W] <= s1_next;
      loop_reg[S2_LSB+:CN0_S2_W] <= s2_next;
      loop_reg[CN0_COUNT_LSB+:COUNT_CN0_W] <= cn0_count_next;
    end
    if (cn0_write) begin
      loop_reg[CN0_LSB+:CN0_W] <= cn0_next;
    end
  end

endmodule
