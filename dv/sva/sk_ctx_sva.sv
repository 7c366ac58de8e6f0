`include "sk_defs.vh"

module sk_ctx_sva (
    input logic                      clk,
    input logic                      rst_n,
    input logic [      `SK_OP_W-1:0] p1_op,
    input logic                      c2_hit,
    input logic                      cm_valid,
    input logic [    `SK_SLOT_W-1:0] cm_slot,
    input logic                      cm_ack_valid,
    input logic [    `SK_SLOT_W-1:0] cm_ack_slot,
    input logic                      cd_valid,
    input logic                      cbuf_avail,
    input logic                      pc_req_valid,
    input logic                      pc_req_ready,
    input logic [  `SK_WALKER_W-1:0] pc_req_walker,
    input logic [     `SK_RID_W-1:0] pc_req_rid,
    input logic [   `SK_PASID_W-1:0] pc_req_pasid,
    input logic [     `SK_PPN_W-1:0] pc_req_pt_ptr,
    input logic                      pc_rsp_valid,
    input logic [  `SK_WALKER_W-1:0] pc_rsp_walker,
    input logic                      inv_valid,
    input logic                      inv_done,
    input logic                      m_ar_valid,
    input logic                      m_ar_ready,
    input logic [  `SK_AXI_ID_W-1:0] m_ar_id,
    input logic [`SK_AXI_ADDR_W-1:0] m_ar_addr,
    input logic [               1:0] m_ar_len
);

  localparam int PAGE_BEATS_LOG = 4;

  // outputs quiet in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !(pc_rsp_valid || inv_done || m_ar_valid));
  // the miss acknowledge and done follow their registers, which are clear
  // from the second cycle of reset. cbuf_avail and pc_req_ready may be high
  // in reset, where no miss comes and no walker asks
  a_reset_miss_clear :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !(cm_ack_valid || cd_valid));

  // miss acknowledge
  a_ack_follows_miss :
  assert property (@(posedge clk) disable iff (!rst_n)
      cm_valid |=> cm_ack_valid && (cm_ack_slot == $past(
      cm_slot
  )));

  a_ack_only_after_miss :
  assert property (@(posedge clk) disable iff (!rst_n) cm_ack_valid |-> $past(cm_valid));

  // lookup results
  a_hit_after_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) c2_hit |-> $past(p1_op) == `SK_OP_LOOKUP);

  // read address channel
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ar_valid && !m_ar_ready |=> m_ar_valid && $stable(
      m_ar_id
  ) && $stable(
      m_ar_addr
  ) && $stable(
      m_ar_len
  ));

  a_ar_id :
  assert property (@(posedge clk) disable iff (!rst_n) m_ar_valid |->
      (m_ar_id >= `SK_AXI_ID_CTX_BASE) && (m_ar_id < `SK_AXI_ID_CTX_BASE + `SK_CBUFS));

  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n) m_ar_valid |->
      (m_ar_len <= 2'd1) && (m_ar_addr[PAGE_BEATS_LOG-1:0] == '0));

  // pasid requests, one outstanding per walker
  logic [`SK_WALKERS-1:0] walker_busy_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walker_busy_reg <= '0;
    end else begin
      if (pc_rsp_valid) begin
        walker_busy_reg[pc_rsp_walker] <= 1'b0;
      end
      if (pc_req_valid && pc_req_ready) begin
        walker_busy_reg[pc_req_walker] <= 1'b1;
      end
    end
  end

  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pc_req_valid && !pc_req_ready |=> pc_req_valid && $stable(
      pc_req_walker
  ) && $stable(
      pc_req_rid
  ) && $stable(
      pc_req_pasid
  ) && $stable(
      pc_req_pt_ptr
  ));

  a_rsp_to_waiting_walker :
  assert property (@(posedge clk) disable iff (!rst_n)
      pc_rsp_valid |-> walker_busy_reg[pc_rsp_walker]);

  // one done per invalidation window
  logic inv_done_seen_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || !inv_valid) begin
      inv_done_seen_reg <= 1'b0;
    end else if (inv_done) begin
      inv_done_seen_reg <= 1'b1;
    end
  end

  a_done_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) inv_done |-> inv_valid);

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) inv_done |-> !inv_done_seen_reg);

endmodule

module sk_ctx_fetch_sva (
    input logic                      clk,
    input logic                      rst_n,
    input logic [     `SK_CBUFS-1:0] busy_reg,
    input logic [     `SK_CBUFS-1:0] kind_pasid_reg,
    input logic [     `SK_CBUFS-1:0] issued_reg,
    input logic [     `SK_CBUFS-1:0] done_reg,
    input logic [     `SK_CBUFS-1:0] stale_reg,
    input logic [     `SK_CBUFS-1:0] cm_match,
    input logic [     `SK_CBUFS-1:0] pm_match,
    input logic                      cm_alloc,
    input logic                      pm_alloc,
    input logic [     `SK_CBUFS-1:0] pm_free,
    input logic [     `SK_CBUFS-1:0] fill_reg,
    input logic [     `SK_CBUFS-1:0] pfill_reg,
    input logic                      cd_valid,
    input logic [    `SK_CBUF_W-1:0] cd_buf,
    input logic                      crel_valid,
    input logic [    `SK_CBUF_W-1:0] crel_buf,
    input logic [      `SK_CBUF_W:0] free_count,
    input logic [      `SK_CBUF_W:0] inflight,
    input logic [    `SK_CBUF_W-1:0] cm_alloc_buf,
    input logic [     `SK_PPN_W-1:0] cfg_dt_base,
    input logic [       `SK_RID_W:0] cfg_dt_size,
    input logic                      m_ar_valid,
    input logic [`SK_AXI_ADDR_W-1:0] m_ar_addr,
    input logic [    `SK_CBUF_W-1:0] ar_buf_reg
);

  localparam int PAGE_SHIFT = 12;
  localparam int DTE_SHIFT = 5;

  // buffers leave reset idle and clean
  a_reset_clean :
  assert property (@(posedge clk) $past(
      !rst_n
  ) && rst_n |-> (busy_reg | issued_reg | done_reg | stale_reg | fill_reg | pfill_reg) == '0);

  // buffer accounting
  a_pasid_room :
  assert property (@(posedge clk) disable iff (!rst_n) pm_alloc |-> |pm_free);

  a_room_kept :
  assert property (@(posedge clk) disable iff (!rst_n) free_count >= inflight);

  a_one_merge_target :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cm_match) && $onehot0(pm_match));

  a_done_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      cd_valid |-> busy_reg[cd_buf] && done_reg[cd_buf] && !kind_pasid_reg[cd_buf]);

  a_release_device_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      crel_valid |-> busy_reg[crel_buf] && done_reg[crel_buf] && !kind_pasid_reg[crel_buf]);

  a_fill_from_done :
  assert property (@(posedge clk) disable iff (!rst_n) (fill_reg & ~(busy_reg & done_reg)) == '0);

  // device-entry reads stay in the table whose size was checked at allocation
  logic [`SK_PPN_W-1:0] table_base_reg[`SK_CBUFS];
  logic [`SK_RID_W:0] table_size_reg[`SK_CBUFS];
  logic [`SK_AXI_ADDR_W-1:0] table_start;
  logic [`SK_AXI_ADDR_W-1:0] table_end;

  always_ff @(posedge clk) begin
    if (cm_alloc) begin
      table_base_reg[cm_alloc_buf] <= cfg_dt_base;
      table_size_reg[cm_alloc_buf] <= cfg_dt_size;
    end
  end

  assign table_start = {table_base_reg[ar_buf_reg], PAGE_SHIFT'(0)};
  assign table_end   = table_start + (`SK_AXI_ADDR_W'(table_size_reg[ar_buf_reg]) << DTE_SHIFT);

  a_dte_read_in_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ar_valid && !kind_pasid_reg[ar_buf_reg] |->
      (m_ar_addr >= table_start) && (m_ar_addr < table_end));

endmodule

module sk_ctx_dev_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] hit_vec_reg,
    input logic        fill_taken,
    input logic        p2_ram_read_reg
);

  // at most one entry per requester id
  a_one_hit :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(hit_vec_reg));

  a_fill_ram_free :
  assert property (@(posedge clk) disable iff (!rst_n) fill_taken |-> !p2_ram_read_reg);

endmodule

module sk_ctx_pasid_sva (
    input logic         clk,
    input logic         rst_n,
    input logic [127:0] hit_vec,
    input logic         s3_valid_reg,
    input logic         dl_valid,
    input logic [  2:0] upd_count_reg,
    input logic [127:0] valid_reg
);

  localparam int UPD_DEPTH = 4;

  // reset empties the cache
  a_reset_empty :
  assert property (@(posedge clk) !rst_n |=> valid_reg == '0);

  // at most one entry per requester id and pasid
  a_one_hit :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(hit_vec));

  a_one_response :
  assert property (@(posedge clk) disable iff (!rst_n) !(s3_valid_reg && dl_valid));

  a_update_queue :
  assert property (@(posedge clk) disable iff (!rst_n) upd_count_reg <= UPD_DEPTH);

endmodule

bind sk_ctx sk_ctx_sva u_ctx_sva (.*);

bind sk_ctx_fetch sk_ctx_fetch_sva u_fetch_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .busy_reg      (busy_reg),
    .kind_pasid_reg(kind_pasid_reg),
    .issued_reg    (issued_reg),
    .done_reg      (done_reg),
    .stale_reg     (stale_reg),
    .cm_match      (cm_match),
    .pm_match      (pm_match),
    .cm_alloc      (cm_alloc),
    .pm_alloc      (pm_alloc),
    .pm_free       (pm_free),
    .fill_reg      (fill_reg),
    .pfill_reg     (pfill_reg),
    .cd_valid      (cd_valid),
    .cd_buf        (cd_buf),
    .crel_valid    (crel_valid),
    .crel_buf      (crel_buf),
    .free_count    (free_count),
    .inflight      (inflight),
    .cm_alloc_buf  (cm_alloc_buf),
    .cfg_dt_base   (cfg_dt_base),
    .cfg_dt_size   (cfg_dt_size),
    .m_ar_valid    (m_ar_valid),
    .m_ar_addr     (m_ar_addr),
    .ar_buf_reg    (ar_buf_reg)
);

bind sk_ctx_dev sk_ctx_dev_sva u_dev_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .hit_vec_reg    (hit_vec_reg),
    .fill_taken     (fill_taken),
    .p2_ram_read_reg(p2_ram_read_reg)
);

bind sk_ctx_pasid sk_ctx_pasid_sva u_pasid_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .hit_vec      (hit_vec),
    .s3_valid_reg (s3_valid_reg),
    .dl_valid     (dl_valid),
    .upd_count_reg(upd_count_reg),
    .valid_reg    (valid_reg)
);
