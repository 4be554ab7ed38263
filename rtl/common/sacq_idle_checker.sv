module sacq_idle_checker (
    input wire clk,
    input wire enable,
    input wire rst_n,
    input wire hold
);

  // hold is high when no register of the bound module would change at this
  // edge, so it must be high whenever the module's gated clock is stopped
  a_idle_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |-> hold)
  else $error("%m: state would change with the unit clock stopped");

endmodule
