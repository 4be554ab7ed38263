module sacq_trk_bridge_checker #(
    parameter LANES = 2
) (
    input wire             clk,
    input wire             rst_n,
    input wire             fe_clk,
    input wire             fe_in_reset,
    input wire             bus_hold,
    input wire             hit_hold,
    input wire             fe_hold,
    input wire             s_apb_psel,
    input wire             s_apb_penable,
    input wire             s_apb_pwrite,
    input wire [     11:0] s_apb_paddr,
    input wire [     31:0] s_apb_pwdata,
    input wire [      3:0] s_apb_pstrb,
    input wire [     31:0] s_apb_prdata,
    input wire             s_apb_pready,
    input wire             s_apb_pslverr,
    input wire [LANES-1:0] req,
    input wire [LANES-1:0] ack_seen,
    input wire [LANES-1:0] ack,
    input wire [LANES-1:0] req_seen,
    input wire             fe_lane,
    input wire             reg_req,
    input wire             reg_write,
    input wire [     11:0] reg_addr,
    input wire [     31:0] reg_wdata,
    input wire             reg_strb_ok,
    input wire             reg_resp,
    input wire             s_hit_valid,
    input wire             s_hit_ready,
    input wire [    109:0] s_hit_fields,
    input wire [    109:0] held_fields,
    input wire             hit_req,
    input wire             hit_ack_seen,
    input wire             hit_ack,
    input wire             hit_req_seen,
    input wire             hit_valid,
    input wire             hit_take,
    input wire [    109:0] hit_fields
);

  // The disable condition of a property is taken at current values, so a
  // property using $past stays off for one more edge after a hold ends.
  logic bus_hold_past;
  logic hit_hold_past;
  logic fe_hold_past;
  logic rst_n_past;

  always @(posedge clk) begin
    bus_hold_past <= bus_hold;
    hit_hold_past <= hit_hold;
    rst_n_past <= rst_n;
  end

  always @(posedge fe_clk) begin
    fe_hold_past <= fe_hold;
  end

  wire bus_off = bus_hold || bus_hold_past !== 1'b0;
  wire hit_off = hit_hold || hit_hold_past !== 1'b0;
  wire fe_off = fe_hold || fe_hold_past !== 1'b0;
  wire reset_off = !rst_n || rst_n_past !== 1'b1;

  wire access = s_apb_psel && s_apb_penable;
  wire [44:0] apb_request = {s_apb_pwrite, s_apb_paddr, s_apb_pwdata};
  wire [44:0] held_request = {reg_write, reg_addr, reg_wdata};

  // verilog_format: off
  // apb protocol
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (reset_off) s_apb_pready |-> access)
  else $error("PREADY outside the access phase");

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (reset_off) s_apb_pslverr |-> s_apb_pready)
  else $error("PSLVERR without PREADY");

  a_request_held :
  assert property (@(posedge clk) disable iff (reset_off)
      access && !s_apb_pready |=> access && $stable({apb_request, s_apb_pstrb}))
  else $error("APB request changed or withdrawn while waiting");

  a_access_after_setup :
  assert property (@(posedge clk) disable iff (reset_off)
      $rose(s_apb_penable) |-> $past(s_apb_psel && !s_apb_penable))
  else $error("APB access phase without a setup phase");

  a_bus_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready && !s_hit_ready)
  else $error("completion while the bus side is in reset");

  a_fe_reset_refused :
  assert property (@(posedge clk) disable iff (reset_off)
      fe_in_reset && access |-> s_apb_pready && s_apb_pslverr && s_apb_prdata == 32'd0)
  else $error("access not refused while the front end is in reset");

  a_fe_reset_no_hit :
  assert property (@(posedge clk) fe_in_reset |-> !s_hit_ready)
  else $error("hit taken while the front end is in reset");

  // request and acknowledge, bus half
  a_one_question :
  assert property (@(posedge clk) disable iff (bus_off) $onehot0(req & ~ack_seen))
  else $error("more than one request waiting for its acknowledge");

  a_held_request_stable :
  assert property (@(posedge clk) disable iff (bus_off)
      (req & ~ack_seen & $past(req)) != '0 |-> $stable({held_request, reg_strb_ok}))
  else $error("held access changed while requested");

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_req_rise :
    assert property (@(posedge clk) disable iff (bus_off) $rose(req[lane]) |-> !$past(ack_seen[lane]))
    else $error("lane %0d requested before its acknowledge fell", lane);

    a_req_fall :
    assert property (@(posedge clk) disable iff (bus_off) $fell(req[lane]) |-> $past(ack_seen[lane]))
    else $error("lane %0d request lowered before its acknowledge", lane);

    a_ack_rise :
    assert property (@(posedge fe_clk) disable iff (fe_off) $rose(ack[lane]) |-> $past(req_seen[lane]))
    else $error("lane %0d acknowledged without a request", lane);

    a_ack_fall :
    assert property (@(posedge fe_clk) disable iff (fe_off) $fell(ack[lane]) |-> !$past(req_seen[lane]))
    else $error("lane %0d acknowledge lowered while requested", lane);
  end

  // register port, front-end half
  a_req_pulse :
  assert property (@(posedge fe_clk) disable iff (fe_off) reg_req |=> !reg_req)
  else $error("reg_req longer than one cycle");

  a_resp_follows :
  assert property (@(posedge fe_clk) disable iff (fe_off) reg_req |=> reg_resp)
  else $error("no reg_resp one cycle after reg_req");

  a_resp_cause :
  assert property (@(posedge fe_clk) disable iff (fe_off) reg_resp |-> $past(reg_req))
  else $error("reg_resp without reg_req");

  a_req_lane_open :
  assert property (@(posedge fe_clk) disable iff (fe_off) reg_req |-> req_seen[fe_lane] && !ack[fe_lane])
  else $error("reg_req without an open request");

  a_req_held :
  assert property (@(posedge fe_clk) disable iff (fe_off)
      reg_req |=> $stable({held_request, reg_strb_ok}))
  else $error("register access changed before reg_resp");

  // hits
  a_hit_source_held :
  assert property (@(posedge clk) disable iff (reset_off)
      s_hit_valid && !s_hit_ready |=> s_hit_valid && $stable(s_hit_fields))
  else $error("hit withdrawn or changed before s_hit_ready");

  a_hit_ready_valid :
  assert property (@(posedge clk) disable iff (reset_off) s_hit_ready |-> s_hit_valid)
  else $error("s_hit_ready without a hit");

  a_hit_ready_pulse :
  assert property (@(posedge clk) disable iff (reset_off) s_hit_ready |=> !s_hit_ready)
  else $error("s_hit_ready longer than one cycle");

  a_hit_req_rise :
  assert property (@(posedge clk) disable iff (hit_off) $rose(hit_req) |-> !$past(hit_ack_seen))
  else $error("hit requested before its acknowledge fell");

  a_hit_req_fall :
  assert property (@(posedge clk) disable iff (hit_off) $fell(hit_req) |-> $past(hit_ack_seen))
  else $error("hit request lowered before its acknowledge");

  a_hit_held_stable :
  assert property (@(posedge clk) disable iff (hit_off) hit_req && $past(hit_req) |-> $stable(held_fields))
  else $error("held hit changed while requested");

  a_hit_ack_rise :
  assert property (@(posedge fe_clk) disable iff (fe_off) $rose(hit_ack) |-> $past(hit_valid && hit_take))
  else $error("hit acknowledged before the handoff took it");

  a_hit_ack_fall :
  assert property (@(posedge fe_clk) disable iff (fe_off) $fell(hit_ack) |-> !$past(hit_req_seen))
  else $error("hit acknowledge lowered while requested");

  a_hit_valid_held :
  assert property (@(posedge fe_clk) disable iff (fe_off)
      hit_valid && !hit_take |=> hit_valid && $stable(hit_fields))
  else $error("hit_valid or a hit field changed before hit_take");

  a_hit_valid_requested :
  assert property (@(posedge fe_clk) disable iff (fe_off) hit_valid |-> hit_req_seen && !hit_ack)
  else $error("hit_valid without an open request");

  a_hit_take_valid :
  assert property (@(posedge fe_clk) disable iff (fe_off) hit_take |-> hit_valid)
  else $error("hit_take without hit_valid");
  // verilog_format: on

endmodule

bind sacq_trk_bridge sacq_trk_bridge_checker #(
    .LANES(LANES)
) u_bridge_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .fe_clk       (fe_clk),
    .fe_in_reset  (fe_in_reset),
    .bus_hold     (bus_hold),
    .hit_hold     (hit_hold),
    .fe_hold      (fe_hold),
    .s_apb_psel   (s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite (s_apb_pwrite),
    .s_apb_paddr  (s_apb_paddr),
    .s_apb_pwdata (s_apb_pwdata),
    .s_apb_pstrb  (s_apb_pstrb),
    .s_apb_prdata (s_apb_prdata),
    .s_apb_pready (s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .req          (req_reg),
    .ack_seen     (ack_seen),
    .ack          (ack_reg),
    .req_seen     (req_seen),
    .fe_lane      (fe_lane_reg),
    .reg_req      (reg_req),
    .reg_write    (reg_write),
    .reg_addr     (reg_addr),
    .reg_wdata    (reg_wdata),
    .reg_strb_ok  (reg_strb_ok),
    .reg_resp     (reg_resp),
    .s_hit_valid  (s_hit_valid),
    .s_hit_ready  (s_hit_ready),
    .s_hit_fields ({s_hit_prn, s_hit_seq, s_hit_code_phase, s_hit_doppler, s_hit_start_count}),
    .held_fields  ({prn_hold_reg, seq_hold_reg, code_phase_hold_reg, doppler_hold_reg, start_count_hold_reg}),
    .hit_req      (hit_req_reg),
    .hit_ack_seen (hit_ack_seen),
    .hit_ack      (hit_ack_reg),
    .hit_req_seen (hit_req_seen),
    .hit_valid    (hit_valid),
    .hit_take     (hit_take),
    .hit_fields   ({hit_prn, hit_seq, hit_code_phase, hit_doppler, hit_start_count})
);
