module sacq_spectrum #(
    parameter BANKS = 4,
    parameter HAS_CODE = 1
) (
    input  wire clk,
    input  wire rst_n,
    input  wire flush,
    output wire busy,

    input wire        s_valid,
    input wire        s_first,
    input wire        s_last,
    input wire [10:0] s_index,
    input wire [15:0] s_re,
    input wire [15:0] s_im,
    // only the type and block fields of a forward frame are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [18:0] s_tag,
    /* verilator lint_on UNUSEDSIGNAL */

    input  wire [BANKS-1:0] clear_bank,
    input  wire             clear_code,
    output wire [BANKS-1:0] bank_written,
    output wire             code_written,

    input wire        frame_start,
    input wire        frame_active,
    input wire [ 3:0] frame_block,
    input wire [ 3:0] frame_rotation,
    input wire [ 4:0] frame_prod_shift,
    input wire [18:0] frame_tag,
    input wire [10:0] frame_schedule,
    input wire        export_code,

    output wire        m_valid,
    output wire        m_first,
    output wire        m_last,
    output wire [15:0] m_re,
    output wire [15:0] m_im,
    output wire [18:0] m_tag,
    output wire        m_inverse,
    output wire [10:0] m_schedule,
    output wire        m_sat,

    output wire [15:0] m_code_re,
    output wire [15:0] m_code_im,
    input  wire [15:0] s_code_re,
    input  wire [15:0] s_code_im,

    input  wire             sleep,
    input  wire [BANKS-1:0] bank_enable,
    output wire             awake
);

  `include "sacq_defs.vh"

  localparam integer TYPE_W = 2;
  localparam integer WORD_W = 2 * DATA_W;
  localparam integer PRODUCT_W = 2 * DATA_W;
  localparam integer HALF_W = DATA_W / 2;
  localparam integer HIGH_W = DATA_W + HALF_W;
  localparam integer LOW_W = DATA_W + HALF_W + 1;
  localparam integer SUM_W = PRODUCT_W + 1;

  // start to first sample: address, array, read register, select, half
  // products, products, sums, scale and saturate
  localparam integer NATURAL_LATENCY = 8;
  localparam integer START_DELAY = SPECTRUM_LATENCY - NATURAL_LATENCY;

  localparam integer LAST_INDEX = FFT_N - 1;
  localparam [FFT_LOG2-1:0] LAST_BIN = LAST_INDEX[FFT_LOG2-1:0];
  localparam [BLOCK_INDEX_W:0] BANK_COUNT = BANKS[BLOCK_INDEX_W:0];

  // forward frame capture
  wire [TYPE_W-1:0] input_type = s_tag[TAG_TYPE_LSB+:TYPE_W];
  wire [BLOCK_INDEX_W-1:0] input_block = s_tag[TAG_BLOCK_LSB+:BLOCK_INDEX_W];
  wire input_code = (input_type == FRAME_CODE) && (HAS_CODE != 0);
  wire input_signal = (input_type == FRAME_SIGNAL) && ({1'b0, input_block} < BANK_COUNT);
  wire first_taken = s_valid && s_first && (input_code || input_signal);

  reg in_frame_reg;
  reg in_code_reg;
  reg [BLOCK_INDEX_W-1:0] in_block_reg;

  wire sample_taken = !flush && (first_taken || (s_valid && !s_first && in_frame_reg));

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      in_frame_reg <= 1'b0;
    end else if (s_valid && s_first) begin
      in_frame_reg <= first_taken && !s_last;
    end else if (s_valid && s_last) begin
      in_frame_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (first_taken) begin
      in_code_reg  <= input_code;
      in_block_reg <= input_block;
    end
  end

  // bin order
  wire [FFT_LOG2-1:0] input_bin;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < FFT_LOG2; bit_index = bit_index + 1) begin : g_bitrev
      assign input_bin[bit_index] = s_index[FFT_LOG2-1-bit_index];
    end
  endgenerate

  // write register
  wire write_code_next = s_first ? input_code : in_code_reg;
  wire [BLOCK_INDEX_W-1:0] write_block_next = s_first ? input_block : in_block_reg;

  reg write_valid_reg;
  reg write_last_reg;
  reg write_code_reg;
  reg [BLOCK_INDEX_W-1:0] write_block_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      write_valid_reg <= 1'b0;
    end else begin
      write_valid_reg <= sample_taken;
    end
  end

  always @(posedge clk) begin
    if (sample_taken) begin
      write_last_reg  <= s_last;
      write_code_reg  <= write_code_next;
      write_block_reg <= write_block_next;
    end
  end

  wire write_done = write_valid_reg && write_last_reg;

  // written flags
  // A clear wins over a set in the same cycle, because the clear belongs to
  // a newer frame than the one completing.
  reg [BANKS-1:0] bank_written_reg;
  reg code_written_reg;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_flag
      localparam [BLOCK_INDEX_W-1:0] BANK_INDEX = bank;

      always @(posedge clk) begin
        if (!rst_n || flush || clear_bank[bank]) begin
          bank_written_reg[bank] <= 1'b0;
        end else if (write_done && !write_code_reg && (write_block_reg == BANK_INDEX)) begin
          bank_written_reg[bank] <= 1'b1;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || flush || clear_code || (HAS_CODE == 0)) begin
      code_written_reg <= 1'b0;
    end else if (write_done && write_code_reg) begin
      code_written_reg <= 1'b1;
    end
  end

  assign bank_written = bank_written_reg;
  assign code_written = code_written_reg;

  // inverse frame start
  wire start = frame_start && !flush;
  wire begin_read;
  wire begin_active;
  wire begin_export;
  wire [BLOCK_INDEX_W-1:0] begin_block;
  wire [BIN_ROTATION_W-1:0] begin_rotation;
  wire [SHIFT_W-1:0] begin_shift;
  wire start_pending;

  reg [TAG_W-1:0] tag_reg;
  reg [SCHEDULE_W-1:0] schedule_reg;

  always @(posedge clk) begin
    if (start) begin
      tag_reg      <= frame_tag;
      schedule_reg <= frame_schedule;
    end
  end

  generate
    if (START_DELAY > 0) begin : g_start_delay
      reg [START_DELAY-1:0] start_delay_reg;
      reg active_reg;
      reg export_reg;
      reg [BLOCK_INDEX_W-1:0] block_reg;
      reg [BIN_ROTATION_W-1:0] rotation_reg;
      reg [SHIFT_W-1:0] shift_reg;
      integer stage;

      always @(posedge clk) begin
        if (!rst_n || flush) begin
          start_delay_reg <= {START_DELAY{1'b0}};
        end else begin
          start_delay_reg[0] <= start;
          for (stage = 1; stage < START_DELAY; stage = stage + 1) begin
            start_delay_reg[stage] <= start_delay_reg[stage-1];
          end
        end
      end

      always @(posedge clk) begin
        if (start) begin
          active_reg   <= frame_active;
          export_reg   <= export_code;
          block_reg    <= frame_block;
          rotation_reg <= frame_rotation;
          shift_reg    <= frame_prod_shift;
        end
      end

      assign begin_read = start_delay_reg[START_DELAY-1] && !flush;
      assign begin_active = active_reg;
      assign begin_export = export_reg;
      assign begin_block = block_reg;
      assign begin_rotation = rotation_reg;
      assign begin_shift = shift_reg;
      assign start_pending = |start_delay_reg;
    end else if (START_DELAY < 0) begin : g_latency_too_short
      // SPECTRUM_LATENCY is below what the pipeline needs
      sacq_spectrum_latency_too_short u_latency_too_short ();
    end else begin : g_start_direct
      assign begin_read = start;
      assign begin_active = frame_active;
      assign begin_export = export_code;
      assign begin_block = frame_block;
      assign begin_rotation = frame_rotation;
      assign begin_shift = frame_prod_shift;
      assign start_pending = 1'b0;
    end
  endgenerate

  // read walk
  // The code lane reads its code spectrum for every inverse frame, including
  // those where only the other lane outputs.
  reg read_run_reg;
  reg read_active_reg;
  reg [BLOCK_INDEX_W-1:0] read_block_reg;
  reg [SHIFT_W-1:0] read_shift_reg;
  reg [FFT_LOG2-1:0] read_bin_reg;
  reg [FFT_LOG2-1:0] read_addr_reg;

  wire read_begin = begin_read && (begin_active || (HAS_CODE != 0));
  wire read_last = read_bin_reg == LAST_BIN;
  wire signal_read = read_run_reg && read_active_reg;
  wire read_run_next = read_begin || (read_run_reg && !read_last);
  wire read_active_next = read_begin ? begin_active : read_active_reg;
  wire [BLOCK_INDEX_W-1:0] read_block_next = read_begin ? begin_block : read_block_reg;
  wire [FFT_LOG2-1:0] read_bin_next = read_begin ? {FFT_LOG2{1'b0}} : read_bin_reg + 1'b1;
  wire [FFT_LOG2-1:0] read_addr_next = read_begin ?
      {{(FFT_LOG2 - BIN_ROTATION_W) {begin_rotation[BIN_ROTATION_W-1]}}, begin_rotation} :
      read_addr_reg + 1'b1;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      read_run_reg    <= 1'b0;
      read_active_reg <= 1'b0;
      read_bin_reg    <= {FFT_LOG2{1'b0}};
    end else if (read_begin || read_run_reg) begin
      read_run_reg    <= read_run_next;
      read_active_reg <= read_active_next;
      read_bin_reg    <= read_bin_next;
    end
  end

  always @(posedge clk) begin
    if (read_begin) begin
      read_block_reg <= begin_block;
      read_shift_reg <= begin_shift;
    end
    if (read_begin || read_run_reg) begin
      read_addr_reg <= read_addr_next;
    end
  end

  // spectrum memories
  // Every RAM has its own access registers, loaded one cycle ahead of its
  // access and only for it, so its inputs hold while the other RAMs work.
  // An access loaded in the cycle before a reset is asserted still completes,
  // so that its address and data never move without it.
  wire access_open = rst_n && !flush;
  wire signal_read_next = access_open && read_run_next && read_active_next;
  wire [BANKS*WORD_W-1:0] bank_rdata;
  wire [BANKS-1:0] bank_awake;
  wire [BANKS-1:0] bank_reads;

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam [BLOCK_INDEX_W-1:0] BANK_INDEX = bank;
      wire write_next = rst_n && sample_taken && !write_code_next &&
          (write_block_next == BANK_INDEX);
      wire read_next = signal_read_next && (read_block_next == BANK_INDEX);
      wire [FFT_LOG2-1:0] addr_next = write_next ? input_bin : read_addr_next;

      assign bank_reads[bank] = rst_n && signal_read && (read_block_reg == BANK_INDEX);

      /* verilator lint_off PINCONNECTEMPTY */
      sacq_ram_access #(
          .DEPTH(FFT_N),
          .WIDTH(WORD_W)
      ) u_ram (
          .clk      (clk),
          .clear    (!access_open),
          .access   (write_next || read_next),
          .write    (write_next),
          .addr     (addr_next),
          .wdata    ({s_re, s_im}),
          .rdata    (bank_rdata[bank*WORD_W+:WORD_W]),
          .ram_ce   (),
          .ram_we   (),
          .ram_addr (),
          .ram_wdata(),
          .sleep    (sleep || !bank_enable[bank]),
          .awake    (bank_awake[bank])
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  endgenerate

  wire [WORD_W-1:0] code_rdata;
  wire code_awake;

  generate
    if (HAS_CODE != 0) begin : g_code
      wire write_next = rst_n && sample_taken && write_code_next;
      wire read_next = access_open && read_run_next;
      wire [FFT_LOG2-1:0] addr_next = write_next ? input_bin : read_bin_next;

      /* verilator lint_off PINCONNECTEMPTY */
      sacq_ram_access #(
          .DEPTH(FFT_N),
          .WIDTH(WORD_W)
      ) u_ram (
          .clk      (clk),
          .clear    (!access_open),
          .access   (write_next || read_next),
          .write    (write_next),
          .addr     (addr_next),
          .wdata    ({s_re, s_im}),
          .rdata    (code_rdata),
          .ram_ce   (),
          .ram_we   (),
          .ram_addr (),
          .ram_wdata(),
          .sleep    (sleep),
          .awake    (code_awake)
      );
      /* verilator lint_on PINCONNECTEMPTY */

      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_code_input = ^{s_code_re, s_code_im};
      /* verilator lint_on UNUSEDSIGNAL */

      // Export to lane 1. The word follows the read data only in frames that
      // lane 1 takes part in, and holds in the others, so that lane 1's code
      // inputs stay still in rounds where it has no row.
      reg export_run_reg;
      reg [1:0] export_tail_reg;
      reg [WORD_W-1:0] export_held_reg;

      always @(posedge clk) begin
        if (!rst_n || flush) begin
          export_run_reg  <= 1'b0;
          export_tail_reg <= 2'b00;
        end else begin
          if (read_begin) begin
            export_run_reg <= begin_export;
          end
          export_tail_reg <= {export_tail_reg[0], read_run_reg && export_run_reg};
        end
      end

      wire export_live = export_tail_reg[1];

      always @(posedge clk) begin
        if (export_live) begin
          export_held_reg <= code_rdata;
        end
      end

      wire [WORD_W-1:0] export_word = export_live ? code_rdata : export_held_reg;

      assign m_code_re = export_word[WORD_W-1:DATA_W];
      assign m_code_im = export_word[DATA_W-1:0];
    end else begin : g_no_code
      // only lane 0 exports its code spectrum
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_export = begin_export;
      /* verilator lint_on UNUSEDSIGNAL */

      assign code_rdata = {s_code_re, s_code_im};
      assign code_awake = 1'b1;
      assign m_code_re  = {DATA_W{1'b0}};
      assign m_code_im  = {DATA_W{1'b0}};
    end
  endgenerate

  assign awake = code_awake && &(bank_awake | ~bank_enable);

  // read pipeline
  reg array_valid_reg;
  reg array_first_reg;
  reg array_last_reg;
  reg [BANKS-1:0] array_select_reg;
  reg [SHIFT_W-1:0] array_shift_reg;
  reg data_valid_reg;
  reg data_first_reg;
  reg data_last_reg;
  reg [BANKS-1:0] data_select_reg;
  reg [SHIFT_W-1:0] data_shift_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      array_valid_reg <= 1'b0;
      data_valid_reg  <= 1'b0;
    end else begin
      array_valid_reg <= signal_read;
      data_valid_reg  <= array_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (signal_read) begin
      array_first_reg  <= read_bin_reg == {FFT_LOG2{1'b0}};
      array_last_reg   <= read_last;
      array_select_reg <= bank_reads;
      array_shift_reg  <= read_shift_reg;
    end
    if (array_valid_reg) begin
      data_first_reg  <= array_first_reg;
      data_last_reg   <= array_last_reg;
      data_select_reg <= array_select_reg;
      data_shift_reg  <= array_shift_reg;
    end
  end

  // bank select
  // Each bank holds its last read word, so the select is one-hot. The
  // selected words are registered because the select and a multiply do not
  // fit in one cycle.
  reg [WORD_W-1:0] signal_word;
  integer select_bank;

  always @(*) begin
    signal_word = {WORD_W{1'b0}};
    for (select_bank = 0; select_bank < BANKS; select_bank = select_bank + 1) begin
      signal_word = signal_word |
          (bank_rdata[select_bank*WORD_W+:WORD_W] & {WORD_W{data_select_reg[select_bank]}});
    end
  end

  reg select_valid_reg;
  reg select_first_reg;
  reg select_last_reg;
  reg [SHIFT_W-1:0] select_shift_reg;
  reg [WORD_W-1:0] select_signal_reg;
  reg [WORD_W-1:0] select_code_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      select_valid_reg <= 1'b0;
    end else begin
      select_valid_reg <= data_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (data_valid_reg) begin
      select_first_reg  <= data_first_reg;
      select_last_reg   <= data_last_reg;
      select_shift_reg  <= data_shift_reg;
      select_signal_reg <= signal_word;
      select_code_reg   <= code_rdata;
    end
  end

  // half products
  // Each 16 x 16 product is formed from two 16 x 8 products, one with the
  // signed upper byte of the code rail and one with its unsigned lower byte,
  // which the next stage adds. A whole multiply with its final carry chain
  // does not fit in one cycle.
  wire signed [DATA_W-1:0] signal_re = select_signal_reg[WORD_W-1:DATA_W];
  wire signed [DATA_W-1:0] signal_im = select_signal_reg[DATA_W-1:0];
  wire signed [HALF_W-1:0] code_re_high = select_code_reg[WORD_W-1:WORD_W-HALF_W];
  wire signed [HALF_W:0] code_re_low = {1'b0, select_code_reg[DATA_W+HALF_W-1:DATA_W]};
  wire signed [HALF_W-1:0] code_im_high = select_code_reg[DATA_W-1:HALF_W];
  wire signed [HALF_W:0] code_im_low = {1'b0, select_code_reg[HALF_W-1:0]};

  reg half_valid_reg;
  reg half_first_reg;
  reg half_last_reg;
  reg [SHIFT_W-1:0] half_shift_reg;
  reg [SUM_W-1:0] half_round_reg;
  reg signed [HIGH_W-1:0] rr_high_reg;
  reg signed [LOW_W-1:0] rr_low_reg;
  reg signed [HIGH_W-1:0] ii_high_reg;
  reg signed [LOW_W-1:0] ii_low_reg;
  reg signed [HIGH_W-1:0] ir_high_reg;
  reg signed [LOW_W-1:0] ir_low_reg;
  reg signed [HIGH_W-1:0] ri_high_reg;
  reg signed [LOW_W-1:0] ri_low_reg;

  // the rounding constant is decoded here to keep it off the sum carry chain
  wire [SUM_W-1:0] round_bit = {{(SUM_W - 1) {1'b0}}, 1'b1};
  wire [SUM_W-1:0] select_round = (select_shift_reg == {SHIFT_W{1'b0}}) ? {SUM_W{1'b0}} :
      round_bit << (select_shift_reg - 1'b1);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      half_valid_reg <= 1'b0;
    end else begin
      half_valid_reg <= select_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (select_valid_reg) begin
      half_first_reg <= select_first_reg;
      half_last_reg  <= select_last_reg;
      half_shift_reg <= select_shift_reg;
      half_round_reg <= select_round;
      rr_high_reg    <= signal_re * code_re_high;
      rr_low_reg     <= signal_re * code_re_low;
      ii_high_reg    <= signal_im * code_im_high;
      ii_low_reg     <= signal_im * code_im_low;
      ir_high_reg    <= signal_im * code_re_high;
      ir_low_reg     <= signal_im * code_re_low;
      ri_high_reg    <= signal_re * code_im_high;
      ri_low_reg     <= signal_re * code_im_low;
    end
  end

  // whole products
  wire [PRODUCT_W-1:0] rr_product = {rr_high_reg, {HALF_W{1'b0}}} +
      {{(PRODUCT_W - LOW_W) {rr_low_reg[LOW_W-1]}}, rr_low_reg};
  wire [PRODUCT_W-1:0] ii_product = {ii_high_reg, {HALF_W{1'b0}}} +
      {{(PRODUCT_W - LOW_W) {ii_low_reg[LOW_W-1]}}, ii_low_reg};
  wire [PRODUCT_W-1:0] ir_product = {ir_high_reg, {HALF_W{1'b0}}} +
      {{(PRODUCT_W - LOW_W) {ir_low_reg[LOW_W-1]}}, ir_low_reg};
  wire [PRODUCT_W-1:0] ri_product = {ri_high_reg, {HALF_W{1'b0}}} +
      {{(PRODUCT_W - LOW_W) {ri_low_reg[LOW_W-1]}}, ri_low_reg};

  reg product_valid_reg;
  reg product_first_reg;
  reg product_last_reg;
  reg [SHIFT_W-1:0] product_shift_reg;
  reg [SUM_W-1:0] product_round_reg;
  reg [PRODUCT_W-1:0] product_rr_reg;
  reg [PRODUCT_W-1:0] product_ii_reg;
  reg [PRODUCT_W-1:0] product_ir_reg;
  reg [PRODUCT_W-1:0] product_ri_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      product_valid_reg <= 1'b0;
    end else begin
      product_valid_reg <= half_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (half_valid_reg) begin
      product_first_reg <= half_first_reg;
      product_last_reg  <= half_last_reg;
      product_shift_reg <= half_shift_reg;
      product_round_reg <= half_round_reg;
      product_rr_reg    <= rr_product;
      product_ii_reg    <= ii_product;
      product_ir_reg    <= ir_product;
      product_ri_reg    <= ri_product;
    end
  end

  // sums with the rounding constant
  wire [SUM_W-1:0] rr_wide = {product_rr_reg[PRODUCT_W-1], product_rr_reg};
  wire [SUM_W-1:0] ii_wide = {product_ii_reg[PRODUCT_W-1], product_ii_reg};
  wire [SUM_W-1:0] ir_wide = {product_ir_reg[PRODUCT_W-1], product_ir_reg};
  wire [SUM_W-1:0] ri_wide = {product_ri_reg[PRODUCT_W-1], product_ri_reg};

  reg sum_valid_reg;
  reg sum_first_reg;
  reg sum_last_reg;
  reg [SHIFT_W-1:0] sum_shift_reg;
  reg [SUM_W-1:0] sum_re_reg;
  reg [SUM_W-1:0] sum_im_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      sum_valid_reg <= 1'b0;
    end else begin
      sum_valid_reg <= product_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (product_valid_reg) begin
      sum_first_reg <= product_first_reg;
      sum_last_reg  <= product_last_reg;
      sum_shift_reg <= product_shift_reg;
      sum_re_reg    <= rr_wide + ii_wide + product_round_reg;
      sum_im_reg    <= ir_wide - ri_wide + product_round_reg;
    end
  end

  // scale and saturate
  wire signed [SUM_W-1:0] scaled_re = $signed(sum_re_reg) >>> sum_shift_reg;
  wire signed [SUM_W-1:0] scaled_im = $signed(sum_im_reg) >>> sum_shift_reg;
  wire re_high = !scaled_re[SUM_W-1] && (|scaled_re[SUM_W-2:DATA_W-1]);
  wire re_low = scaled_re[SUM_W-1] && !(&scaled_re[SUM_W-2:DATA_W-1]);
  wire im_high = !scaled_im[SUM_W-1] && (|scaled_im[SUM_W-2:DATA_W-1]);
  wire im_low = scaled_im[SUM_W-1] && !(&scaled_im[SUM_W-2:DATA_W-1]);
  wire [DATA_W-1:0] max_value = {1'b0, {(DATA_W - 1) {1'b1}}};
  wire [DATA_W-1:0] min_value = {1'b1, {(DATA_W - 1) {1'b0}}};
  wire [DATA_W-1:0] limited_re = re_high ? max_value : re_low ? min_value : scaled_re[DATA_W-1:0];
  wire [DATA_W-1:0] limited_im = im_high ? max_value : im_low ? min_value : scaled_im[DATA_W-1:0];
  wire sample_sat = re_high || re_low || im_high || im_low;

  // output register, zero outside a frame
  reg out_valid_reg;
  reg out_first_reg;
  reg out_last_reg;
  reg [DATA_W-1:0] out_re_reg;
  reg [DATA_W-1:0] out_im_reg;
  reg [TAG_W-1:0] out_tag_reg;
  reg out_inverse_reg;
  reg [SCHEDULE_W-1:0] out_schedule_reg;
  reg out_sat_reg;
  reg frame_sat_reg;

  wire frame_sat_next = (!sum_first_reg && frame_sat_reg) || sample_sat;
  wire descriptor_live = sum_valid_reg && sum_first_reg;

  // The output register holds the descriptor itself, because the next start
  // reloads tag_reg while this frame's last samples are still on their way.
  wire [TAG_W-1:0] out_tag_next = sum_first_reg ? tag_reg : out_tag_reg;
  wire [SCHEDULE_W-1:0] out_schedule_next = sum_first_reg ? schedule_reg : out_schedule_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      out_valid_reg    <= 1'b0;
      out_first_reg    <= 1'b0;
      out_last_reg     <= 1'b0;
      out_re_reg       <= {DATA_W{1'b0}};
      out_im_reg       <= {DATA_W{1'b0}};
      out_tag_reg      <= {TAG_W{1'b0}};
      out_inverse_reg  <= 1'b0;
      out_schedule_reg <= {SCHEDULE_W{1'b0}};
      out_sat_reg      <= 1'b0;
      frame_sat_reg    <= 1'b0;
    end else begin
      out_valid_reg    <= sum_valid_reg;
      out_first_reg    <= descriptor_live;
      out_last_reg     <= sum_valid_reg && sum_last_reg;
      out_re_reg       <= sum_valid_reg ? limited_re : {DATA_W{1'b0}};
      out_im_reg       <= sum_valid_reg ? limited_im : {DATA_W{1'b0}};
      out_tag_reg      <= sum_valid_reg ? out_tag_next : {TAG_W{1'b0}};
      out_inverse_reg  <= sum_valid_reg;
      out_schedule_reg <= sum_valid_reg ? out_schedule_next : {SCHEDULE_W{1'b0}};
      out_sat_reg      <= sum_valid_reg && sum_last_reg && frame_sat_next;
      if (sum_valid_reg) begin
        frame_sat_reg <= frame_sat_next;
      end
    end
  end

  assign m_valid = out_valid_reg;
  assign m_first = out_first_reg;
  assign m_last = out_last_reg;
  assign m_re = out_re_reg;
  assign m_im = out_im_reg;
  assign m_tag = out_tag_reg;
  assign m_inverse = out_inverse_reg;
  assign m_schedule = out_schedule_reg;
  assign m_sat = out_sat_reg;

  // The code RAM's read data arrives two edges after the read. The clock
  // must run for them on the code lane even when only the other lane outputs.
  reg [1:0] read_tail_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      read_tail_reg <= 2'b00;
    end else begin
      read_tail_reg <= {read_tail_reg[0], read_run_reg};
    end
  end

  assign busy = in_frame_reg || write_valid_reg || start_pending || read_run_reg || (|read_tail_reg) ||
      array_valid_reg || data_valid_reg || select_valid_reg || half_valid_reg ||
      product_valid_reg || sum_valid_reg || out_valid_reg;

endmodule
