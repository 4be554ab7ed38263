module sacq_idle_sleep_checker #(
    parameter WIDTH = 1,
    parameter WAKE_CYCLES = 4
) (
    input wire             clk,
    input wire             enable,
    input wire             rst_n,
    input wire [WIDTH-1:0] sleep
);

  // sleep inputs at the last WAKE_CYCLES edges
  logic [WAKE_CYCLES*WIDTH-1:0] history;

  always @(posedge clk) begin
    history <= {history[(WAKE_CYCLES-1)*WIDTH-1:0], sleep};
  end

  // a RAM that wakes needs WAKE_CYCLES clocked edges, so its sleep input must
  // have held that long whenever the unit's clock is stopped
  a_idle_sleep :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |-> history == {WAKE_CYCLES{sleep}})
  else $error("%m: RAM sleep moved within the wake-up time with the unit clock stopped");

endmodule
