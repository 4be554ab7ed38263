module sacq_resample_window (
    input  wire         code,
    input  wire [  8:0] sample_offset,
    input  wire [127:0] cur_word,
    input  wire [127:0] next_word,
    output wire [ 15:0] samples
);

  `include "sacq_defs.vh"

  localparam integer WINDOW_SAMPLES = 8;
  localparam integer WINDOW_W = WINDOW_SAMPLES * SAMPLE_W;
  localparam integer WORD_OFFSET_W = $clog2(BANK_WORD_SAMPLES);
  localparam integer GROUP_OFFSET_W = $clog2(WINDOW_SAMPLES);
  localparam integer GROUP_INDEX_W = WORD_OFFSET_W - GROUP_OFFSET_W;
  localparam integer CHIP_PHASE_W = $clog2(CHIP_SAMPLES);
  localparam integer CHIP_INDEX_W = $clog2(CODE_WORD_W);

  // bank samples
  // The window starts anywhere in the current word and may run into the
  // next one, so two aligned groups are picked and then shifted.
  wire [2*BANK_WORD_W-1:0] bank_pair = {next_word, cur_word};
  wire [GROUP_INDEX_W-1:0] group_index = sample_offset[WORD_OFFSET_W-1:GROUP_OFFSET_W];
  wire [GROUP_OFFSET_W-1:0] group_offset = sample_offset[GROUP_OFFSET_W-1:0];
  wire [2*WINDOW_W-1:0] group_pair = bank_pair[group_index*WINDOW_W+:2*WINDOW_W];
  wire [WINDOW_W-1:0] bank_samples = group_pair[group_offset*SAMPLE_W+:WINDOW_W];

  // code samples
  wire [2*CODE_WORD_W-1:0] code_pair = {next_word[CODE_WORD_W-1:0], cur_word[CODE_WORD_W-1:0]};
  wire [CHIP_INDEX_W-1:0] chip_index = sample_offset[CHIP_PHASE_W+CHIP_INDEX_W-1:CHIP_PHASE_W];
  wire [CHIP_PHASE_W-1:0] chip_phase = sample_offset[CHIP_PHASE_W-1:0];
  wire [CHIP_INDEX_W:0] now_index = {1'b0, chip_index};
  wire [CHIP_INDEX_W:0] following_index = now_index + 1'b1;
  wire chip_now = code_pair[now_index];
  wire chip_following = code_pair[following_index];
  wire [WINDOW_W-1:0] code_samples;

  genvar sample;
  generate
    for (sample = 0; sample < WINDOW_SAMPLES; sample = sample + 1) begin : g_code_sample
      localparam [CHIP_PHASE_W:0] POSITION = sample;
      wire [CHIP_PHASE_W:0] position = {1'b0, chip_phase} + POSITION;
      wire chip_bit = position[CHIP_PHASE_W] ? chip_following : chip_now;

      // a chip is a sample of magnitude 1 with the chip bit as sign
      assign code_samples[sample*SAMPLE_W+:SAMPLE_W] = {chip_bit, 1'b0};
    end
  endgenerate

  assign samples = code ? code_samples : bank_samples;

endmodule
