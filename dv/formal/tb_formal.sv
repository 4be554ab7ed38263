// initial values and a run-time clock period are usual in a testbench
/* verilator lint_off PROCASSINIT */
/* verilator lint_off ZERODLY */
module tb_formal;

  localparam int CYCLES = 200000;

  // clocks
  logic clk = 1'b0;
  logic wr_clk = 1'b0;
  logic rd_clk = 1'b0;
  int   wr_half = 7;

  always #5 clk = ~clk;
  always #(wr_half) wr_clk = ~wr_clk;
  always #3 rd_clk = ~rd_clk;

  logic rst_n = 1'b0;
  logic wr_rst_n = 1'b0;
  logic rd_rst_n = 1'b0;

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  // fifos, one of a depth that is not a power of two
  logic       fifo_flush;
  logic [1:0] fifo_s_valid;
  logic [1:0] fifo_m_ready;
  logic [7:0] fifo_s_data;

  formal_fifo #(
      .WIDTH(8),
      .DEPTH(3)
  ) fifo3 (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (fifo_flush),
      .s_valid(fifo_s_valid[0]),
      .s_data (fifo_s_data),
      .m_ready(fifo_m_ready[0])
  );

  formal_fifo #(
      .WIDTH(8),
      .DEPTH(4)
  ) fifo4 (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (fifo_flush),
      .s_valid(fifo_s_valid[1]),
      .s_data (fifo_s_data),
      .m_ready(fifo_m_ready[1])
  );

  // crossing fifo
  logic       async_s_valid;
  logic [7:0] async_s_data;
  logic       async_rd_enable;
  logic       async_m_ready;

  formal_async_fifo #(
      .WIDTH (8),
      .ADDR_W(3)
  ) async_fifo (
      .wr_clk   (wr_clk),
      .wr_rst_n (wr_rst_n),
      .s_valid  (async_s_valid),
      .s_data   (async_s_data),
      .rd_clk   (rd_clk),
      .rd_enable(async_rd_enable),
      .rd_rst_n (rd_rst_n),
      .m_ready  (async_m_ready)
  );

  // snapshot bank arbiter
  localparam int BANKS = 4;

  logic [BANKS-1:0] arb_sleep = '0;
  logic             arb_wr_valid;
  logic [      3:0] arb_wr_bank;
  logic [      7:0] arb_wr_addr;
  logic [    127:0] arb_wr_data;
  logic             arb_crs_valid;
  logic [      3:0] arb_crs_bank;
  logic [      7:0] arb_crs_addr;
  logic             arb_fin_valid;
  logic [      3:0] arb_fin_bank;
  logic [      7:0] arb_fin_addr;

  formal_arb #(
      .BANKS(BANKS)
  ) arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .sleep      (arb_sleep),
      .s_wr_valid (arb_wr_valid),
      .s_wr_bank  (arb_wr_bank),
      .s_wr_addr  (arb_wr_addr),
      .s_wr_data  (arb_wr_data),
      .s_crs_valid(arb_crs_valid),
      .s_crs_bank (arb_crs_bank),
      .s_crs_addr (arb_crs_addr),
      .s_fin_valid(arb_fin_valid),
      .s_fin_bank (arb_fin_bank),
      .s_fin_addr (arb_fin_addr)
  );

  // code RAM
  localparam int CODE_SLOTS = 32;

  logic        code_sleep = 1'b0;
  logic        code_rs_valid;
  logic [ 5:0] code_rs_slot;
  logic [ 4:0] code_rs_word;
  logic        code_fin_valid;
  logic [ 5:0] code_fin_slot;
  logic [ 4:0] code_fin_word;
  logic        code_apb_valid;
  logic        code_apb_write;
  logic [ 5:0] code_apb_slot;
  logic [ 4:0] code_apb_word;
  logic [31:0] code_apb_wdata;

  formal_code_ram #(
      .CODE_SLOTS(CODE_SLOTS)
  ) code_ram (
      .clk        (clk),
      .rst_n      (rst_n),
      .sleep      (code_sleep),
      .s_rs_valid (code_rs_valid),
      .s_rs_slot  (code_rs_slot),
      .s_rs_word  (code_rs_word),
      .s_fin_valid(code_fin_valid),
      .s_fin_slot (code_fin_slot),
      .s_fin_word (code_fin_word),
      .s_apb_valid(code_apb_valid),
      .s_apb_write(code_apb_write),
      .s_apb_slot (code_apb_slot),
      .s_apb_word (code_apb_word),
      .s_apb_wdata(code_apb_wdata)
  );

  // sequencer, with no frame traffic: jobs retire as capture errors or aborted
  logic        seq_job_valid = 1'b0;
  logic [ 7:0] seq_job_seq;
  logic [ 7:0] seq_job_prn;
  logic [ 5:0] seq_job_slot;
  logic [ 4:0] seq_job_m;
  logic [ 3:0] seq_filled = 4'b0011;
  logic        seq_abort;
  logic        seq_rec_ready;

  formal_seq seq (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_job_valid       (seq_job_valid),
      .s_job_seq         (seq_job_seq),
      .s_job_prn         (seq_job_prn),
      .s_job_slot        (seq_job_slot),
      .s_job_center      (8'd0),
      .s_job_rows        (5'd3),
      .s_job_m           (seq_job_m),
      .s_job_threshold   (16'd0),
      .cfg_if_step       (32'h4000_0000),
      .cfg_scale_code    (11'd0),
      .cfg_scale_signal  (11'd0),
      .cfg_scale_inverse (11'h03f),
      .cfg_prod_shift    (5'd7),
      .cfg_power_shift   (5'd7),
      .cfg_fine_threshold(16'h0628),
      .cfg_candidates    (3'd4),
      .cap_filled        (seq_filled),
      .cap_running       (1'b0),
      .abort_req         (seq_abort),
      .m_rec_ready       (seq_rec_ready),
      .m_rs_cmd_ready    (1'b0),
      .rs_frame_ready    (1'b0),
      .sp_bank_written   (4'd0),
      .sp_code_written   (1'b0),
      .sp_out_last       (1'b0),
      .sp_out_sat        (1'b0),
      .sp_out_tag        ('0),
      .fft_out_last      (1'b0),
      .fft_out_sat       (1'b0),
      .fft_out_tag       ('0),
      .det_row_valid     (1'b0),
      .det_row_index     (5'd0),
      .det_row_job       (1'b0),
      .det_row_peak      ('0),
      .det_row_lag       ('0),
      .det_row_second    ('0),
      .det_row_second_lag('0),
      .det_row_sum       ('0),
      .det_row_sat       (1'b0),
      .m_fine_ready      (1'b0),
      .s_fine_valid      (1'b0),
      .s_fine_peak       ('0),
      .s_fine_tap        ('0),
      .s_fine_row        ('0),
      .rs_busy           (1'b0),
      .fft_busy          (1'b0),
      .sp_busy           (1'b0),
      .det_busy          (1'b0),
      .fine_busy         (1'b0)
  );

  // tracking bit fifo, on the core clock
  logic [ 11:0] bit_push_valid;
  logic [ 11:0] bit_push_bit;
  logic [191:0] bit_push_index;
  logic         bit_pop;
  logic [  5:0] bit_threshold;
  int           bit_push_percent = 20;

  formal_trk_bit_fifo bit_fifo (
      .fe_clk    (clk),
      .fe_rst_n  (rst_n),
      .push_valid(bit_push_valid),
      .push_bit  (bit_push_bit),
      .push_index(bit_push_index),
      .pop       (bit_pop),
      .threshold (bit_threshold)
  );

  // tracking handoff, with a sample count that advances every cycle
  logic [63:0] count = 64'd100000;
  logic        ho_hit_valid = 1'b0;
  logic [ 7:0] ho_hit_prn;
  logic [ 7:0] ho_hit_seq;
  logic [13:0] ho_hit_code_phase;
  logic [15:0] ho_hit_doppler;
  logic [63:0] ho_hit_start_count;
  logic        ho_hit_taken = 1'b0;
  logic        ho_sw_start;
  logic [ 3:0] ho_sw_channel;
  logic [63:0] ho_sw_sample;
  logic [31:0] ho_sw_code;
  logic [31:0] ho_sw_carrier;
  logic [11:0] ho_release;
  logic [11:0] ho_stop;

  formal_trk_handoff handoff (
      .fe_clk          (clk),
      .fe_rst_n        (rst_n),
      .count           (count),
      .if_step         (32'h4000_0000),
      .hit_age         (24'd8184000),
      .hit_valid       (ho_hit_valid),
      .hit_prn         (ho_hit_prn),
      .hit_seq         (ho_hit_seq),
      .hit_code_phase  (ho_hit_code_phase),
      .hit_doppler     (ho_hit_doppler),
      .hit_start_count (ho_hit_start_count),
      .sw_start        (ho_sw_start),
      .sw_start_channel(ho_sw_channel),
      .sw_start_g2     (10'h3a5),
      .sw_start_sample (ho_sw_sample),
      .sw_start_code   (ho_sw_code),
      .sw_start_carrier(ho_sw_carrier),
      .sw_start_no_bits(1'b0),
      .ch_release      (ho_release),
      .ch_stop         (ho_stop)
  );

  always @(posedge clk) begin
    count <= count + 64'd1;
    ho_hit_taken <= ho_hit_valid && handoff.hit_take;
  end

  // tracking channel, with a loop engine that follows the order the proof
  // assumes: one dump in flight, its result named with the dump's generation.
  // A quarter of the dumps see a stop while they are in flight.
  localparam logic [31:0] CH_CODE_STEP = 32'h3800_0000;

  logic [  1:0] ch_sample;
  logic         ch_start_valid;
  logic [219:0] ch_start_data;
  logic         ch_stop;
  logic         ch_take;
  logic         ch_done;
  logic         ch_res_valid;
  logic [102:0] ch_res_data;
  int           ch_engine_wait = 0;
  logic         ch_stop_planned = 1'b0;

  formal_trk_channel channel (
      .fe_clk     (clk),
      .fe_rst_n   (rst_n),
      .count      (count),
      .count_valid(1'b1),
      .sample     (ch_sample),
      .start_valid(ch_start_valid),
      .start_data (ch_start_data),
      .stop       (ch_stop),
      .take       (ch_take),
      .done       (ch_done),
      .res_valid  (ch_res_valid),
      .res_data   (ch_res_data)
  );

  // tracking loop engine, with twelve channels that raise requests at random
  logic [11:0] lp_raise;
  logic [23:0] lp_raise_kind;
  logic [47:0] lp_raise_generation;
  logic [11:0] lp_restart;
  logic        lp_keep_awake = 1'b0;

  formal_trk_loop loop_engine (
      .fe_clk          (clk),
      .fe_rst_n        (rst_n),
      .raise           (lp_raise),
      .raise_kind      (lp_raise_kind),
      .raise_generation(lp_raise_generation),
      .restart         (lp_restart),
      .keep_awake      (lp_keep_awake)
  );

  // tracking crossings, the front end on the crossing FIFO's write clock
  logic         br_arst_n;
  logic         br_fe_arst_n;
  logic         br_psel = 1'b0;
  logic         br_penable = 1'b0;
  logic         br_pwrite;
  logic [ 11:0] br_paddr;
  logic [ 31:0] br_pwdata;
  logic [  3:0] br_pstrb;
  logic         br_hit_offer = 1'b0;
  logic [109:0] br_hit_fields;
  logic         br_take_enable;
  logic [ 31:0] br_rdata;
  logic         br_slverr;

  formal_trk_bridge bridge (
      .clk        (clk),
      .arst_n     (br_arst_n),
      .fe_clk     (wr_clk),
      .fe_arst_n  (br_fe_arst_n),
      .apb_psel   (br_psel),
      .apb_penable(br_penable),
      .apb_pwrite (br_pwrite),
      .apb_paddr  (br_paddr),
      .apb_pwdata (br_pwdata),
      .apb_pstrb  (br_pstrb),
      .hit_offer  (br_hit_offer),
      .hit_fields (br_hit_fields),
      .take_enable(br_take_enable),
      .rdata      (br_rdata),
      .slverr     (br_slverr)
  );

  // stimulus on the core clock
  logic [7:0] next_seq = 8'd0;
  int seq_abort_wait = 0;
  logic seq_job_taken = 1'b0;

  always @(posedge clk) begin
    seq_job_taken <= seq_job_valid && seq.s_job_ready;
  end

  always @(negedge clk) begin
    fifo_flush   <= chance(1);
    fifo_s_valid <= {chance(60), chance(60)};
    fifo_m_ready <= {chance(50), chance(50)};
    fifo_s_data  <= 8'($urandom);

    arb_wr_addr   <= 8'($urandom % 8);
    arb_wr_data   <= {$urandom, $urandom, $urandom, $urandom};
    arb_crs_addr  <= 8'($urandom % 8);
    arb_fin_addr  <= 8'($urandom % 8);

    code_rs_slot   <= 6'($urandom % CODE_SLOTS);
    code_rs_word   <= 5'($urandom % 4);
    code_fin_slot  <= 6'($urandom % CODE_SLOTS);
    code_fin_word  <= 5'($urandom % 4);
    code_apb_write <= chance(50);
    code_apb_slot  <= 6'($urandom % CODE_SLOTS);
    code_apb_word  <= 5'($urandom % 4);
    code_apb_wdata <= $urandom;

    seq_rec_ready <= chance(70);
    seq_abort     <= 1'b0;
    if (seq_abort_wait == 0) begin
      seq_abort      <= rst_n;
      seq_abort_wait <= 200 + int'($urandom % 800);
    end else begin
      seq_abort_wait <= seq_abort_wait - 1;
    end
    if (!seq_job_valid || seq_job_taken) begin
      seq_job_valid <= rst_n && !seq.aborting && !seq.abort_done && !seq_abort && chance(30);
      seq_job_seq   <= next_seq + 8'(seq_job_taken);
      seq_job_prn   <= 8'($urandom);
      seq_job_slot  <= 6'($urandom % CODE_SLOTS);
      seq_job_m     <= 5'(1 + $urandom % 4);
      if (seq_job_taken) begin
        next_seq <= next_seq + 8'd1;
      end
    end
    if (chance(1)) begin
      seq_filled <= 4'($urandom);
    end
  end

  // tracking stimulus on the core clock
  always @(negedge clk) begin
    if (chance(1)) begin
      bit_push_percent <= chance(50) ? 40 : 5;
    end
    for (int channel_index = 0; channel_index < 12; channel_index++) begin
      bit_push_valid[channel_index] <= chance(bit_push_percent);
    end
    bit_push_bit   <= 12'($urandom);
    bit_push_index <= {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    bit_pop        <= chance(bit_push_percent == 40 ? 35 : 80);
    bit_threshold  <= 6'($urandom % 34);

    if (!ho_hit_valid || ho_hit_taken) begin
      ho_hit_valid       <= rst_n && chance(20);
      ho_hit_prn         <= chance(90) ? 8'(1 + $urandom % 32) : 8'($urandom);
      ho_hit_seq         <= 8'($urandom);
      ho_hit_code_phase  <= 14'($urandom % 16368);
      ho_hit_doppler     <= 16'($urandom % 41) - 16'd20;
      ho_hit_start_count <= chance(5) ? count + 64'd50 : count - 64'($urandom % 4000);
    end
    ho_sw_start   <= chance(3);
    ho_sw_channel <= 4'($urandom % 14);
    ho_sw_sample  <= count + 64'd8000 + 64'($urandom % 2000);
    ho_sw_code    <= $urandom;
    ho_sw_carrier <= 32'h4000_0000 + 32'($urandom % 65536);
    for (int channel_index = 0; channel_index < 12; channel_index++) begin
      ho_release[channel_index] <= chance(2);
      ho_stop[channel_index]    <= chance(30);
    end

    // channel: starts while idle, rare stops, and the engine's answers
    ch_sample      <= 2'($urandom);
    ch_start_valid <= channel.idle && chance(5);
    ch_start_data  <= '0;
    ch_start_data[10+:64]  <= count + 64'(20 + $urandom % 200);
    ch_start_data[74+:32]  <= $urandom;
    ch_start_data[106+:32] <= 32'h4000_0000 + 32'($urandom % 65536);
    ch_start_data[138+:32] <= CH_CODE_STEP;
    ch_stop        <= (channel.in_flight_reg && ch_stop_planned && ch_engine_wait == 5) ||
        (channel.dut.lost_now && chance(50));
    ch_take        <= 1'b0;
    ch_done        <= 1'b0;
    ch_res_valid   <= 1'b0;
    if (channel.in_flight_reg) begin
      if (ch_engine_wait == 0) begin
        ch_res_valid <= 1'b1;
        ch_res_data  <= {$urandom, $urandom, $urandom, $urandom};
        ch_res_data[32+:32] <= CH_CODE_STEP;
        ch_res_data[64+:4]  <= channel.flight_generation_reg;
        ch_res_data[84]     <= chance(20);
      end else begin
        ch_engine_wait <= ch_engine_wait - 1;
      end
    end else if (channel.req && !ch_take && !ch_res_valid && chance(30)) begin
      if (channel.req_kind == 2'd0) begin
        ch_take         <= 1'b1;
        ch_engine_wait  <= 10 + int'($urandom % 300);
        ch_stop_planned <= chance(25);
      end else begin
        ch_done <= 1'b1;
      end
    end

    // loop engine requests, mostly dumps
    for (int channel_index = 0; channel_index < 12; channel_index++) begin
      lp_raise[channel_index] <= chance(2);
      lp_raise_kind[channel_index*2+:2] <= chance(80) ? 2'd0 : 2'(1 + $urandom % 2);
      lp_restart[channel_index] <= chance(1);
    end
    lp_raise_generation <= {$urandom, $urandom};
    lp_keep_awake       <= chance(lp_keep_awake ? 90 : 5);

    // apb master and hit source, reset with the bus side
    if (!bridge.rst_n) begin
      br_psel    <= 1'b0;
      br_penable <= 1'b0;
    end else if (bridge.psel_reg && !bridge.penable_reg) begin
      br_penable <= 1'b1;
    end else if (!(bridge.psel_reg && bridge.penable_reg && !bridge.pready)) begin
      br_psel    <= chance(40);
      br_penable <= 1'b0;
      br_pwrite  <= chance(50);
      br_paddr   <= 12'($urandom);
      br_pwdata  <= $urandom;
      br_pstrb   <= chance(90) ? 4'hf : 4'($urandom);
    end
    if (!bridge.rst_n) begin
      br_hit_offer <= 1'b0;
    end else if (!(bridge.hit_valid_reg && !bridge.hit_ready)) begin
      br_hit_offer  <= chance(30);
      br_hit_fields <= {$urandom, $urandom, $urandom, $urandom};
    end
  end

  // crossing resets, each pin held low for 40 core cycles at random times
  int br_reset_wait = 3000;

  always @(negedge clk) begin
    if (br_reset_wait == 0) begin
      br_reset_wait <= 2000 + int'($urandom % 3000);
    end else begin
      br_reset_wait <= br_reset_wait - 1;
    end
  end

  // The pins fall from unknown at time 0, so the synchronizers are cleared
  // before the first clock edge.
  initial begin
    br_arst_n    = 1'b0;
    br_fe_arst_n = 1'b0;
    repeat (8) @(negedge clk);
    br_arst_n    = 1'b1;
    br_fe_arst_n = 1'b1;
    forever begin
      @(negedge clk);
      if (br_reset_wait == 0) begin
        if (chance(50)) begin
          br_arst_n = 1'b0;
        end else begin
          br_fe_arst_n = 1'b0;
        end
        repeat (40) @(negedge clk);
        br_arst_n    = 1'b1;
        br_fe_arst_n = 1'b1;
      end
    end
  end

  always @(negedge wr_clk) begin
    br_take_enable <= chance(60);
    br_rdata       <= $urandom;
    br_slverr      <= chance(20);
  end

  // requests, and sleep that rises only for a bank nobody requests in that cycle
  always @(negedge clk) begin
    automatic logic wr_valid = chance(40);
    automatic logic [3:0] wr_bank = chance(90) ? 4'($urandom % BANKS) : 4'($urandom);
    automatic logic crs_valid = chance(50);
    automatic logic [3:0] crs_bank = 4'($urandom % BANKS);
    automatic logic fin_valid = chance(50);
    automatic logic [3:0] fin_bank = 4'($urandom % BANKS);
    automatic logic [BANKS-1:0] requested = '0;
    automatic logic [BANKS-1:0] sleep_next = arb_sleep;
    automatic logic [2:0] code_valid = {chance(60), chance(30), chance(30)};
    for (int bank = 0; bank < BANKS; bank++) begin
      requested[bank] = (wr_valid && wr_bank == 4'(bank)) || (crs_valid && crs_bank == 4'(bank)) ||
          (fin_valid && fin_bank == 4'(bank));
      if (arb_sleep[bank]) begin
        sleep_next[bank] = !chance(20);
      end else if (!requested[bank]) begin
        sleep_next[bank] = chance(2);
      end
    end
    arb_wr_valid   <= wr_valid;
    arb_wr_bank    <= wr_bank;
    arb_crs_valid  <= crs_valid;
    arb_crs_bank   <= crs_bank;
    arb_fin_valid  <= fin_valid;
    arb_fin_bank   <= fin_bank;
    arb_sleep      <= sleep_next;
    code_rs_valid  <= code_valid[0];
    code_fin_valid <= code_valid[1];
    code_apb_valid <= code_valid[2];
    if (code_sleep) begin
      code_sleep <= !chance(20);
    end else if (code_valid == 3'b000) begin
      code_sleep <= chance(2);
    end
  end

  // crossing fifo sides, each on its own clock
  always @(negedge wr_clk) begin
    async_s_valid <= chance(60);
    async_s_data  <= 8'($urandom);
  end

  always @(negedge rd_clk) begin
    async_rd_enable <= chance(70);
  end

  // The read side may take a word only in a cycle where its gated clock runs.
  int rd_clk_count = 0;

  always @(posedge rd_clk) begin
    rd_clk_count <= rd_clk_count + 1;
  end

  assign async_m_ready = async_rd_enable && rd_rst_n && (rd_clk_count % 3 != 0);

  // checks made
  int fifo_checks = 0;
  int async_checks = 0;
  int arb_checks = 0;
  int code_checks = 0;
  int seq_checks = 0;
  int bit_checks = 0;
  int handoff_checks = 0;
  int channel_checks = 0;
  int channel_drops = 0;
  int loss_stops = 0;
  int handoff_stops = 0;
  int apb_checks = 0;
  int hit_checks = 0;
  int loop_checks = 0;
  int grant_checks = 0;

  always @(posedge clk) begin
    if (fifo3.dut.u_fifo_props.watched_out) fifo_checks <= fifo_checks + 1;
    if (fifo4.dut.u_fifo_props.watched_out) fifo_checks <= fifo_checks + 1;
    if (arb.dut.u_arb_props.crs_check[2] || arb.dut.u_arb_props.fin_check[2]) arb_checks <= arb_checks + 1;
    if (code_ram.dut.u_code_ram_props.rs_check[2] || code_ram.dut.u_code_ram_props.fin_check[2] ||
        code_ram.dut.u_code_ram_props.apb_check[2]) begin
      code_checks <= code_checks + 1;
    end
    if (seq.dut.u_seq_props.watched_out) seq_checks <= seq_checks + 1;
    if (bit_fifo.dut.u_bit_fifo_props.watched_head && bit_fifo.dut.u_bit_fifo_props.popped) begin
      bit_checks <= bit_checks + 1;
    end
    if (handoff.dut.u_handoff_props.picks != 12'd0) handoff_checks <= handoff_checks + 1;
    if (channel.dut.u_channel_props.commit_apply) channel_checks <= channel_checks + 1;
    if (channel.dut.u_channel_props.res_valid && channel.dut.u_channel_props.flight_stale) begin
      channel_drops <= channel_drops + 1;
    end
    if (channel.dut.u_channel_props.stop_accept && channel.dut.lost_now) loss_stops <= loss_stops + 1;
    if ((handoff.released_reg & ho_stop & handoff.idle_reg) != 12'd0) handoff_stops <= handoff_stops + 1;
    if (bridge.dut.u_bridge_props.apb_checked && bridge.pready && !bridge.pslverr) apb_checks <= apb_checks + 1;
    if (bridge.dut.u_bridge_props.hit_checked && bridge.hit_ready) hit_checks <= hit_checks + 1;
    if (loop_engine.res_valid != 12'd0) loop_checks <= loop_checks + 1;
    if (loop_engine.dut.u_arb.grant && loop_engine.dut.u_arb.u_arb_props.passed != '0) begin
      grant_checks <= grant_checks + 1;
    end
  end

  always @(posedge rd_clk) begin
    if (async_fifo.dut.u_async_fifo_props.watched_out && async_fifo.rd_gclk) async_checks <= async_checks + 1;
  end

  initial begin
    repeat (8) @(negedge clk);
    rst_n = 1'b1;
    @(negedge wr_clk);
    wr_rst_n = 1'b1;
    repeat (3) @(negedge rd_clk);
    rd_rst_n = 1'b1;
    repeat (CYCLES / 2) @(posedge clk);
    wr_half = 2;
    repeat (CYCLES / 2) @(posedge clk);
    $display("tb_formal: checks fifo %0d, crossing %0d, arbiter %0d, code RAM %0d, sequencer %0d",
             fifo_checks, async_checks, arb_checks, code_checks, seq_checks);
    $display("tb_formal: tracking checks bit fifo %0d, handoff %0d, commits %0d, stale results %0d",
             bit_checks, handoff_checks, channel_checks, channel_drops);
    $display("tb_formal: tracking stops at a loss's commit sample, channel %0d, handoff %0d",
             loss_stops, handoff_stops);
    $display("tb_formal: tracking checks apb %0d, hits %0d, engine results %0d, grants past a waiting channel %0d",
             apb_checks, hit_checks, loop_checks, grant_checks);
    if (fifo_checks == 0 || async_checks == 0 || arb_checks == 0 || code_checks == 0 || seq_checks == 0 ||
        bit_checks == 0 || handoff_checks == 0 || channel_checks == 0 || channel_drops == 0 || loss_stops == 0 || handoff_stops == 0 || apb_checks == 0 ||
        hit_checks == 0 || loop_checks == 0 || grant_checks == 0) begin
      $fatal(1, "tb_formal: a property was never exercised");
    end
    $display("tb_formal: PASSED");
    $finish;
  end

endmodule
/* verilator lint_on ZERODLY */
/* verilator lint_on PROCASSINIT */
