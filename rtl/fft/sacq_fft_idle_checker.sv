module sacq_fft_idle_checker #(
    parameter OCCUPANCY_W = 13,
    parameter WAKE_CYCLES = 4
) (
    input wire                   clk,
    input wire                   enable,
    input wire                   rst_n,
    input wire                   flush,
    input wire                   sleep,
    input wire                   s_valid,
    input wire                   in_valid,
    input wire                   in_first,
    input wire                   busy,
    input wire [OCCUPANCY_W-1:0] occupancy,
    input wire                   last_valid,
    input wire                   forward_valid,
    input wire                   inverse_valid
);

  sacq_idle_sleep_checker #(
      .WAKE_CYCLES(WAKE_CYCLES)
  ) u_sleep (
      .clk   (clk),
      .enable(enable),
      .rst_n (rst_n),
      .sleep (sleep)
  );

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // The transform's clock stops while enable is low, so every register must
  // hold at such an edge. A load flag stands for the data it loads, and the
  // stages check their own registers through sacq_idle_checker.
  a_idle_flush :
  assert property (!enable |-> !flush)
  else $error("flush with the transform clock stopped");

  a_idle_input :
  assert property (!enable |-> !s_valid && !in_valid && !in_first)
  else $error("transform input would move with its clock stopped");

  // every delay line and RAM access moves with busy
  a_idle_pipeline :
  assert property (!enable |-> !busy && occupancy == '0)
  else $error("transform pipeline would advance with its clock stopped");

  a_idle_output :
  assert property (!enable |-> !last_valid && !forward_valid && !inverse_valid)
  else $error("transform output would change with its clock stopped");

  // The RAM wrappers shift sleep into their wake-up timers at every edge,
  // so sleep must have stood still for WAKE_CYCLES edges.
endmodule

bind sacq_fft sacq_fft_idle_checker #(
    .OCCUPANCY_W(OCCUPANCY_W)
) u_fft_idle_checker (
    .clk          (transform_gate.CK),
    .enable       (transform_gate.E || transform_gate.SE),
    .rst_n        (rst_n),
    .flush        (flush),
    .sleep        (sleep),
    .s_valid      (s_valid),
    .in_valid     (in_valid_reg),
    .in_first     (in_first_reg),
    .busy         (busy),
    .occupancy    (occupancy_reg),
    .last_valid   (last_valid),
    .forward_valid(m_forward_valid),
    .inverse_valid(m_inverse_valid)
);

bind sacq_fft_bf sacq_idle_checker u_bf_idle_checker (
    .clk   (transform_gate.CK),
    .enable(transform_gate.E || transform_gate.SE),
    .rst_n (rst_n),
    .hold  (!s_valid && !drain && !m_valid && !m_first && !m_last && !m_sat)
);

bind sacq_fft_twiddle sacq_idle_checker u_twiddle_idle_checker (
    .clk   (transform_gate.CK),
    .enable(transform_gate.E || transform_gate.SE),
    .rst_n (rst_n),
    .hold  (!s_valid && {valid_reg, first_reg, last_reg, upstream_sat_reg} == '0 && !m_valid &&
        !m_first && !m_last && !m_sat)
);

// the wrapper's read register loads at the edge after each read
bind sacq_fft_delay_ram sacq_idle_checker u_delay_idle_checker (
    .clk   (transform_gate.CK),
    .enable(transform_gate.E || transform_gate.SE),
    .rst_n (rst_n),
    .hold  (!advance && !u_ram.read_pending_reg)
);
