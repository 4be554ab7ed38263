// sample stage: count and sample against the testbench's own count and stream
module tb_trk_sample_monitor (
    input logic fe_clk,
    input logic [63:0] count,
    input logic count_valid,
    input logic [1:0] sample,
    input logic irq
);

  import tb_trk_regs_pkg::*;
  import tb_check_pkg::*;
  import tb_trk_pkg::*;

  always @(posedge fe_clk) begin
    if (!fe_in_reset && count_valid === 1'b1 && fe_count >= 0) begin
      checks += 2;
      if (count !== 64'(fe_count))
        fail($sformatf("count_reg %0d in the cycle of count %0d by the edges since the reset", count, fe_count));
      if (sample !== sample_at_count(fe_count))
        fail($sformatf("sample_reg %b at count %0d, the stream gave %b", sample, fe_count,
                       sample_at_count(fe_count)));
    end
    if (!fe_in_reset && $isunknown(irq)) fail("irq unknown");
  end

endmodule

module tb_trk_regs_monitor (
    input logic fe_clk,
    input logic fe_rst_n,
    input logic [63:0] count,
    input logic reg_req,
    input logic reg_write,
    input logic [11:0] reg_addr,
    input logic [31:0] reg_wdata,
    input logic reg_strb_ok,
    input logic reg_resp,
    input logic reg_slverr
);

  import tb_trk_regs_pkg::*;
  import tb_check_pkg::*;
  import tb_trk_pkg::*;

  always @(posedge fe_clk) begin
    if (fe_rst_n && reg_req === 1'b1) begin
      reg_event_t e;
      e.count = longint'(count);
      e.write = reg_write;
      e.addr = reg_addr;
      e.wdata = reg_wdata;
      e.strb_ok = reg_strb_ok;
      reg_events.push_back(e);
      reg_accesses++;
    end
  end

  a_resp :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n) reg_req |=> reg_resp)
  else fail("reg_resp did not follow reg_req by one cycle");

  a_resp_only :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n) reg_resp |-> $past(reg_req))
  else fail("reg_resp without reg_req in the cycle before");

  a_known :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n) !$isunknown({reg_req, reg_resp}))
  else fail("reg_req or reg_resp unknown");

endmodule

module tb_trk_handoff_monitor (
    input logic fe_clk,
    input logic fe_rst_n,
    input logic [63:0] count,
    input logic hit_valid,
    input logic hit_take,
    input logic [7:0] hit_prn,
    input logic [7:0] hit_seq,
    input logic [13:0] hit_code_phase,
    input logic [15:0] hit_doppler,
    input logic [63:0] hit_start_count,
    input logic [11:0] ch_idle,
    input logic [11:0] start_valid,
    input logic [tb_trk_design_pkg::START_W-1:0] start_data
);

  import tb_trk_regs_pkg::*;
  import tb_check_pkg::*;
  import tb_trk_pkg::*;
  import tb_trk_design_pkg::START_G2_LSB;
  import tb_trk_design_pkg::START_SAMPLE_LSB;
  import tb_trk_design_pkg::START_FRAC_LSB;
  import tb_trk_design_pkg::START_CARRIER_LSB;
  import tb_trk_design_pkg::START_CODE_LSB;
  import tb_trk_design_pkg::START_DOPPLER_LSB;
  import tb_trk_design_pkg::START_PRN_LSB;
  import tb_trk_design_pkg::START_SEQ_LSB;
  import tb_trk_design_pkg::START_SOFTWARE_BIT;

  always @(posedge fe_clk) begin
    if (fe_rst_n && hit_take === 1'b1) begin
      hit_event_t h;
      h.count = longint'(count);
      h.prn = int'(hit_prn);
      h.seq = int'(hit_seq);
      h.code_phase = int'(hit_code_phase);
      h.doppler = int'($signed(hit_doppler));
      h.start_count = longint'(hit_start_count);
      hit_events.push_back(h);
      hits_seen++;
    end
    if (fe_rst_n && start_valid != 0) begin
      int channel;
      channel = -1;
      for (int c = 0; c < CHANNELS; c++) if (start_valid[c]) channel = c;
      start_events++;
      push_unit(longint'(count), EV_START, channel, longint'(start_data[START_SAMPLE_LSB+:64]),
                int'(start_data[START_G2_LSB+:10]), int'(start_data[START_FRAC_LSB+:32]),
                int'(start_data[START_CARRIER_LSB+:32]), int'(start_data[START_CODE_LSB+:32]),
                int'(start_data[START_DOPPLER_LSB+:32]), int'(start_data[START_PRN_LSB+:8]),
                int'(start_data[START_SEQ_LSB+:8]), int'(start_data[START_SOFTWARE_BIT]));
    end
  end

  a_take_valid :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n) hit_take |-> hit_valid)
  else fail("hit_take without hit_valid");

  a_take_single :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n) hit_take |=> !hit_take)
  else fail("hit_take high for two cycles");

  a_start_onehot :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n) $onehot0(start_valid))
  else fail($sformatf("start_valid 0x%03h not one-hot", start_valid));

  a_start_idle :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n) (start_valid & ~ch_idle) == 0)
  else fail($sformatf("start_valid 0x%03h on a channel that is not idle (ch_idle 0x%03h)", start_valid, ch_idle));

  a_idle_falls :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n)
                   start_valid != 0 |=> (ch_idle & $past(start_valid)) == 0)
  else fail("ch_idle did not fall in the cycle after start_valid");

endmodule

module tb_trk_channel_monitor (
    input logic fe_gclk,
    input logic fe_rst_n,
    input logic [63:0] count,
    input logic req,
    input logic [1:0] req_kind,
    input logic [tb_trk_design_pkg::DUMP_W-1:0] dump,
    input logic take,
    input logic done,
    input logic res_valid,
    input logic [tb_trk_design_pkg::RES_W-1:0] res_data,
    input logic lock_event,
    input logic sync_event,
    input logic loss_event,
    input logic overrun_event,
    input logic bit_valid,
    input logic bit_value,
    input logic [15:0] bit_index
);

  import tb_trk_regs_pkg::*;
  import tb_check_pkg::*;
  import tb_trk_pkg::*;
  import tb_trk_design_pkg::*;

  int channel;
  bit dump_pending = 1'b0;
  logic [DUMP_W-1:0] dump_held;

  initial channel = path_index($sformatf("%m"));

  function automatic int sum(int lsb);
    return int'($signed(dump[lsb+:ACC_W]));
  endfunction

  // a lost channel is idle in its commit sample's cycle and shows the pulses of that commit with
  // its clock stopped, so they are taken on the free-running clock
  always @(posedge fe_clock) begin
    if (fe_rst_n === 1'b1) begin
      if (lock_event || sync_event || loss_event || bit_valid) begin
        push_unit(longint'(count), EV_COMMIT, channel, 0,
                  int'({bit_valid && bit_value, bit_valid, loss_event, sync_event, lock_event}),
                  int'(bit_index));
        if (lock_event) begin
          lock_events++;
          last_lock_count[channel] = longint'(count);
        end
        if (sync_event) begin
          sync_events++;
          last_sync_count[channel] = longint'(count);
        end
        if (loss_event) begin
          loss_events++;
          last_loss_count[channel] = longint'(count);
        end
        if (bit_valid) begin
          bit_events++;
          last_bit_channel = channel;
        end
      end
      if (overrun_event === 1'b1)
        fail($sformatf("channel %0d: overrun at count %0d", channel, count));
    end
  end

  always @(posedge fe_gclk) begin
    if (!fe_rst_n) begin
      dump_pending = 1'b0;
    end else begin
      if (dump_pending && !(req && req_kind == 2'(REQ_DUMP))) dump_pending = 1'b0;
      if (dump_pending && dump !== dump_held)
        fail($sformatf("channel %0d: dump word changed at count %0d before the engine took it", channel, count));
      if (req === 1'b1 && req_kind == 2'(REQ_DUMP) && !dump_pending) begin
        dump_pending = 1'b1;
        dump_held = dump;
        dump_events++;
        if (first_dump_count[channel] < 0) first_dump_count[channel] = longint'(count);
        last_dump_count[channel] = longint'(count);
        dumps_by_channel[channel]++;
        push_unit(longint'(count), EV_DUMP, channel, 0, sum(DUMP_IE_LSB), sum(DUMP_QE_LSB),
                  sum(DUMP_IP_LSB), sum(DUMP_QP_LSB), sum(DUMP_IL_LSB), sum(DUMP_QL_LSB),
                  int'(dump[DUMP_GEN_LSB+:GEN_W]), int'(dump[DUMP_MS_LSB+:MS_W]));
      end
      if (take === 1'b1 && dump_pending) begin
        push_unit(longint'(count), EV_TAKE, channel, 0, int'(dump[DUMP_GEN_LSB+:GEN_W]),
                  int'(dump[DUMP_MS_LSB+:MS_W]));
        dump_pending = 1'b0;
        last_take_count[channel] = longint'(count);
      end
      dump_waiting[channel] = dump_pending;
      if (res_valid === 1'b1) begin
        result_events++;
        push_unit(longint'(count), EV_RESULT, channel, 0, int'(res_data[RES_CARRIER_LSB+:32]),
                  int'(res_data[RES_CODE_LSB+:32]), int'(res_data[RES_GEN_LSB+:GEN_W]),
                  int'({res_data[RES_BIT_BIT], res_data[RES_BIT_VALID_BIT], res_data[RES_LOSS_BIT],
                        res_data[RES_SYNC_BIT], res_data[RES_LOCK_BIT], res_data[RES_TRACK_BIT]}),
                  int'(res_data[RES_POSITION_LSB+:MS_W]), int'(res_data[RES_CN0_LSB+:CN0_W]),
                  int'(res_data[RES_INDEX_LSB+:16]));
      end
    end
  end

  a_req_held :
  assert property (@(posedge fe_gclk) disable iff (!fe_rst_n)
                   req && req_kind == 2'(REQ_DUMP) && !take |=> req)
  else fail($sformatf("channel %0d: dump request dropped before take", channel));

  a_events_known :
  assert property (@(posedge fe_gclk) disable iff (!fe_rst_n)
                   !$isunknown({req, take, done, res_valid, lock_event, sync_event, loss_event, overrun_event, bit_valid}))
  else fail($sformatf("channel %0d: request, engine or event pulse unknown", channel));

endmodule

// the engine serves one request at a time, and a channel that keeps requesting waits for each
// other channel at most once
module tb_trk_loop_monitor (
    input logic fe_gclk,
    input logic fe_rst_n,
    input logic [11:0] ch_req,
    input logic [23:0] ch_req_kind,
    input logic [11:0] take,
    input logic [11:0] done,
    input logic [11:0] res_valid
);

  import tb_trk_regs_pkg::*;
  import tb_check_pkg::*;
  import tb_trk_pkg::*;

  import tb_trk_design_pkg::REQ_DUMP;

  int dump_owner = -1;
  bit [11:0] served_while_waiting[12];
  bit [11:0] taken_request = '0;

  always @(posedge fe_gclk) begin
    if (!fe_rst_n) begin
      dump_owner = -1;
      taken_request = '0;
      foreach (served_while_waiting[c]) served_while_waiting[c] = '0;
    end else begin
      if ($countones(ch_req) > max_requests) max_requests = $countones(ch_req);
      if (!$onehot0(take) || !$onehot0(done) || !$onehot0(res_valid))
        fail($sformatf("engine pulses not one-hot: take 0x%03h done 0x%03h res_valid 0x%03h", take, done, res_valid));
      if (dump_owner >= 0 && !res_valid[dump_owner] && ((take | done | res_valid) != 0))
        fail($sformatf("engine moved on from the dump of channel %0d before its result (take 0x%03h done 0x%03h res_valid 0x%03h)",
                       dump_owner, take, done, res_valid));
      if (dump_owner >= 0 && res_valid[dump_owner]) dump_owner = -1;
      for (int c = 0; c < CHANNELS; c++) begin
        bit served;
        served = take[c] || (done[c] && !taken_request[c]);
        if (take[c] && ch_req_kind[2*c+:2] == 2'(REQ_DUMP)) dump_owner = c;
        if (take[c] && ch_req_kind[2*c+:2] != 2'(REQ_DUMP)) taken_request[c] = 1'b1;
        if (done[c]) taken_request[c] = 1'b0;
        if (!served) continue;
        served_while_waiting[c] = '0;
        for (int w = 0; w < CHANNELS; w++) begin
          if (w == c || !ch_req[w]) continue;
          if (served_while_waiting[w][c])
            fail($sformatf("channel %0d served twice while channel %0d kept requesting", c, w));
          served_while_waiting[w][c] = 1'b1;
        end
      end
      for (int w = 0; w < CHANNELS; w++) if (!ch_req[w]) served_while_waiting[w] = '0;
    end
  end

endmodule

bind sacq_trk tb_trk_sample_monitor u_tb_sample_monitor (
    .fe_clk(fe_clk),
    .count(count_reg),
    .count_valid(count_valid_reg),
    .sample(sample_reg),
    .irq(irq)
);

bind sacq_trk_regs tb_trk_regs_monitor u_tb_regs_monitor (
    .fe_clk(fe_clk),
    .fe_rst_n(fe_rst_n),
    .count(count),
    .reg_req(reg_req),
    .reg_write(reg_write),
    .reg_addr(reg_addr),
    .reg_wdata(reg_wdata),
    .reg_strb_ok(reg_strb_ok),
    .reg_resp(reg_resp),
    .reg_slverr(reg_slverr)
);

bind sacq_trk_handoff tb_trk_handoff_monitor u_tb_handoff_monitor (
    .fe_clk(fe_clk),
    .fe_rst_n(fe_rst_n),
    .count(count),
    .hit_valid(hit_valid),
    .hit_take(hit_take),
    .hit_prn(hit_prn),
    .hit_seq(hit_seq),
    .hit_code_phase(hit_code_phase),
    .hit_doppler(hit_doppler),
    .hit_start_count(hit_start_count),
    .ch_idle(ch_idle),
    .start_valid(start_valid),
    .start_data(start_data)
);

bind sacq_trk_channel tb_trk_channel_monitor u_tb_channel_monitor (
    .fe_gclk(fe_gclk),
    .fe_rst_n(fe_rst_n),
    .count(count),
    .req(req),
    .req_kind(req_kind),
    .dump(dump),
    .take(take),
    .done(done),
    .res_valid(res_valid),
    .res_data(res_data),
    .lock_event(lock_event),
    .sync_event(sync_event),
    .loss_event(loss_event),
    .overrun_event(overrun_event),
    .bit_valid(bit_valid),
    .bit_value(bit_value),
    .bit_index(bit_index)
);

bind sacq_trk_loop tb_trk_loop_monitor u_tb_loop_monitor (
    .fe_gclk(fe_gclk),
    .fe_rst_n(fe_rst_n),
    .ch_req(ch_req),
    .ch_req_kind(ch_req_kind),
    .take(take),
    .done(done),
    .res_valid(res_valid)
);
