`include "sk_defs.vh"

module sk_csr_sva (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      s_apb_psel,
    input logic                      s_apb_penable,
    input logic                      s_apb_pwrite,
    input logic [`SK_APB_ADDR_W-1:0] s_apb_paddr,
    input logic [`SK_APB_DATA_W-1:0] s_apb_pwdata,
    input logic [               3:0] s_apb_pstrb,
    input logic                      s_apb_pready,
    input logic [  `SK_AXI_ID_W-1:0] m_axi_awid,
    input logic [`SK_AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [               7:0] m_axi_awlen,
    input logic [               2:0] m_axi_awsize,
    input logic [               1:0] m_axi_awburst,
    input logic                      m_axi_awvalid,
    input logic                      m_axi_awready,
    input logic [`SK_AXI_DATA_W-1:0] m_axi_wdata,
    input logic [`SK_AXI_STRB_W-1:0] m_axi_wstrb,
    input logic                      m_axi_wlast,
    input logic                      m_axi_wvalid,
    input logic                      m_axi_wready,
    input logic [  `SK_AXI_ID_W-1:0] m_axi_bid,
    input logic [               1:0] m_axi_bresp,
    input logic                      m_axi_bvalid,
    input logic                      m_axi_bready,
    input logic [  `SK_AXI_ID_W-1:0] m_axi_arid,
    input logic [`SK_AXI_ADDR_W-1:0] m_axi_araddr,
    input logic [               7:0] m_axi_arlen,
    input logic [               2:0] m_axi_arsize,
    input logic [               1:0] m_axi_arburst,
    input logic                      m_axi_arvalid,
    input logic                      m_axi_arready,
    input logic [  `SK_AXI_ID_W-1:0] m_axi_rid,
    input logic [`SK_AXI_DATA_W-1:0] m_axi_rdata,
    input logic [               1:0] m_axi_rresp,
    input logic                      m_axi_rlast,
    input logic                      m_axi_rvalid,
    input logic                      m_axi_rready,
    input logic                      ptw_ar_valid,
    input logic                      ptw_ar_ready,
    input logic [  `SK_AXI_ID_W-1:0] ptw_ar_id,
    input logic [`SK_AXI_ADDR_W-1:0] ptw_ar_addr,
    input logic [               1:0] ptw_ar_len,
    input logic                      ctx_ar_valid,
    input logic                      ctx_ar_ready,
    input logic [  `SK_AXI_ID_W-1:0] ctx_ar_id,
    input logic [`SK_AXI_ADDR_W-1:0] ctx_ar_addr,
    input logic [               1:0] ctx_ar_len,
    input logic                      cmd_ar_valid,
    input logic                      cmd_ar_ready,
    input logic [  `SK_AXI_ID_W-1:0] cmd_ar_id,
    input logic [`SK_AXI_ADDR_W-1:0] cmd_ar_addr,
    input logic [               1:0] cmd_ar_len,
    input logic                      cmd_aw_valid,
    input logic                      cmd_aw_ready,
    input logic [  `SK_AXI_ID_W-1:0] cmd_aw_id,
    input logic [`SK_AXI_ADDR_W-1:0] cmd_aw_addr,
    input logic [`SK_AXI_DATA_W-1:0] cmd_aw_data,
    input logic [`SK_AXI_STRB_W-1:0] cmd_aw_strb,
    input logic                      evt_aw_valid,
    input logic                      evt_aw_ready,
    input logic [  `SK_AXI_ID_W-1:0] evt_aw_id,
    input logic [`SK_AXI_ADDR_W-1:0] evt_aw_addr,
    input logic [`SK_AXI_DATA_W-1:0] evt_aw_data,
    input logic [`SK_AXI_STRB_W-1:0] evt_aw_strb,
    input logic                      mr_valid,
    input logic [  `SK_AXI_ID_W-1:0] mr_id,
    input logic [`SK_AXI_DATA_W-1:0] mr_data,
    input logic [               1:0] mr_resp,
    input logic                      mr_last,
    input logic                      mb_valid,
    input logic [  `SK_AXI_ID_W-1:0] mb_id,
    input logic [               1:0] mb_resp,
    input logic                      cfg_cmd_head_wr,
    input logic                      cfg_evt_tail_wr,
    input logic                      cfg_halt_clr,
    input logic [     `SK_IRQ_W-1:0] cfg_irq_clr,
    input logic                      cfg_ovf_clr,
    input logic                      cfg_err_clr,
    input logic                      cfg_drop_clr,
    input logic                      st_axi_unexpected
);

  localparam int PtwCap = 8;
  localparam int CtxCap = 4;
  localparam int CmdCap = 1;
  localparam int EvtCap = 2;
  localparam logic [2:0] BeatSize = 3'd4;
  localparam logic [1:0] BurstIncr = 2'b01;

  // valid and ready outputs are low from the first reset edge on
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !(s_apb_pready || m_axi_awvalid || m_axi_wvalid ||
      m_axi_arvalid || m_axi_rready || m_axi_bready || ptw_ar_ready || ctx_ar_ready ||
      cmd_ar_ready || cmd_aw_ready || evt_aw_ready || mr_valid || mb_valid));

  a_reset_pulses :
  assert property (@(posedge clk) !rst_n |=> !(cfg_cmd_head_wr || cfg_evt_tail_wr ||
      cfg_halt_clr || (|cfg_irq_clr) || cfg_ovf_clr || cfg_err_clr || cfg_drop_clr));

  // apb
  a_apb_zero_wait :
  assert property (@(posedge clk) rst_n && $past(rst_n) |-> s_apb_pready);

  a_apb_access_follows_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable);

  a_apb_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_psel && !s_apb_penable |=> $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && $stable(
      s_apb_pwdata
  ) && $stable(
      s_apb_pstrb
  ));

  a_apb_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && s_apb_penable && !s_apb_pready |=>
      s_apb_psel && s_apb_penable && $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ));

  // axi master channels
  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
      $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ));

  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid &&
      $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  ));

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid &&
      $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));

  a_ar_format :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arlen <= 8'd3 && m_axi_arsize == BeatSize &&
      m_axi_arburst == BurstIncr);

  a_aw_format :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awlen == 8'd0 && m_axi_awsize == BeatSize &&
      m_axi_awburst == BurstIncr);

  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_wlast);

  a_responses_taken :
  assert property (@(posedge clk) rst_n && $past(rst_n) |-> m_axi_rready && m_axi_bready);

  // write data never runs ahead of its address
  int aw_count;
  int w_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_count <= 0;
      w_count  <= 0;
    end else begin
      aw_count <= aw_count + int'(m_axi_awvalid && m_axi_awready);
      w_count  <= w_count + int'(m_axi_wvalid && m_axi_wready);
    end
  end

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && m_axi_wready |-> aw_count + int'(m_axi_awvalid && m_axi_awready) > w_count);

  // source channels
  a_ptw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ptw_ar_valid && !ptw_ar_ready |=> ptw_ar_valid &&
      $stable(
      {ptw_ar_id, ptw_ar_addr, ptw_ar_len}
  ));

  a_ctx_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_ar_valid && !ctx_ar_ready |=> ctx_ar_valid &&
      $stable(
      {ctx_ar_id, ctx_ar_addr, ctx_ar_len}
  ));

  a_cmd_rd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_ar_valid && !cmd_ar_ready |=> cmd_ar_valid &&
      $stable(
      {cmd_ar_id, cmd_ar_addr, cmd_ar_len}
  ));

  a_cmd_wr_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_aw_valid && !cmd_aw_ready |=> cmd_aw_valid &&
      $stable(
      {cmd_aw_id, cmd_aw_addr, cmd_aw_data, cmd_aw_strb}
  ));

  a_evt_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_aw_valid && !evt_aw_ready |=> evt_aw_valid &&
      $stable(
      {evt_aw_id, evt_aw_addr, evt_aw_data, evt_aw_strb}
  ));

  a_source_ids :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!ptw_ar_valid || ptw_ar_id < `SK_AXI_ID_CTX_BASE) &&
      (!ctx_ar_valid || (ctx_ar_id >= `SK_AXI_ID_CTX_BASE && ctx_ar_id < `SK_AXI_ID_CMD_RD)) &&
      (!cmd_ar_valid || cmd_ar_id == `SK_AXI_ID_CMD_RD) &&
      (!cmd_aw_valid || cmd_aw_id == `SK_AXI_ID_CMD_WR) &&
      (!evt_aw_valid || evt_aw_id >= `SK_AXI_ID_EVT_WR));

  a_one_read_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {ptw_ar_ready, ctx_ar_ready, cmd_ar_ready}
  ));

  a_one_write_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({cmd_aw_ready, evt_aw_ready}));

  // outstanding transactions per source, from the handshake to the last beat or response
  int  ptw_out;
  int  ctx_out;
  int  cmd_rd_out;
  int  cmd_wr_out;
  int  evt_out;

  wire read_done = mr_valid && mr_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ptw_out    <= 0;
      ctx_out    <= 0;
      cmd_rd_out <= 0;
      cmd_wr_out <= 0;
      evt_out    <= 0;
    end else begin
      ptw_out <= ptw_out + int'(ptw_ar_valid && ptw_ar_ready) -
          int'(read_done && mr_id < `SK_AXI_ID_CTX_BASE);
      ctx_out <= ctx_out + int'(ctx_ar_valid && ctx_ar_ready) -
          int'(read_done && mr_id >= `SK_AXI_ID_CTX_BASE && mr_id < `SK_AXI_ID_CMD_RD);
      cmd_rd_out <= cmd_rd_out + int'(cmd_ar_valid && cmd_ar_ready) -
          int'(read_done && mr_id == `SK_AXI_ID_CMD_RD);
      cmd_wr_out <= cmd_wr_out + int'(cmd_aw_valid && cmd_aw_ready) -
          int'(mb_valid && mb_id == `SK_AXI_ID_CMD_WR);
      evt_out <= evt_out + int'(evt_aw_valid && evt_aw_ready) -
          int'(mb_valid && mb_id >= `SK_AXI_ID_EVT_WR);
    end
  end

  a_credits :
  assert property (@(posedge clk) disable iff (!rst_n)
      ptw_out <= PtwCap && ctx_out <= CtxCap && cmd_rd_out <= CmdCap &&
      cmd_wr_out <= CmdCap && evt_out <= EvtCap);

  // beats left on each read id and write bursts outstanding on each write id, from the
  // address handshake on the port to the last beat or the write response
  localparam int Ids = 1 << `SK_AXI_ID_W;

  int rd_left[Ids];
  int wr_open[Ids];

  wire r_expected = rd_left[m_axi_rid] != 0;
  wire r_due = rd_left[m_axi_rid] == 1;
  wire b_expected = wr_open[m_axi_bid] != 0;
  wire r_taken = m_axi_rvalid && m_axi_rready;
  wire b_taken = m_axi_bvalid && m_axi_bready;
  wire r_misplaced = r_taken && r_expected && (m_axi_rlast != r_due);
  wire [1:0] r_error = m_axi_rresp == `SK_AXI_RESP_DECERR ? `SK_AXI_RESP_DECERR :
      `SK_AXI_RESP_SLVERR;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < Ids; i++) begin
        rd_left[i] <= 0;
        wr_open[i] <= 0;
      end
    end else begin
      for (int i = 0; i < Ids; i++) begin
        if (m_axi_arvalid && m_axi_arready && m_axi_arid == i) begin
          rd_left[i] <= int'(m_axi_arlen) + 1;
        end else if (r_taken && r_expected && m_axi_rid == i) begin
          rd_left[i] <= m_axi_rlast ? 0 : rd_left[i] - 1;
        end
        wr_open[i] <= wr_open[i] + int'(m_axi_awvalid && m_axi_awready && m_axi_awid == i) -
            int'(b_taken && b_expected && m_axi_bid == i);
      end
    end
  end

  // every read id carries one burst at a time, so its beats can be counted
  a_read_one_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && m_axi_arready |-> rd_left[m_axi_arid] == 0);

  // a beat or response of an id with nothing outstanding is dropped and only marks the status
  a_read_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_taken && !r_expected |=> !mr_valid && st_axi_unexpected);

  a_write_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_taken && !b_expected |=> !mb_valid && st_axi_unexpected);

  // a missing or early rlast ends the burst as an error and marks the status
  a_read_misplaced :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_misplaced |=> mr_valid && mr_last && mr_resp == $past(
      r_error
  ) && st_axi_unexpected);

  a_unexpected_cause :
  assert property (@(posedge clk) disable iff (!rst_n) st_axi_unexpected |-> $past(
      r_taken && !r_expected || r_misplaced || b_taken && !b_expected
  ));

  // the others are passed on unchanged
  a_read_broadcast :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_taken && r_expected && !r_misplaced |=> mr_valid && mr_id == $past(
      m_axi_rid
  ) && mr_data == $past(
      m_axi_rdata
  ) && mr_resp == $past(
      m_axi_rresp
  ) && mr_last == $past(
      m_axi_rlast
  ));

  a_read_misplaced_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_misplaced |=> mr_id == $past(
      m_axi_rid
  ) && mr_data == $past(
      m_axi_rdata
  ));

  a_write_broadcast :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_taken && b_expected |=> mb_valid && mb_id == $past(
      m_axi_bid
  ) && mb_resp == $past(
      m_axi_bresp
  ));

  c_ptw_full :
  cover property (@(posedge clk) ptw_out == PtwCap);
  c_evt_full :
  cover property (@(posedge clk) evt_out == EvtCap);
  c_w_with_aw :
  cover property (@(posedge clk) m_axi_wvalid && m_axi_wready && m_axi_awvalid && m_axi_awready);
  c_read_dropped :
  cover property (@(posedge clk) r_taken && !r_expected);
  c_write_dropped :
  cover property (@(posedge clk) b_taken && !b_expected);
  c_read_last_missing :
  cover property (@(posedge clk) r_misplaced && !m_axi_rlast);
  c_read_last_early :
  cover property (@(posedge clk) r_misplaced && m_axi_rlast);

endmodule

bind sk_csr sk_csr_sva u_sk_csr_sva (.*);

module sk_csr_skid_sva (
    input logic clk,
    input logic rst_n,
    input logic s_valid,
    input logic hold_valid,
    input logic out_valid
);

  // the arbiter offers an entry only where the buffer promised space
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid |-> !hold_valid);

  a_hold_behind_out :
  assert property (@(posedge clk) disable iff (!rst_n) hold_valid |-> out_valid);

endmodule

module sk_csr_credit_sva #(
    parameter int CAP   = 4,
    parameter int CNT_W = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic             take,
    input logic             give,
    input logic [CNT_W-1:0] count
);

  a_cap :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CAP);

  // only responses of outstanding bursts return credit, so the count never underflows
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) give && !take |-> count != 0);

  a_no_take_at_cap :
  assert property (@(posedge clk) disable iff (!rst_n) take && !give |-> count < CAP);

endmodule

module sk_csr_open_sva #(
    parameter int CAP   = 1,
    parameter int CNT_W = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             issue,
    input logic             retire,
    input logic [CNT_W-1:0] count
);

  a_open_cap :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CAP);

  a_open_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) retire && !issue |-> count != 0);

  a_open_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) issue && !retire |-> count < CAP);

endmodule

module sk_csr_rr_sva #(
    parameter int N = 3
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] ready
);

  a_one_ready :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ready));

endmodule

bind sk_csr_skid sk_csr_skid_sva u_sk_csr_skid_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .s_valid   (s_valid),
    .hold_valid(hold_valid_reg),
    .out_valid (out_valid_reg)
);

bind sk_csr_credit sk_csr_credit_sva #(
    .CAP  (CAP),
    .CNT_W($clog2(CAP + 1))
) u_sk_csr_credit_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .take (take),
    .give (give),
    .count(count_reg)
);

bind sk_csr_open sk_csr_open_sva #(
    .CAP  (CAP),
    .CNT_W(CNT_W)
) u_sk_csr_open_sva (
    .clk   (clk),
    .rst_n (rst_n),
    .issue (issue),
    .retire(retire),
    .count (count_reg)
);

bind sk_csr_rr sk_csr_rr_sva #(
    .N(N)
) u_sk_csr_rr_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .ready(ready_reg)
);
