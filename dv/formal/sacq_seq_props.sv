module sacq_seq_props (
    input wire        clk,
    input wire        rst_n,
    input wire        s_job_valid,
    input wire        s_job_ready,
    input wire [ 7:0] s_job_seq,
    input wire [ 7:0] s_job_prn,
    input wire [ 5:0] s_job_slot,
    input wire        m_rec_valid,
    input wire        m_rec_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [31:0] m_rec_word0,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire        busy
);

  localparam integer COUNT_W = 6;

`ifdef FORMAL
  // left undriven, the proof script makes it a free input
  /* verilator lint_off UNDRIVEN */
  wire watch;
  /* verilator lint_on UNDRIVEN */
`else
  reg [7:0] watch_lfsr;
  wire watch = watch_lfsr[0];

  always @(posedge clk) begin
    if (!rst_n) begin
      watch_lfsr <= 8'h9c;
    end else begin
      watch_lfsr <= {watch_lfsr[6:0], watch_lfsr[7] ^ watch_lfsr[5] ^ watch_lfsr[4] ^ watch_lfsr[3]};
    end
  end
`endif

  wire start = s_job_valid && s_job_ready;
  wire retire = m_rec_valid && m_rec_ready;

  // jobs started and not yet retired, and one followed job
  reg  [COUNT_W-1:0] outstanding;
  reg                tracking;
  reg  [COUNT_W-1:0] ahead;
  reg  [       21:0] watched;

  wire               watched_out = tracking && retire && (ahead == {COUNT_W{1'b0}});
  wire [       21:0] record_id = {m_rec_word0[31:24], m_rec_word0[13:8], m_rec_word0[7:0]};

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= {COUNT_W{1'b0}};
      tracking    <= 1'b0;
      ahead       <= {COUNT_W{1'b0}};
      watched     <= 22'd0;
    end else begin
      outstanding <= outstanding + {{(COUNT_W - 1) {1'b0}}, start} - {{(COUNT_W - 1) {1'b0}}, retire};
      if (tracking) begin
        if (watched_out) begin
          tracking <= 1'b0;
        end else if (retire) begin
          ahead <= ahead - 1'b1;
        end
      end else if (start && watch) begin
        tracking <= 1'b1;
        ahead    <= outstanding - {{(COUNT_W - 1) {1'b0}}, retire};
        watched  <= {s_job_seq, s_job_slot, s_job_prn};
      end
    end
  end

  // one record per started job, in start order
  a_seq_record_started :
  assert property (@(posedge clk) disable iff (!rst_n) !retire || outstanding != {COUNT_W{1'b0}});

  a_seq_record_order :
  assert property (@(posedge clk) disable iff (!rst_n) !watched_out || record_id == watched);

  a_seq_watched_inside :
  assert property (@(posedge clk) disable iff (!rst_n) !tracking || ahead < outstanding);

  // idle only with every started job retired
  a_seq_idle_retired :
  assert property (@(posedge clk) disable iff (!rst_n) busy || outstanding == {COUNT_W{1'b0}});

`ifdef FORMAL
  // reachable within the bound
  reg [1:0] retired;

  always @(posedge clk) begin
    if (!rst_n) begin
      retired <= 2'd0;
    end else if (retire && retired != 2'd3) begin
      retired <= retired + 1'b1;
    end
  end

  c_seq_second_record :
  cover property (@(posedge clk) disable iff (!rst_n) retire && retired == 2'd1);

  c_seq_watched_record :
  cover property (@(posedge clk) disable iff (!rst_n) watched_out && ahead == {COUNT_W{1'b0}} && retired != 2'd0);
`endif

endmodule

bind sacq_seq sacq_seq_props u_seq_props (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_job_valid(s_job_valid),
    .s_job_ready(s_job_ready),
    .s_job_seq  (s_job_seq),
    .s_job_prn  (s_job_prn),
    .s_job_slot (s_job_slot),
    .m_rec_valid(m_rec_valid),
    .m_rec_ready(m_rec_ready),
    .m_rec_word0(m_rec_word0),
    .busy       (busy)
);
