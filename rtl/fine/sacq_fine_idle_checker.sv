module sacq_fine_idle_checker (
    input wire       clk,
    input wire       enable,
    input wire       rst_n,
    input wire       flush,
    input wire       command_accept,
    input wire       load,
    input wire [1:0] state,
    input wire [1:0] state_next,
    input wire       step,
    input wire       mix_valid,
    input wire       correlate_valid,
    input wire       accumulate_valid,
    input wire       dump,
    input wire       drain_valid,
    input wire       max_busy,
    input wire       max_valid,
    input wire       result_valid,
    input wire       result_ready,
    input wire       carrier_setup,
    input wire       code_setup,
    input wire       code_ready,
    input wire       code_grant,
    input wire       code_return,
    input wire       snap_request_new,
    input wire       snap_grant,
    input wire       snap_return,
    input wire       snap_fifo_clear
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // The bank's clock stops while enable is low, so every register must
  // hold at such an edge. A load flag stands for the data it loads.
  a_idle_flush :
  assert property (!enable |-> !flush)
  else $error("flush with the fine bank clock stopped");

  a_idle_command :
  assert property (!enable |-> !command_accept && !load)
  else $error("fine command would be taken with the fine bank clock stopped");

  a_idle_control :
  assert property (!enable |-> state_next == state && !step)
  else $error("fine control would move with the fine bank clock stopped");

  // Each stage loads while the one before it is valid, so only an empty
  // pipeline holds.
  a_idle_pipeline :
  assert property (!enable |-> !mix_valid && !correlate_valid && !accumulate_valid && !dump &&
      !drain_valid && !max_busy)
  else $error("fine pipeline would move with the fine bank clock stopped");

  a_idle_result :
  assert property (!enable |-> !max_valid && !(result_valid && result_ready))
  else $error("fine result would change with the fine bank clock stopped");

  a_idle_setup :
  assert property (!enable |-> !carrier_setup && !code_setup)
  else $error("fine set-up pipeline would move with the fine bank clock stopped");

  // A ready code oscillator clears itself once the bank leaves its run, and
  // fetches while it runs, so it holds only when not ready.
  a_idle_code :
  assert property (!enable |-> !code_ready && !code_grant && !code_return)
  else $error("code word fetch would change with the fine bank clock stopped");

  // The sample word fifo is flushed in every cycle outside a run.
  a_idle_samples :
  assert property (!enable |-> !snap_request_new && !snap_grant && !snap_return && snap_fifo_clear)
  else $error("sample word fetch would change with the fine bank clock stopped");

endmodule

bind sacq_fine sacq_fine_idle_checker u_fine_idle_checker (
    .clk             (fine_gate.CK),
    .enable          (fine_gate.E || fine_gate.SE),
    .rst_n           (rst_n),
    .flush           (flush),
    .command_accept  (command_accept),
    .load            (load_reg),
    .state           (state_reg),
    .state_next      (state_next),
    .step            (step),
    .mix_valid       (mix_valid_reg),
    .correlate_valid (correlate_valid_reg),
    .accumulate_valid(accumulate_valid_reg),
    .dump            (dump_reg),
    .drain_valid     (drain_valid_reg),
    .max_busy        (max_busy),
    .max_valid       (max_valid),
    .result_valid    (result_valid_reg),
    .result_ready    (m_res_ready),
    .carrier_setup   (|u_carrier.setup_reg),
    .code_setup      (|u_code_nco.setup_reg),
    .code_ready      (code_ready),
    .code_grant      (m_code_valid && m_code_ready),
    .code_return     (s_code_rvalid),
    .snap_request_new(u_samples.request_new),
    .snap_grant      (m_snap_valid && m_snap_ready),
    .snap_return     (s_snap_rvalid),
    .snap_fifo_clear ({u_samples.u_word_fifo.wr_ptr_reg, u_samples.u_word_fifo.rd_ptr_reg,
        u_samples.u_word_fifo.level_reg} == '0)
);
