module sacq_trk (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        fe_clk,
    input  wire        fe_rst_n,
    input  wire [ 1:0] fe_sample,
    input  wire        test_en,
    output wire        irq,
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    input  wire [ 2:0] s_apb_pprot,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,
    input  wire        s_hit_valid,
    output wire        s_hit_ready,
    input  wire [ 7:0] s_hit_prn,
    input  wire [ 7:0] s_hit_seq,
    input  wire [13:0] s_hit_code_phase,
    input  wire [15:0] s_hit_doppler,
    input  wire [31:0] s_hit_peak,
    input  wire [31:0] s_hit_noise,
    input  wire [63:0] s_hit_start_count
);

  `include "sacq_trk_defs.vh"

  localparam integer CH = TRK_CHANNELS;

  // the protection field and the hit figures carry nothing the block uses
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] unused_pprot = s_apb_pprot;
  wire [31:0] unused_peak = s_hit_peak;
  wire [31:0] unused_noise = s_hit_noise;
  /* verilator lint_on UNUSEDSIGNAL */

  // resets
  wire bus_rst_n;
  wire fe_reset_n;

  sacq_reset_sync bus_reset (
      .clk   (clk),
      .arst_n(rst_n),
      .rst_n (bus_rst_n)
  );

  sacq_reset_sync fe_reset (
      .clk   (fe_clk),
      .arst_n(fe_rst_n),
      .rst_n (fe_reset_n)
  );

  // sample stage: sample_reg holds the sample whose count is count_reg
  wire [COUNT_W-1:0] live_count;
  reg  [        1:0] sample_reg;
  reg  [COUNT_W-1:0] count_reg;
  reg                count_valid_reg;

  sacq_sample_counter u_counter (
      .fe_clk  (fe_clk),
      .fe_rst_n(fe_reset_n),
      .count   (live_count)
  );

  always @(posedge fe_clk) begin
    if (!fe_reset_n) begin
      sample_reg      <= 2'b00;
      count_reg       <= {COUNT_W{1'b0}};
      count_valid_reg <= 1'b0;
    end else begin
      sample_reg      <= fe_sample;
      count_reg       <= live_count;
      count_valid_reg <= 1'b1;
    end
  end

  // bus bridge
  wire                        reg_req;
  wire                        reg_write;
  wire [      TRK_ADDR_W-1:0] reg_addr;
  wire [      TRK_DATA_W-1:0] reg_wdata;
  wire                        reg_strb_ok;
  wire                        reg_resp;
  wire [      TRK_DATA_W-1:0] reg_rdata;
  wire                        reg_slverr;
  wire                        hit_valid;
  wire                        hit_take;
  wire [           PRN_W-1:0] hit_prn;
  wire [           SEQ_W-1:0] hit_seq;
  wire [CODE_PHASE_W_HIT-1:0] hit_code_phase;
  wire [       DOPPLER_W-1:0] hit_doppler;
  wire [         COUNT_W-1:0] hit_start_count;

  sacq_trk_bridge u_bridge (
      .clk              (clk),
      .rst_n            (bus_rst_n),
      .arst_n           (rst_n),
      .fe_clk           (fe_clk),
      .fe_rst_n         (fe_reset_n),
      .fe_arst_n        (fe_rst_n),
      .s_apb_psel       (s_apb_psel),
      .s_apb_penable    (s_apb_penable),
      .s_apb_pwrite     (s_apb_pwrite),
      .s_apb_paddr      (s_apb_paddr),
      .s_apb_pwdata     (s_apb_pwdata),
      .s_apb_pstrb      (s_apb_pstrb),
      .s_apb_prdata     (s_apb_prdata),
      .s_apb_pready     (s_apb_pready),
      .s_apb_pslverr    (s_apb_pslverr),
      .s_hit_valid      (s_hit_valid),
      .s_hit_ready      (s_hit_ready),
      .s_hit_prn        (s_hit_prn),
      .s_hit_seq        (s_hit_seq),
      .s_hit_code_phase (s_hit_code_phase),
      .s_hit_doppler    (s_hit_doppler),
      .s_hit_start_count(s_hit_start_count),
      .reg_req          (reg_req),
      .reg_write        (reg_write),
      .reg_addr         (reg_addr),
      .reg_wdata        (reg_wdata),
      .reg_strb_ok      (reg_strb_ok),
      .reg_resp         (reg_resp),
      .reg_rdata        (reg_rdata),
      .reg_slverr       (reg_slverr),
      .hit_valid        (hit_valid),
      .hit_take         (hit_take),
      .hit_prn          (hit_prn),
      .hit_seq          (hit_seq),
      .hit_code_phase   (hit_code_phase),
      .hit_doppler      (hit_doppler),
      .hit_start_count  (hit_start_count)
  );

  // registers
  wire [              31:0] if_step;
  wire [              31:0] pll_pull_in;
  wire [              31:0] pll_track;
  wire [              31:0] fll_gain;
  wire [              31:0] dll_gain;
  wire [              31:0] lock_cfg;
  wire [              31:0] lock_time;
  wire [              31:0] pull_in_cfg;
  wire [              31:0] cn0_cfg;
  wire [     HIT_AGE_W-1:0] hit_age;
  wire [              13:0] power_force;
  wire                      sw_start;
  wire [ TRK_CHANNEL_W-1:0] sw_start_channel;
  wire [          G2_W-1:0] sw_start_g2;
  wire [       COUNT_W-1:0] sw_start_sample;
  wire [       PHASE_W-1:0] sw_start_code;
  wire [        STEP_W-1:0] sw_start_carrier;
  wire                      sw_start_no_bits;
  wire                      sw_refused_busy;
  wire                      sw_refused_late;
  wire                      drop_no_channel;
  wire                      drop_bad_prn;
  wire                      drop_ahead;
  wire                      drop_too_old;
  wire [            CH-1:0] ch_stop;
  wire [         CH*32-1:0] ch_status;
  wire [         CH*32-1:0] ch_source;
  wire [    CH*COUNT_W-1:0] ch_start_sample;
  wire [    CH*COUNT_W-1:0] ch_end_sample;
  wire [     CH*STEP_W-1:0] ch_carrier;
  wire [     CH*STEP_W-1:0] ch_code;
  wire [     CH*MEAS_W-1:0] ch_meas;
  wire [            CH-1:0] ch_lock_event;
  wire [            CH-1:0] ch_sync_event;
  wire [            CH-1:0] ch_loss_event;
  wire [            CH-1:0] ch_overrun_event;
  wire [            CH-1:0] ch_bit_valid;
  wire [            CH-1:0] ch_bit;
  wire [CH*BIT_INDEX_W-1:0] ch_bit_index;

  sacq_trk_regs u_regs (
      .fe_clk          (fe_clk),
      .fe_rst_n        (fe_reset_n),
      .count           (count_reg),
      .reg_req         (reg_req),
      .reg_write       (reg_write),
      .reg_addr        (reg_addr),
      .reg_wdata       (reg_wdata),
      .reg_strb_ok     (reg_strb_ok),
      .reg_resp        (reg_resp),
      .reg_rdata       (reg_rdata),
      .reg_slverr      (reg_slverr),
      .if_step         (if_step),
      .pll_pull_in     (pll_pull_in),
      .pll_track       (pll_track),
      .fll_gain        (fll_gain),
      .dll_gain        (dll_gain),
      .lock_cfg        (lock_cfg),
      .lock_time       (lock_time),
      .pull_in_cfg     (pull_in_cfg),
      .cn0_cfg         (cn0_cfg),
      .hit_age         (hit_age),
      .power_force     (power_force),
      .sw_start        (sw_start),
      .sw_start_channel(sw_start_channel),
      .sw_start_g2     (sw_start_g2),
      .sw_start_sample (sw_start_sample),
      .sw_start_code   (sw_start_code),
      .sw_start_carrier(sw_start_carrier),
      .sw_start_no_bits(sw_start_no_bits),
      .sw_refused_busy (sw_refused_busy),
      .sw_refused_late (sw_refused_late),
      .drop_no_channel (drop_no_channel),
      .drop_bad_prn    (drop_bad_prn),
      .drop_ahead      (drop_ahead),
      .drop_too_old    (drop_too_old),
      .ch_stop         (ch_stop),
      .ch_status       (ch_status),
      .ch_source       (ch_source),
      .ch_start_sample (ch_start_sample),
      .ch_end_sample   (ch_end_sample),
      .ch_carrier      (ch_carrier),
      .ch_code         (ch_code),
      .ch_meas         (ch_meas),
      .ch_lock_event   (ch_lock_event),
      .ch_sync_event   (ch_sync_event),
      .ch_loss_event   (ch_loss_event),
      .ch_overrun_event(ch_overrun_event),
      .ch_bit_valid    (ch_bit_valid),
      .ch_bit          (ch_bit),
      .ch_bit_index    (ch_bit_index),
      .irq             (irq)
  );

  // handoff
  wire [     CH-1:0] ch_idle;
  wire [     CH-1:0] start_valid;
  wire [START_W-1:0] start_data;

  sacq_trk_handoff u_handoff (
      .fe_clk          (fe_clk),
      .fe_rst_n        (fe_reset_n),
      .count           (count_reg),
      .if_step         (if_step),
      .hit_age         (hit_age),
      .hit_valid       (hit_valid),
      .hit_take        (hit_take),
      .hit_prn         (hit_prn),
      .hit_seq         (hit_seq),
      .hit_code_phase  (hit_code_phase),
      .hit_doppler     (hit_doppler),
      .hit_start_count (hit_start_count),
      .sw_start        (sw_start),
      .sw_start_channel(sw_start_channel),
      .sw_start_g2     (sw_start_g2),
      .sw_start_sample (sw_start_sample),
      .sw_start_code   (sw_start_code),
      .sw_start_carrier(sw_start_carrier),
      .sw_start_no_bits(sw_start_no_bits),
      .sw_refused_busy (sw_refused_busy),
      .sw_refused_late (sw_refused_late),
      .drop_no_channel (drop_no_channel),
      .drop_bad_prn    (drop_bad_prn),
      .drop_ahead      (drop_ahead),
      .drop_too_old    (drop_too_old),
      .ch_idle         (ch_idle),
      .start_valid     (start_valid),
      .start_data      (start_data)
  );

  // power
  wire [CH-1:0] ch_gclk;
  wire [CH-1:0] ch_busy;
  wire [CH-1:0] ch_req;
  wire          loop_gclk;
  wire          loop_busy;
  wire          ram_sleep;

  sacq_trk_power u_power (
      .fe_clk     (fe_clk),
      .fe_rst_n   (fe_reset_n),
      .test_en    (test_en),
      .power_force(power_force),
      .ch_busy    (ch_busy),
      .start_valid(start_valid),
      .ch_req     (ch_req),
      .loop_busy  (loop_busy),
      .ch_gclk    (ch_gclk),
      .loop_gclk  (loop_gclk),
      .ram_sleep  (ram_sleep)
  );

  // channels
  wire [CH*REQ_KIND_W-1:0] ch_req_kind;
  wire [    CH*DUMP_W-1:0] ch_dump;
  wire [    CH*STEP_W-1:0] ch_seed_doppler;
  wire [           CH-1:0] ch_seed_no_bits;
  wire [           CH-1:0] loop_take;
  wire [           CH-1:0] loop_done;
  wire [           CH-1:0] res_valid;
  wire [        RES_W-1:0] res_data;

  genvar channel;
  generate
    for (channel = 0; channel < CH; channel = channel + 1) begin : g_channel
      sacq_trk_channel u_channel (
          .fe_gclk      (ch_gclk[channel]),
          .fe_rst_n     (fe_reset_n),
          .count        (count_reg),
          .count_valid  (count_valid_reg),
          .sample       (sample_reg),
          .start_valid  (start_valid[channel]),
          .start_data   (start_data),
          .stop         (ch_stop[channel]),
          .busy         (ch_busy[channel]),
          .idle         (ch_idle[channel]),
          .req          (ch_req[channel]),
          .req_kind     (ch_req_kind[channel*REQ_KIND_W+:REQ_KIND_W]),
          .dump         (ch_dump[channel*DUMP_W+:DUMP_W]),
          .seed_doppler (ch_seed_doppler[channel*STEP_W+:STEP_W]),
          .seed_no_bits (ch_seed_no_bits[channel]),
          .take         (loop_take[channel]),
          .done         (loop_done[channel]),
          .res_valid    (res_valid[channel]),
          .res_data     (res_data),
          .status       (ch_status[channel*32+:32]),
          .source       (ch_source[channel*32+:32]),
          .start_sample (ch_start_sample[channel*COUNT_W+:COUNT_W]),
          .end_sample   (ch_end_sample[channel*COUNT_W+:COUNT_W]),
          .carrier      (ch_carrier[channel*STEP_W+:STEP_W]),
          .code         (ch_code[channel*STEP_W+:STEP_W]),
          .meas         (ch_meas[channel*MEAS_W+:MEAS_W]),
          .lock_event   (ch_lock_event[channel]),
          .sync_event   (ch_sync_event[channel]),
          .loss_event   (ch_loss_event[channel]),
          .overrun_event(ch_overrun_event[channel]),
          .bit_valid    (ch_bit_valid[channel]),
          .bit_value    (ch_bit[channel]),
          .bit_index    (ch_bit_index[channel*BIT_INDEX_W+:BIT_INDEX_W])
      );
    end
  endgenerate

  // loop engine
  sacq_trk_loop u_loop (
      .fe_gclk        (loop_gclk),
      .fe_rst_n       (fe_reset_n),
      .ch_req         (ch_req),
      .ch_req_kind    (ch_req_kind),
      .ch_dump        (ch_dump),
      .ch_seed_doppler(ch_seed_doppler),
      .ch_seed_no_bits(ch_seed_no_bits),
      .take           (loop_take),
      .done           (loop_done),
      .res_valid      (res_valid),
      .res_data       (res_data),
      .if_step        (if_step),
      .pll_pull_in    (pll_pull_in),
      .pll_track      (pll_track),
      .fll_gain       (fll_gain),
      .dll_gain       (dll_gain),
      .lock_cfg       (lock_cfg),
      .lock_time      (lock_time),
      .pull_in_cfg    (pull_in_cfg),
      .cn0_cfg        (cn0_cfg),
      .ram_sleep      (ram_sleep),
      .busy           (loop_busy)
  );

endmodule
