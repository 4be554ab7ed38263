module sacq_trk_loop (
    input  wire          fe_gclk,
    input  wire          fe_rst_n,
    input  wire [  11:0] ch_req,
    input  wire [  23:0] ch_req_kind,
    input  wire [1403:0] ch_dump,
    input  wire [ 383:0] ch_seed_doppler,
    input  wire [  11:0] ch_seed_no_bits,
    output wire [  11:0] take,
    output wire [  11:0] done,
    output wire [  11:0] res_valid,
    output wire [ 102:0] res_data,
    input  wire [  31:0] if_step,
    input  wire [  31:0] pll_pull_in,
    input  wire [  31:0] pll_track,
    input  wire [  31:0] fll_gain,
    input  wire [  31:0] dll_gain,
    input  wire [  31:0] lock_cfg,
    input  wire [  31:0] lock_time,
    input  wire [  31:0] pull_in_cfg,
    input  wire [  31:0] cn0_cfg,
    input  wire          ram_sleep,
    output wire          busy
);

  `include "sacq_trk_defs.vh"
  `include "sacq_trk_loop_defs.vh"

  localparam integer CH = TRK_CHANNELS;
  localparam integer CHANNEL_W = TRK_CHANNEL_W;

  // sequencer
  wire                    grant_enable;
  wire                    grant;
  wire [   CHANNEL_W-1:0] grant_channel;
  wire [STATE_CODE_W-1:0] state;
  wire [STEP_COUNT_W-1:0] step;
  wire [   CHANNEL_W-1:0] channel;
  wire                    awake;
  // for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire                    ram_access;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                    write_issue;
  wire                    last_write;
  wire                    loaded;
  wire                    cross_wait;
  wire                    close;
  wire                    estimate;
  wire                    cordic_done;

  // The kind is read in the take cycle, because a stop can replace a waiting
  // dump request between the grant and the take.
  // The channel buses are padded to a power of two, so an index past the
  // last channel reads zeros instead of an undefined value.
  localparam integer CH_PAD = 1 << CHANNEL_W;
  wire [CH_PAD-1:0] req_padded = {{(CH_PAD - CH) {1'b0}}, ch_req};
  wire [CH_PAD*REQ_KIND_W-1:0] kind_padded = {{((CH_PAD - CH) * REQ_KIND_W) {1'b0}}, ch_req_kind};
  wire [CH_PAD*STEP_W-1:0] seed_padded = {{((CH_PAD - CH) * STEP_W) {1'b0}}, ch_seed_doppler};
  wire [CH_PAD-1:0] no_bits_padded = {{(CH_PAD - CH) {1'b0}}, ch_seed_no_bits};
  wire [CH_PAD*DUMP_W-1:0] dump_padded = {{((CH_PAD - CH) * DUMP_W) {1'b0}}, ch_dump};

  wire take_valid = req_padded[channel];
  wire [REQ_KIND_W-1:0] take_kind = kind_padded[channel*REQ_KIND_W+:REQ_KIND_W];
  wire [DUMP_W-1:0] dump_word = dump_padded[channel*DUMP_W+:DUMP_W];
  wire in_take = (state == ST_TAKE);

  sacq_trk_loop_arb #(
      .CHANNELS (CH),
      .CHANNEL_W(CHANNEL_W)
  ) u_arb (
      .fe_gclk      (fe_gclk),
      .fe_rst_n     (fe_rst_n),
      .req          (ch_req),
      .enable       (grant_enable),
      .grant        (grant),
      .grant_channel(grant_channel)
  );

  sacq_trk_loop_seq u_seq (
      .fe_gclk      (fe_gclk),
      .fe_rst_n     (fe_rst_n),
      .ram_sleep    (ram_sleep),
      .awake        (awake),
      .grant_enable (grant_enable),
      .grant        (grant),
      .grant_channel(grant_channel),
      .take_valid   (take_valid),
      .take_kind    (take_kind),
      .cordic_done  (cordic_done),
      .loaded       (loaded),
      .close        (close),
      .estimate     (estimate),
      .last_write   (last_write),
      .state        (state),
      .step         (step),
      .channel      (channel),
      .write_issue  (write_issue),
      .cross_wait   (cross_wait),
      .busy         (busy)
  );

  // request capture
  reg [ACC_W-1:0] ie_reg;
  reg [ACC_W-1:0] qe_reg;
  reg [ACC_W-1:0] ip_reg;
  reg [ACC_W-1:0] qp_reg;
  reg [ACC_W-1:0] il_reg;
  reg [ACC_W-1:0] ql_reg;
  reg [GEN_W-1:0] generation_reg;
  reg [ MS_W-1:0] ms_reg;

  always @(posedge fe_gclk) begin
    if (in_take && take_kind == REQ_DUMP) begin
      ie_reg         <= dump_word[DUMP_IE_LSB+:ACC_W];
      qe_reg         <= dump_word[DUMP_QE_LSB+:ACC_W];
      ip_reg         <= dump_word[DUMP_IP_LSB+:ACC_W];
      qp_reg         <= dump_word[DUMP_QP_LSB+:ACC_W];
      il_reg         <= dump_word[DUMP_IL_LSB+:ACC_W];
      ql_reg         <= dump_word[DUMP_QL_LSB+:ACC_W];
      generation_reg <= dump_word[DUMP_GEN_LSB+:GEN_W];
      ms_reg         <= dump_word[DUMP_MS_LSB+:MS_W];
    end
  end

  // loop state fields
  wire [       FREQ_W-1:0] w;
  wire [        ACC_W-1:0] ipp;
  wire [        ACC_W-1:0] qpp;
  wire [LOCK_FILTER_W-1:0] lf;
  wire                     ok;
  wire                     bad;
  wire                     block_active;
  wire [  BLOCK_SUM_W-1:0] ib;
  wire [  BLOCK_SUM_W-1:0] qb;
  wire [  BLOCK_SUM_W-1:0] ih;
  wire [  BLOCK_SUM_W-1:0] qh;
  wire [  BLOCK_SUM_W-1:0] ab;
  wire [     PREFIX_W-1:0] imax;
  wire [     PREFIX_W-1:0] imin;
  wire [  BLOCK_SUM_W-1:0] ibp;
  wire [     PREFIX_W-1:0] maxp;
  wire [     PREFIX_W-1:0] minp;
  wire [  BLOCK_SUM_W-1:0] abp;
  wire [  BLOCK_SUM_W-1:0] ihp;
  wire [  BLOCK_SUM_W-1:0] qhp;
  wire [    AVERAGE_W-1:0] average;
  wire [    COUNTER_W-1:0] pull;
  wire [    COUNTER_W-1:0] mode_count;
  wire                     track;
  wire                     synced;
  wire                     no_bits;
  wire                     active;
  wire [         MS_W-1:0] best;
  wire [       HIST_W-1:0] best_count;
  wire [       HIST_W-1:0] second;
  wire [       HIST_W-1:0] bin;
  wire [    BIT_SUM_W-1:0] bit_sum;
  wire [  BIT_INDEX_W-1:0] bit_index;
  wire [     CN0_S1_W-1:0] s1;
  wire [     CN0_S2_W-1:0] s2;
  wire [  COUNT_CN0_W-1:0] cn0_count;
  wire [        CN0_W-1:0] cn0;

  // field writes
  wire                     w_write;
  wire [       FREQ_W-1:0] w_next;
  wire                     prompt_write;
  wire [        ACC_W-1:0] ipp_next;
  wire [        ACC_W-1:0] qpp_next;
  wire                     block_write;
  wire                     block_active_next;
  wire [  BLOCK_SUM_W-1:0] ib_next;
  wire [  BLOCK_SUM_W-1:0] qb_next;
  wire [  BLOCK_SUM_W-1:0] ih_next;
  wire [  BLOCK_SUM_W-1:0] qh_next;
  wire [  BLOCK_SUM_W-1:0] ab_next;
  wire [     PREFIX_W-1:0] imax_next;
  wire [     PREFIX_W-1:0] imin_next;
  wire                     prior_block_write;
  wire                     prior_half_write;
  wire                     average_write;
  wire [    AVERAGE_W-1:0] average_next;
  wire                     lf_write;
  wire [LOCK_FILTER_W-1:0] lf_next;
  wire                     ok_next;
  wire                     bad_next;
  wire                     lock_write;
  wire [    COUNTER_W-1:0] pull_next;
  wire [    COUNTER_W-1:0] mode_count_next;
  wire                     track_next;
  wire                     sync_write;
  wire [       HIST_W-1:0] bin_next;
  wire [         MS_W-1:0] best_next;
  wire [       HIST_W-1:0] best_count_next;
  wire [       HIST_W-1:0] second_next;
  wire                     synced_next;
  wire                     active_write;
  wire                     active_next;
  wire                     bit_sum_write;
  wire [    BIT_SUM_W-1:0] bit_sum_next;
  wire                     bit_index_write;
  wire [  BIT_INDEX_W-1:0] bit_index_next;
  wire                     sums_write;
  wire [     CN0_S1_W-1:0] s1_next;
  wire [     CN0_S2_W-1:0] s2_next;
  wire [  COUNT_CN0_W-1:0] cn0_count_next;
  wire                     cn0_write;
  wire [        CN0_W-1:0] cn0_next;

  sacq_trk_loop_state u_state (
      .fe_gclk          (fe_gclk),
      .fe_rst_n         (fe_rst_n),
      .ram_sleep        (ram_sleep),
      .awake            (awake),
      .ram_access       (ram_access),
      .channel          (channel),
      .take             (in_take),
      .take_dump        (take_valid && take_kind == REQ_DUMP),
      .seed             (in_take && take_kind == REQ_START),
      .seed_doppler     (seed_padded[channel*STEP_W+:STEP_W]),
      .seed_no_bits     (no_bits_padded[channel]),
      .write_issue      (write_issue),
      .write_word       (step[WORD_W-1:0]),
      .last_write       (last_write),
      .loaded           (loaded),
      .w                (w),
      .ipp              (ipp),
      .qpp              (qpp),
      .lf               (lf),
      .ok               (ok),
      .bad              (bad),
      .block_active     (block_active),
      .ib               (ib),
      .qb               (qb),
      .ih               (ih),
      .qh               (qh),
      .ab               (ab),
      .imax             (imax),
      .imin             (imin),
      .ibp              (ibp),
      .maxp             (maxp),
      .minp             (minp),
      .abp              (abp),
      .ihp              (ihp),
      .qhp              (qhp),
      .average          (average),
      .pull             (pull),
      .mode_count       (mode_count),
      .track            (track),
      .synced           (synced),
      .no_bits          (no_bits),
      .active           (active),
      .best             (best),
      .best_count       (best_count),
      .second           (second),
      .bin_index        (ms_reg),
      .bin              (bin),
      .bit_sum          (bit_sum),
      .bit_index        (bit_index),
      .s1               (s1),
      .s2               (s2),
      .cn0_count        (cn0_count),
      .cn0              (cn0),
      .w_write          (w_write),
      .w_next           (w_next),
      .prompt_write     (prompt_write),
      .ipp_next         (ipp_next),
      .qpp_next         (qpp_next),
      .block_write      (block_write),
      .block_active_next(block_active_next),
      .ib_next          (ib_next),
      .qb_next          (qb_next),
      .ih_next          (ih_next),
      .qh_next          (qh_next),
      .ab_next          (ab_next),
      .imax_next        (imax_next),
      .imin_next        (imin_next),
      .prior_block_write(prior_block_write),
      .prior_half_write (prior_half_write),
      .average_write    (average_write),
      .average_next     (average_next),
      .lf_write         (lf_write),
      .lf_next          (lf_next),
      .ok_next          (ok_next),
      .bad_next         (bad_next),
      .lock_write       (lock_write),
      .pull_next        (pull_next),
      .mode_count_next  (mode_count_next),
      .track_next       (track_next),
      .sync_write       (sync_write),
      .bin_next         (bin_next),
      .best_next        (best_next),
      .best_count_next  (best_count_next),
      .second_next      (second_next),
      .synced_next      (synced_next),
      .active_write     (active_write),
      .active_next      (active_next),
      .bit_sum_write    (bit_sum_write),
      .bit_sum_next     (bit_sum_next),
      .bit_index_write  (bit_index_write),
      .bit_index_next   (bit_index_next),
      .sums_write       (sums_write),
      .s1_next          (s1_next),
      .s2_next          (s2_next),
      .cn0_count_next   (cn0_count_next),
      .cn0_write        (cn0_write),
      .cn0_next         (cn0_next)
  );

  // discriminators
  wire [SUM_W-1:0] sum;
  wire [ANGLE_W-1:0] cordic_angle;
  wire [ANGLE_W-1:0] theta;
  wire [ANGLE_W-1:0] phi;
  wire [ANGLE_W-1:0] d;
  wire [VALUE_W-1:0] fll_x;
  wire [VALUE_W-1:0] fll_y;
  wire [VALUE_W-1:0] block_x;
  wire [VALUE_W-1:0] block_y;
  wire freq_issue;
  wire freq_first;
  wire freq_negate;
  wire [A_W-1:0] freq_a;
  wire [B_W-1:0] freq_b;

  sacq_trk_loop_freq u_freq (
      .fe_gclk      (fe_gclk),
      .state        (state),
      .step         (step),
      .cross_wait   (cross_wait),
      .fll_wide_time(pull_in_cfg[31:24]),
      .track        (track),
      .no_bits      (no_bits),
      .pull         (pull),
      .ip           (ip_reg),
      .qp           (qp_reg),
      .ipp          (ipp),
      .qpp          (qpp),
      .sum          (sum[VALUE_W-1:0]),
      .alu_issue    (freq_issue),
      .alu_first    (freq_first),
      .alu_negate   (freq_negate),
      .alu_a        (freq_a),
      .alu_b        (freq_b),
      .fll_x        (fll_x),
      .fll_y        (fll_y),
      .cordic_done  (cordic_done),
      .cordic_angle (cordic_angle),
      .phi          (phi),
      .prompt_write (prompt_write),
      .ipp_next     (ipp_next),
      .qpp_next     (qpp_next)
  );

  sacq_trk_loop_disc u_disc (
      .fe_gclk     (fe_gclk),
      .fe_rst_n    (fe_rst_n),
      .state       (state),
      .step        (step),
      .ie          (ie_reg),
      .qe          (qe_reg),
      .ip          (ip_reg),
      .qp          (qp_reg),
      .il          (il_reg),
      .ql          (ql_reg),
      .fll_x       (fll_x),
      .fll_y       (fll_y),
      .block_x     (block_x),
      .block_y     (block_y),
      .cordic_done (cordic_done),
      .cordic_angle(cordic_angle),
      .theta       (theta),
      .d           (d)
  );

  // filters, lock and loss, data bits and C/N0
  wire filter_issue;
  wire filter_first;
  wire [SHIFT_W-1:0] filter_shift;
  wire [A_W-1:0] filter_a;
  wire [B_W-1:0] filter_b;
  wire [STEP_W-1:0] carrier;
  wire [STEP_W-1:0] code;

  sacq_trk_loop_filter u_filter (
      .fe_gclk      (fe_gclk),
      .state        (state),
      .step         (step),
      .if_step      (if_step),
      .pll_pull_in  (pll_pull_in),
      .pll_track    (pll_track),
      .fll_gain     (fll_gain),
      .dll_gain     (dll_gain),
      .track        (track),
      .ok           (ok),
      .theta        (theta),
      .phi          (phi),
      .d            (d),
      .w            (w),
      .average      (average),
      .sum          (sum),
      .alu_issue    (filter_issue),
      .alu_first    (filter_first),
      .alu_shift    (filter_shift),
      .alu_a        (filter_a),
      .alu_b        (filter_b),
      .w_write      (w_write),
      .w_next       (w_next),
      .average_write(average_write),
      .average_next (average_next),
      .carrier      (carrier),
      .code         (code)
  );

  wire lock_issue;
  wire lock_first;
  wire lock_negate;
  wire [SHIFT_W-1:0] lock_shift;
  wire [A_W-1:0] lock_a;
  wire [B_W-1:0] lock_b;
  wire lost;

  sacq_trk_loop_lock u_lock (
      .fe_gclk          (fe_gclk),
      .state            (state),
      .step             (step),
      .lock_cfg         (lock_cfg),
      .lock_time        (lock_time),
      .pull_in_cfg      (pull_in_cfg),
      .ms               (ms_reg),
      .ip               (ip_reg),
      .qp               (qp_reg),
      .sum              (sum),
      .cordic_done      (cordic_done),
      .cordic_angle     (cordic_angle),
      .lf               (lf),
      .ok               (ok),
      .bad              (bad),
      .block_active     (block_active),
      .ib               (ib),
      .qb               (qb),
      .ih               (ih),
      .qh               (qh),
      .ab               (ab),
      .imax             (imax),
      .imin             (imin),
      .ibp              (ibp),
      .maxp             (maxp),
      .minp             (minp),
      .abp              (abp),
      .ihp              (ihp),
      .qhp              (qhp),
      .synced           (synced),
      .no_bits          (no_bits),
      .best             (best),
      .track            (track),
      .pull             (pull),
      .mode_count       (mode_count),
      .alu_issue        (lock_issue),
      .alu_first        (lock_first),
      .alu_negate       (lock_negate),
      .alu_shift        (lock_shift),
      .alu_a            (lock_a),
      .alu_b            (lock_b),
      .block_write      (block_write),
      .block_active_next(block_active_next),
      .ib_next          (ib_next),
      .qb_next          (qb_next),
      .ih_next          (ih_next),
      .qh_next          (qh_next),
      .ab_next          (ab_next),
      .imax_next        (imax_next),
      .imin_next        (imin_next),
      .close            (close),
      .prior_block_write(prior_block_write),
      .prior_half_write (prior_half_write),
      .block_x          (block_x),
      .block_y          (block_y),
      .lf_write         (lf_write),
      .lf_next          (lf_next),
      .ok_next          (ok_next),
      .bad_next         (bad_next),
      .lock_write       (lock_write),
      .pull_next        (pull_next),
      .mode_count_next  (mode_count_next),
      .track_next       (track_next),
      .lost             (lost)
  );

  wire result_valid;
  wire result_bit;
  wire [BIT_INDEX_W-1:0] result_index;

  sacq_trk_loop_bits u_bits (
      .fe_gclk        (fe_gclk),
      .state          (state),
      .bitsync_margin (pull_in_cfg[23:16]),
      .ms             (ms_reg),
      .ip             (ip_reg),
      .ipp            (ipp),
      .track          (track),
      .synced         (synced),
      .no_bits        (no_bits),
      .active         (active),
      .best           (best),
      .best_count     (best_count),
      .second         (second),
      .bin            (bin),
      .bit_sum        (bit_sum),
      .bit_index      (bit_index),
      .sync_write     (sync_write),
      .bin_next       (bin_next),
      .best_next      (best_next),
      .best_count_next(best_count_next),
      .second_next    (second_next),
      .synced_next    (synced_next),
      .active_write   (active_write),
      .active_next    (active_next),
      .bit_sum_write  (bit_sum_write),
      .bit_sum_next   (bit_sum_next),
      .bit_index_write(bit_index_write),
      .bit_index_next (bit_index_next),
      .result_valid   (result_valid),
      .result_bit     (result_bit),
      .result_index   (result_index)
  );

  wire cn0_issue;
  wire cn0_first;
  wire [SHIFT_W-1:0] cn0_shift;
  wire [A_W-1:0] cn0_a;
  wire [B_W-1:0] cn0_b;

  sacq_trk_loop_cn0 u_cn0 (
      .fe_gclk       (fe_gclk),
      .state         (state),
      .step          (step),
      .cn0_cfg       (cn0_cfg),
      .ip            (ip_reg),
      .sum           (sum),
      .s1            (s1),
      .s2            (s2),
      .cn0_count     (cn0_count),
      .alu_issue     (cn0_issue),
      .alu_first     (cn0_first),
      .alu_shift     (cn0_shift),
      .alu_a         (cn0_a),
      .alu_b         (cn0_b),
      .estimate      (estimate),
      .sums_write    (sums_write),
      .s1_next       (s1_next),
      .s2_next       (s2_next),
      .cn0_count_next(cn0_count_next),
      .cn0_write     (cn0_write),
      .cn0_next      (cn0_next)
  );

  // multiplier, shared by the steps of one state at a time
  reg               alu_issue;
  reg               alu_first;
  reg               alu_negate;
  reg [SHIFT_W-1:0] alu_shift;
  reg [    A_W-1:0] alu_a;
  reg [    B_W-1:0] alu_b;

  always @(*) begin
    alu_issue  = freq_issue;
    alu_first  = freq_first;
    alu_negate = freq_negate;
    alu_shift  = {SHIFT_W{1'b0}};
    alu_a      = freq_a;
    alu_b      = freq_b;
    if (filter_issue) begin
      alu_issue  = 1'b1;
      alu_first  = filter_first;
      alu_negate = 1'b0;
      alu_shift  = filter_shift;
      alu_a      = filter_a;
      alu_b      = filter_b;
    end else if (lock_issue) begin
      alu_issue  = 1'b1;
      alu_first  = lock_first;
      alu_negate = lock_negate;
      alu_shift  = lock_shift;
      alu_a      = lock_a;
      alu_b      = lock_b;
    end else if (cn0_issue) begin
      alu_issue  = 1'b1;
      alu_first  = cn0_first;
      alu_negate = 1'b0;
      alu_shift  = cn0_shift;
      alu_a      = cn0_a;
      alu_b      = cn0_b;
    end
  end

  sacq_trk_loop_alu u_alu (
      .fe_gclk (fe_gclk),
      .fe_rst_n(fe_rst_n),
      .issue   (alu_issue),
      .first   (alu_first),
      .negate  (alu_negate),
      .shift   (alu_shift),
      .a       (alu_a),
      .b       (alu_b),
      .sum     (sum)
  );

  // result word
  reg  [RES_W-1:0] result_reg;
  wire [ MS_W-1:0] position = synced ? best : {MS_W{1'b0}};

  always @(posedge fe_gclk) begin
    if (last_write && state == ST_WRITE) begin
      result_reg <= {
        result_index,
        result_bit,
        result_valid,
        lost,
        cn0,
        position,
        synced,
        ok,
        track,
        generation_reg,
        code,
        carrier
      };
    end
  end

  // outputs
  wire [CH-1:0] channel_one_hot = {{(CH - 1) {1'b0}}, 1'b1} << channel;

  assign take = (in_take && take_valid) ? channel_one_hot : {CH{1'b0}};
  assign done = (state == ST_FINISH) ? channel_one_hot : {CH{1'b0}};
  assign res_valid = (state == ST_RESULT) ? channel_one_hot : {CH{1'b0}};
  assign res_data = result_reg;

endmodule
