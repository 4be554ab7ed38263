module sacq_detector_idle_checker #(
    parameter WAKE_CYCLES = 4
) (
    input wire clk,
    input wire enable,
    input wire rst_n,
    input wire flush,
    input wire sleep,
    input wire s_valid,
    input wire in_valid,
    input wire square_valid,
    input wire energy_valid,
    input wire power_valid,
    input wire cell_valid,
    input wire buffer_busy,
    input wire list_busy,
    input wire far_valid,
    input wire result_valid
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

  // The detector's clock stops while enable is low, so every register must
  // hold at such an edge. A load flag stands for the data it loads.
  a_idle_flush :
  assert property (!enable |-> !flush)
  else $error("flush with the detector clock stopped");

  a_idle_input :
  assert property (!enable |-> !s_valid)
  else $error("detector input would be taken with its clock stopped");

  a_idle_pipeline :
  assert property (!enable |-> !in_valid && !square_valid && !energy_valid && !power_valid &&
      !cell_valid && !list_busy && !far_valid && !result_valid)
  else $error("detector pipeline would move with its clock stopped");

  // The row buffer's access registers load one edge ahead of the RAM, so
  // its busy output stands for them.
  a_idle_buffer :
  assert property (!enable |-> !buffer_busy)
  else $error("row buffer would be accessed with the detector clock stopped");

endmodule

bind sacq_detector sacq_detector_idle_checker u_detector_idle_checker (
    .clk         (detector_gate.CK),
    .enable      (detector_gate.E || detector_gate.SE),
    .rst_n       (rst_n),
    .flush       (flush),
    .sleep       (sleep),
    .s_valid     (s_valid),
    .in_valid    (in_valid_reg),
    .square_valid(square_valid_reg),
    .energy_valid(energy_valid_reg),
    .power_valid (power_valid_reg),
    .cell_valid  (cell_valid_reg),
    .buffer_busy (buffer_busy),
    .list_busy   (list_busy),
    .far_valid   (far_valid_reg),
    .result_valid(result_valid_reg)
);
