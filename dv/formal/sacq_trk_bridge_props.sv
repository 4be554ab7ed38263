module sacq_trk_bridge_props #(
    parameter LANES = 2
) (
    input wire             clk,
    input wire             rst_n,
    input wire             fe_clk,
    input wire             fe_arst_n,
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
    input wire             pending,
    input wire             reg_req,
    input wire             reg_write,
    input wire [     11:0] reg_addr,
    input wire [     31:0] reg_wdata,
    input wire             reg_strb_ok,
    input wire             reg_resp,
    input wire [     31:0] reg_rdata,
    input wire             reg_slverr,
    input wire             s_hit_valid,
    input wire             s_hit_ready,
    input wire [    109:0] s_hit_fields,
    input wire             hit_req,
    input wire             hit_ack_seen,
    input wire             hit_ack,
    input wire             hit_req_seen,
    input wire             hit_valid,
    input wire             hit_take,
    input wire [    109:0] hit_fields
);

  wire access = s_apb_psel && s_apb_penable;
  wire refused = rst_n && fe_in_reset && access;
  wire fe_live = !fe_hold;
  wire acted = fe_live && reg_req;
  wire taken = hit_valid && hit_take;

  // The crossing is quiet when no request, acknowledge or synchronizer stage
  // of either half is high. Two edges of each clock with quiet levels clear
  // the synchronizers' first stages too. Accesses and hits that start after
  // that are followed, until the next hold.
  wire quiet = req == '0 && ack_seen == '0 && ack == '0 && req_seen == '0 && !pending &&
      !hit_req && !hit_ack_seen && !hit_ack && !hit_req_seen && !hit_valid;

  // nothing is followed until the crossing has been seen quiet
  /* verilator lint_off PROCASSINIT */
  reg [1:0] bus_quiet_run = 2'd0;
  reg [1:0] fe_quiet_run = 2'd0;
  reg armed = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    if (bus_hold || hit_hold || !quiet) begin
      bus_quiet_run <= 2'd0;
    end else if (bus_quiet_run != 2'd3) begin
      bus_quiet_run <= bus_quiet_run + 2'd1;
    end
    if (bus_hold || hit_hold || fe_in_reset) begin
      armed <= 1'b0;
    end else if (quiet && bus_quiet_run >= 2'd2 && fe_quiet_run >= 2'd2) begin
      armed <= 1'b1;
    end
  end

  always @(posedge fe_clk) begin
    if (fe_hold || !quiet) begin
      fe_quiet_run <= 2'd0;
    end else if (fe_quiet_run != 2'd3) begin
      fe_quiet_run <= fe_quiet_run + 2'd1;
    end
  end

  // bus half: the open access and the offered hit, each with a one-bit name
  reg  apb_open;
  reg  apb_id;
  reg  apb_followed;
  reg  hit_open;
  reg  hit_id;
  reg  hit_followed;

  wire apb_first = access && !apb_open;
  wire hit_first = s_hit_valid && !hit_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      apb_open     <= 1'b0;
      apb_id       <= 1'b0;
      apb_followed <= 1'b0;
      hit_open     <= 1'b0;
      hit_id       <= 1'b0;
      hit_followed <= 1'b0;
    end else begin
      if (apb_first) begin
        apb_id       <= !apb_id;
        apb_followed <= armed;
      end
      apb_open <= access && !s_apb_pready;
      if (hit_first) begin
        hit_id       <= !hit_id;
        hit_followed <= armed;
      end
      hit_open <= s_hit_valid && !s_hit_ready;
    end
  end

  // The front-end half notes the name it last saw and whether that access
  // or hit has acted there, with the read data of the act.
  reg        apb_view;
  reg        apb_acted;
  reg        hit_view;
  reg        hit_taken;
  reg [31:0] returned_rdata;
  reg        returned_slverr;

  always @(posedge fe_clk) begin
    apb_view <= apb_id;
    hit_view <= hit_id;
    if (!armed || apb_view != apb_id) begin
      apb_acted <= 1'b0;
    end
    if (!armed || hit_view != hit_id) begin
      hit_taken <= 1'b0;
    end
    if (acted) begin
      apb_acted <= 1'b1;
    end
    if (taken) begin
      hit_taken <= 1'b1;
    end
    if (fe_live && reg_resp) begin
      returned_rdata  <= reg_rdata;
      returned_slverr <= reg_slverr;
    end
  end

  wire apb_checked = armed && apb_followed && apb_open;
  wire hit_checked = armed && hit_followed && hit_open;
  wire [44:0] apb_request = {s_apb_pwrite, s_apb_paddr, s_apb_pwdata};
  wire [44:0] held_request = {reg_write, reg_addr, reg_wdata};

  // an access acts once on the front end, with its own fields, and completes
  // with the answer of that act
  a_bridge_act_once :
  assert property (@(posedge fe_clk) disable iff (!armed || fe_hold)
      !acted || (access && (!apb_checked || (apb_view == apb_id && !apb_acted))));

  a_bridge_act_fields :
  assert property (@(posedge fe_clk) disable iff (!armed || fe_hold)
      !acted || (held_request == apb_request && reg_strb_ok == (s_apb_pstrb == 4'hf)));

  a_bridge_completed_acted :
  assert property (@(posedge clk) disable iff (!armed || fe_in_reset || !apb_checked)
      !s_apb_pready || (apb_acted && apb_view == apb_id && s_apb_pslverr == returned_slverr &&
                        s_apb_prdata == returned_rdata));

  // a hit is taken once by the handoff, with its own fields, and completes
  // after that
  a_bridge_take_once :
  assert property (@(posedge fe_clk) disable iff (!armed || fe_hold)
      !taken || (s_hit_valid && (!hit_checked || (hit_view == hit_id && !hit_taken))));

  a_bridge_take_fields :
  assert property (@(posedge fe_clk) disable iff (!armed || fe_hold) !taken || hit_fields == s_hit_fields);

  a_bridge_hit_completed :
  assert property (@(posedge clk) disable iff (!armed || fe_in_reset || !hit_checked)
      !s_hit_ready || (hit_taken && hit_view == hit_id));

  // resets
  a_bridge_refused :
  assert property (@(posedge clk)
      !refused || (s_apb_pready && s_apb_pslverr && s_apb_prdata == 32'd0));

  a_bridge_bus_reset :
  assert property (@(posedge clk) rst_n || (!s_apb_pready && !s_hit_ready));

  a_bridge_fe_reset :
  assert property (@(posedge clk) !fe_in_reset || !s_hit_ready);

  a_bridge_fe_reset_seen :
  assert property (@(posedge clk) fe_arst_n || fe_in_reset);

  a_bridge_ready_in_access :
  assert property (@(posedge clk) (!s_apb_pready || access) && (!s_hit_ready || s_hit_valid));

`ifndef FORMAL
  // the same rules as concurrent properties
  s_bridge_act_once :
  assert property (@(posedge fe_clk) disable iff (!armed || fe_hold)
      acted |-> access ##0 apb_checked |-> apb_view == apb_id && !apb_acted);

  s_bridge_act_fields :
  assert property (@(posedge fe_clk) disable iff (!armed || fe_hold)
      acted |-> held_request == apb_request && reg_strb_ok == (s_apb_pstrb == 4'hf));

  s_bridge_answer :
  assert property (@(posedge clk) disable iff (!armed || fe_in_reset)
      apb_checked && s_apb_pready |-> apb_acted && s_apb_prdata == returned_rdata &&
          s_apb_pslverr == returned_slverr);

  s_bridge_take_once :
  assert property (@(posedge fe_clk) disable iff (!armed || fe_hold)
      taken |-> s_hit_valid && hit_fields == s_hit_fields ##0 hit_checked |-> hit_view == hit_id && !hit_taken);

  s_bridge_hit_completed :
  assert property (@(posedge clk) disable iff (!armed || fe_in_reset) hit_checked && s_hit_ready |-> hit_taken);

  s_bridge_hit_single :
  assert property (@(posedge clk) disable iff (!rst_n) s_hit_ready |=> !s_hit_ready);

  s_bridge_refused :
  assert property (@(posedge clk) refused |-> s_apb_pready && s_apb_pslverr && s_apb_prdata == 32'd0);

  s_bridge_bus_reset :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready && !s_hit_ready);

  s_bridge_fe_reset :
  assert property (@(posedge clk) fe_in_reset |-> !s_hit_ready);
`endif

`ifdef FORMAL
  // reachable, for the traffic that the task drives
`ifndef SACQ_FORMAL_NO_APB
  c_bridge_read :
  cover property (@(posedge clk) apb_checked && s_apb_pready && !s_apb_pslverr && s_apb_prdata != 32'd0);

  c_bridge_two_accesses :
  cover property (@(posedge clk) apb_checked && s_apb_pready && apb_followed && apb_id == 1'b0);

  c_bridge_refused :
  cover property (@(posedge clk) armed && apb_followed && apb_open && refused);
`endif
`ifndef SACQ_FORMAL_NO_HITS
  c_bridge_hit :
  cover property (@(posedge clk) hit_checked && s_hit_ready && hit_taken);

  c_bridge_hit_refused :
  cover property (@(posedge clk) armed && hit_followed && hit_open && hit_req && fe_in_reset);
`endif
`endif

endmodule

bind sacq_trk_bridge sacq_trk_bridge_props #(
    .LANES(LANES)
) u_bridge_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .fe_clk       (fe_clk),
    .fe_arst_n    (fe_arst_n),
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
    .pending      (pending_reg),
    .reg_req      (reg_req),
    .reg_write    (reg_write),
    .reg_addr     (reg_addr),
    .reg_wdata    (reg_wdata),
    .reg_strb_ok  (reg_strb_ok),
    .reg_resp     (reg_resp),
    .reg_rdata    (reg_rdata),
    .reg_slverr   (reg_slverr),
    .s_hit_valid  (s_hit_valid),
    .s_hit_ready  (s_hit_ready),
    .s_hit_fields ({s_hit_prn, s_hit_seq, s_hit_code_phase, s_hit_doppler, s_hit_start_count}),
    .hit_req      (hit_req_reg),
    .hit_ack_seen (hit_ack_seen),
    .hit_ack      (hit_ack_reg),
    .hit_req_seen (hit_req_seen),
    .hit_valid    (hit_valid),
    .hit_take     (hit_take),
    .hit_fields   ({hit_prn, hit_seq, hit_code_phase, hit_doppler, hit_start_count})
);
