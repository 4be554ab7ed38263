module sacq_detector (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        flush,
    input  wire        sleep,
    output wire        awake,
    output wire        busy,
    input  wire        s_valid,
    input  wire        s_first,
    input  wire        s_last,
    input  wire [10:0] s_index,
    input  wire [15:0] s_re,
    input  wire [15:0] s_im,
    input  wire [18:0] s_tag,
    output wire        m_row_valid,
    output wire [ 4:0] m_row_index,
    output wire        m_row_job,
    output wire [27:0] m_row_peak,
    output wire [10:0] m_row_lag,
    output wire [27:0] m_row_second,
    output wire [10:0] m_row_second_lag,
    output wire [38:0] m_row_sum,
    output wire        m_row_sat
);

  `include "sacq_defs.vh"

  localparam SQUARE_W = 2 * DATA_W - 1;
  localparam ENERGY_W = 2 * DATA_W;
  localparam BLOCK_W = TAG_ROW_LSB - TAG_BLOCK_LSB;
  localparam TYPE_W = TAG_BLOCK_LSB - TAG_TYPE_LSB;
  localparam [POWER_W-1:0] POWER_MAX = {POWER_W{1'b1}};
  localparam [FFT_LOG2-1:0] EXCLUDE_HIGH = FFT_N[FFT_LOG2-1:0] - PEAK_EXCLUDE[FFT_LOG2-1:0];
  localparam [FFT_LOG2-1:0] EXCLUDE_LOW = PEAK_EXCLUDE[FFT_LOG2-1:0];

  // frame descriptor, taken with the first sample
  reg [TAG_W-1:0] tag_reg;
  wire [TAG_W-1:0] frame_tag = s_first ? s_tag : tag_reg;
  wire take = s_valid & ~flush & (frame_tag[TAG_TYPE_LSB+:TYPE_W] == FRAME_INVERSE);

  always @(posedge clk) begin
    if (s_valid && s_first) begin
      tag_reg <= s_tag;
    end
  end

  // input register
  reg                   in_valid_reg;
  reg                   in_first_reg;
  reg                   in_last_reg;
  reg                   in_block0_reg;
  reg                   in_last_block_reg;
  reg [    SHIFT_W-1:0] in_shift_reg;
  reg [ROW_INDEX_W-1:0] in_row_reg;
  reg                   in_job_reg;
  reg [   FFT_LOG2-1:0] in_index_reg;
  reg [     DATA_W-1:0] in_re_reg;
  reg [     DATA_W-1:0] in_im_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= take;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      in_first_reg      <= s_first;
      in_last_reg       <= s_last;
      in_block0_reg     <= (frame_tag[TAG_BLOCK_LSB+:BLOCK_W] == {BLOCK_W{1'b0}});
      in_last_block_reg <= frame_tag[TAG_LAST_BLOCK];
      in_shift_reg      <= frame_tag[TAG_PSHIFT_LSB+:SHIFT_W];
      in_row_reg        <= frame_tag[TAG_ROW_LSB+:ROW_INDEX_W];
      in_job_reg        <= frame_tag[TAG_JOB];
      in_index_reg      <= s_index;
      in_re_reg         <= s_re;
      in_im_reg         <= s_im;
    end
  end

  // squares, read as unsigned (2^30 at most)
  wire signed [     DATA_W-1:0] in_re_signed = in_re_reg;
  wire signed [     DATA_W-1:0] in_im_signed = in_im_reg;
  wire signed [   SQUARE_W-1:0] re_product = in_re_signed * in_re_signed;
  wire signed [   SQUARE_W-1:0] im_product = in_im_signed * in_im_signed;

  reg                           square_valid_reg;
  reg                           square_first_reg;
  reg                           square_last_reg;
  reg                           square_block0_reg;
  reg                           square_last_block_reg;
  reg         [    SHIFT_W-1:0] square_shift_reg;
  reg         [ROW_INDEX_W-1:0] square_row_reg;
  reg                           square_job_reg;
  reg         [   FFT_LOG2-1:0] square_index_reg;
  reg         [   SQUARE_W-1:0] square_re_reg;
  reg         [   SQUARE_W-1:0] square_im_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      square_valid_reg <= 1'b0;
    end else begin
      square_valid_reg <= in_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (in_valid_reg) begin
      square_first_reg      <= in_first_reg;
      square_last_reg       <= in_last_reg;
      square_block0_reg     <= in_block0_reg;
      square_last_block_reg <= in_last_block_reg;
      square_shift_reg      <= in_shift_reg;
      square_row_reg        <= in_row_reg;
      square_job_reg        <= in_job_reg;
      square_index_reg      <= in_index_reg;
      square_re_reg         <= re_product;
      square_im_reg         <= im_product;
    end
  end

  // energy
  wire [   ENERGY_W-1:0] energy_next = {1'b0, square_re_reg} + {1'b0, square_im_reg};

  reg                    energy_valid_reg;
  reg                    energy_first_reg;
  reg                    energy_last_reg;
  reg                    energy_block0_reg;
  reg                    energy_last_block_reg;
  reg  [    SHIFT_W-1:0] energy_shift_reg;
  reg  [ROW_INDEX_W-1:0] energy_row_reg;
  reg                    energy_job_reg;
  reg  [   FFT_LOG2-1:0] energy_index_reg;
  reg  [   ENERGY_W-1:0] energy_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      energy_valid_reg <= 1'b0;
    end else begin
      energy_valid_reg <= square_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (square_valid_reg) begin
      energy_first_reg      <= square_first_reg;
      energy_last_reg       <= square_last_reg;
      energy_block0_reg     <= square_block0_reg;
      energy_last_block_reg <= square_last_block_reg;
      energy_shift_reg      <= square_shift_reg;
      energy_row_reg        <= square_row_reg;
      energy_job_reg        <= square_job_reg;
      energy_index_reg      <= square_index_reg;
      energy_reg            <= energy_next;
    end
  end

  // power shift and clip
  wire [   ENERGY_W-1:0] shifted_energy = energy_reg >> energy_shift_reg;
  wire                   power_clip = |shifted_energy[ENERGY_W-1:POWER_W];

  reg                    power_valid_reg;
  reg                    power_first_reg;
  reg                    power_last_reg;
  reg                    power_block0_reg;
  reg                    power_last_block_reg;
  reg  [ROW_INDEX_W-1:0] power_row_reg;
  reg                    power_job_reg;
  reg  [   FFT_LOG2-1:0] power_index_reg;
  reg  [    POWER_W-1:0] power_reg;
  reg                    power_clip_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      power_valid_reg <= 1'b0;
    end else begin
      power_valid_reg <= energy_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (energy_valid_reg) begin
      power_first_reg      <= energy_first_reg;
      power_last_reg       <= energy_last_reg;
      power_block0_reg     <= energy_block0_reg;
      power_last_block_reg <= energy_last_block_reg;
      power_row_reg        <= energy_row_reg;
      power_job_reg        <= energy_job_reg;
      power_index_reg      <= energy_index_reg;
      power_reg            <= power_clip ? POWER_MAX : shifted_energy[POWER_W-1:0];
      power_clip_reg       <= power_clip;
    end
  end

  // cell accumulate, row buffer data returns now
  wire [      ROW_W-1:0] buffer_rdata;
  wire [      ROW_W-1:0] cell_base = power_block0_reg ? {ROW_W{1'b0}} : buffer_rdata;
  wire [      ROW_W-1:0] cell_next = cell_base + {{(ROW_W - POWER_W) {1'b0}}, power_reg};

  reg                    cell_valid_reg;
  reg                    cell_first_reg;
  reg                    cell_last_reg;
  reg                    cell_block0_reg;
  reg                    cell_last_block_reg;
  reg  [ROW_INDEX_W-1:0] cell_row_reg;
  reg                    cell_job_reg;
  reg  [   FFT_LOG2-1:0] cell_index_reg;
  reg  [      ROW_W-1:0] cell_reg;
  reg                    cell_clip_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      cell_valid_reg <= 1'b0;
    end else begin
      cell_valid_reg <= power_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (power_valid_reg) begin
      cell_first_reg      <= power_first_reg;
      cell_last_reg       <= power_last_reg;
      cell_block0_reg     <= power_block0_reg;
      cell_last_block_reg <= power_last_block_reg;
      cell_row_reg        <= power_row_reg;
      cell_job_reg        <= power_job_reg;
      cell_index_reg      <= power_index_reg;
      cell_reg            <= cell_next;
      cell_clip_reg       <= power_clip_reg;
    end
  end

  // row buffer
  // Requests go in one cycle ahead of the access, the read of a later block
  // from the input register and the write-back from the power stage. A cell
  // is written back three cycles after its read (odd, so the read and the
  // write of a cycle fall in different halves).
  wire buffer_read = in_valid_reg & ~in_block0_reg;
  wire buffer_write = power_valid_reg & ~power_last_block_reg;
  wire buffer_busy;

  sacq_row_buffer #(
      .INDEX_W(FFT_LOG2),
      .WIDTH  (ROW_W)
  ) u_row_buffer (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (flush),
      .sleep   (sleep),
      .awake   (awake),
      .busy    (buffer_busy),
      .rd_valid(buffer_read),
      .rd_index(in_index_reg),
      .rd_data (buffer_rdata),
      .wr_valid(buffer_write),
      .wr_index(power_index_reg),
      .wr_data (cell_next)
  );

  // row sum and saturation over the last block
  reg [ROW_SUM_W-1:0] sum_reg;
  reg sat_reg;
  reg [ROW_SUM_W-1:0] row_sum_reg;
  reg row_sat_reg;
  reg [ROW_INDEX_W-1:0] row_index_reg;
  reg row_job_reg;

  wire final_cell = cell_valid_reg & cell_last_block_reg;
  wire row_end = final_cell & cell_last_reg;
  wire [ROW_SUM_W-1:0] sum_base = cell_first_reg ? {ROW_SUM_W{1'b0}} : sum_reg;
  wire [ROW_SUM_W-1:0] sum_next = sum_base + {{(ROW_SUM_W - ROW_W) {1'b0}}, cell_reg};
  wire sat_next = (cell_first_reg & cell_block0_reg ? 1'b0 : sat_reg) | cell_clip_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      sat_reg <= 1'b0;
    end else if (cell_valid_reg) begin
      sat_reg <= sat_next;
    end
  end

  always @(posedge clk) begin
    if (final_cell) begin
      sum_reg <= sum_next;
    end
  end

  always @(posedge clk) begin
    if (row_end) begin
      row_sum_reg   <= sum_next;
      row_sat_reg   <= sat_next;
      row_index_reg <= cell_row_reg;
      row_job_reg   <= cell_job_reg;
    end
  end

  // sorted list of the six largest cells
  wire                         list_valid;
  wire [   TOP_LIST*ROW_W-1:0] list_value;
  wire [TOP_LIST*FFT_LOG2-1:0] list_index;
  wire                         list_busy;

  sacq_top6 #(
      .ENTRIES(TOP_LIST),
      .VALUE_W(ROW_W),
      .INDEX_W(FFT_LOG2)
  ) u_top6 (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .busy   (list_busy),
      .s_valid(final_cell),
      .s_first(cell_first_reg),
      .s_last (cell_last_reg),
      .s_value(cell_reg),
      .s_index(cell_index_reg),
      .m_valid(list_valid),
      .m_value(list_value),
      .m_index(list_index)
  );

  // lags and exclusion window around the peak
  wire [FFT_LOG2-1:0] list_lag [0:TOP_LIST-1];
  wire [TOP_LIST-1:1] list_far;

  genvar entry;
  genvar bit_index;
  generate
    for (entry = 0; entry < TOP_LIST; entry = entry + 1) begin : g_lag
      for (bit_index = 0; bit_index < FFT_LOG2; bit_index = bit_index + 1) begin : g_bit
        assign list_lag[entry][bit_index] = list_index[entry*FFT_LOG2+FFT_LOG2-1-bit_index];
      end
    end

    for (entry = 1; entry < TOP_LIST; entry = entry + 1) begin : g_far
      wire [FFT_LOG2-1:0] distance = list_lag[entry] - list_lag[0];
      assign list_far[entry] = (distance > EXCLUDE_LOW) & (distance < EXCLUDE_HIGH);
    end
  endgenerate

  reg                far_valid_reg;
  reg [TOP_LIST-1:1] far_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      far_valid_reg <= 1'b0;
    end else begin
      far_valid_reg <= list_valid;
    end
  end

  always @(posedge clk) begin
    if (list_valid) begin
      far_reg <= list_far;
    end
  end

  // second peak, the first listed cell outside the window
  reg [ROW_W-1:0] second_value;
  reg [FFT_LOG2-1:0] second_lag;
  integer candidate;

  always @(*) begin
    second_value = list_value[(TOP_LIST-1)*ROW_W+:ROW_W];
    second_lag   = list_lag[TOP_LIST-1];
    for (candidate = TOP_LIST - 2; candidate >= 1; candidate = candidate - 1) begin
      if (far_reg[candidate]) begin
        second_value = list_value[candidate*ROW_W+:ROW_W];
        second_lag   = list_lag[candidate];
      end
    end
  end

  // row result
  reg                   result_valid_reg;
  reg [ROW_INDEX_W-1:0] result_index_reg;
  reg                   result_job_reg;
  reg [      ROW_W-1:0] result_peak_reg;
  reg [   FFT_LOG2-1:0] result_lag_reg;
  reg [      ROW_W-1:0] result_second_reg;
  reg [   FFT_LOG2-1:0] result_second_lag_reg;
  reg [  ROW_SUM_W-1:0] result_sum_reg;
  reg                   result_sat_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      result_valid_reg <= 1'b0;
    end else begin
      result_valid_reg <= far_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (far_valid_reg) begin
      result_index_reg      <= row_index_reg;
      result_job_reg        <= row_job_reg;
      result_peak_reg       <= list_value[ROW_W-1:0];
      result_lag_reg        <= list_lag[0];
      result_second_reg     <= second_value;
      result_second_lag_reg <= second_lag;
      result_sum_reg        <= row_sum_reg;
      result_sat_reg        <= row_sat_reg;
    end
  end

  assign m_row_valid = result_valid_reg;
  assign m_row_index = result_index_reg;
  assign m_row_job = result_job_reg;
  assign m_row_peak = result_peak_reg;
  assign m_row_lag = result_lag_reg;
  assign m_row_second = result_second_reg;
  assign m_row_second_lag = result_second_lag_reg;
  assign m_row_sum = result_sum_reg;
  assign m_row_sat = result_sat_reg;

  assign busy = in_valid_reg | square_valid_reg | energy_valid_reg | power_valid_reg |
      cell_valid_reg | buffer_busy | list_busy | far_valid_reg | result_valid_reg;

endmodule
