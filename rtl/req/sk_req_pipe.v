`include "sk_defs.vh"

module sk_req_pipe (
    input wire clk,
    input wire rst_n,
    input wire cfg_te,
    input wire inv_window,

    input wire [    `SK_OP_W-1:0] p1_op,
    input wire [  `SK_SLOT_W-1:0] p1_slot,
    input wire                    p1_cbuf_valid,
    input wire [  `SK_CBUF_W-1:0] p1_cbuf,
    input wire [   `SK_RID_W-1:0] p1_rid,
    input wire                    p1_pasid_valid,
    input wire [ `SK_PASID_W-1:0] p1_pasid,
    input wire [    `SK_VA_W-1:0] p1_addr,
    input wire                    p1_write,
    input wire [  `SK_KIND_W-1:0] p1_kind,
    input wire [   `SK_TAG_W-1:0] p1_tag,
    input wire [   `SK_LEN_W-1:0] p1_len,
    input wire                    p1_rsv_valid,
    input wire [`SK_WALKER_W-1:0] p1_rsv_walker,
    input wire                    p1_avail,
    input wire                    p1_stale,

    input wire                     c2_hit,
    input wire                     c2_stale,
    input wire [     `SK_ST_W-1:0] c2_status,
    input wire [ `SK_REASON_W-1:0] c2_reason,
    input wire [    `SK_DOM_W-1:0] c2_domain,
    input wire [   `SK_MODE_W-1:0] c2_mode,
    input wire                     c2_r,
    input wire                     c2_w,
    input wire                     c2_ats,
    input wire [`SK_PT_SIZE_W-1:0] c2_pt_size,
    input wire [    `SK_PPN_W-1:0] c3_s2_root,
    input wire [  `SK_DEPTH_W-1:0] c3_s2_depth,
    input wire [    `SK_PPN_W-1:0] c3_pt_ptr,
    input wire                     t3_hit,
    input wire [    `SK_PPN_W-1:0] t3_ppn,
    input wire [   `SK_SIZE_W-1:0] t3_size,
    input wire                     t3_r,
    input wire                     t3_w,
    input wire                     t5_hit,
    input wire [    `SK_PPN_W-1:0] t5_ppn,
    input wire [   `SK_SIZE_W-1:0] t5_size,
    input wire                     t5_r,
    input wire                     t5_w,

    output wire                      r3_valid,
    output wire                      r3_write,
    output wire [    `SK_SLOT_W-1:0] r3_slot,
    output wire [     `SK_TAG_W-1:0] r3_tag,
    output wire [    `SK_KIND_W-1:0] r3_kind,
    output wire [      `SK_PA_W-1:0] r3_addr,
    output wire                      r3_abort,
    output wire [     `SK_PPN_W-1:0] r3_ppn,
    output wire [    `SK_SIZE_W-1:0] r3_size,
    output wire                      r3_read_ok,
    output wire                      r3_write_ok,
    output wire                      r3_ev_valid,
    output wire [`SK_EVT_TYPE_W-1:0] r3_ev_type,
    output wire [  `SK_REASON_W-1:0] r3_ev_reason,

    output wire                      r5_valid,
    output wire                      r5_write,
    output wire [    `SK_SLOT_W-1:0] r5_slot,
    output wire [     `SK_TAG_W-1:0] r5_tag,
    output wire [    `SK_KIND_W-1:0] r5_kind,
    output wire [      `SK_PA_W-1:0] r5_addr,
    output wire                      r5_abort,
    output wire [     `SK_PPN_W-1:0] r5_ppn,
    output wire [    `SK_SIZE_W-1:0] r5_size,
    output wire                      r5_read_ok,
    output wire                      r5_write_ok,
    output wire                      r5_ev_valid,
    output wire [`SK_EVT_TYPE_W-1:0] r5_ev_type,
    output wire [  `SK_REASON_W-1:0] r5_ev_reason,

    output wire                  dev_valid,
    output wire [`SK_SLOT_W-1:0] dev_slot,
    output wire                  dev_r,
    output wire                  dev_w,

    output wire                  cm_valid,
    output wire [`SK_SLOT_W-1:0] cm_slot,
    output wire [ `SK_RID_W-1:0] cm_rid,

    output wire                    wr_valid,
    output wire [  `SK_SLOT_W-1:0] wr_slot,
    output wire                    wr_rsv_valid,
    output wire [`SK_WALKER_W-1:0] wr_rsv_walker,
    output wire                    wr_rsv_release,
    output wire [   `SK_RID_W-1:0] wr_rid,
    output wire [   `SK_DOM_W-1:0] wr_domain,
    output wire [  `SK_MODE_W-1:0] wr_mode,
    output wire [ `SK_PASID_W-1:0] wr_pasid,
    output wire [   `SK_VPN_W-1:0] wr_vpn,
    output wire [   `SK_PPN_W-1:0] wr_s2_root,
    output wire [ `SK_DEPTH_W-1:0] wr_s2_depth,
    output wire [   `SK_PPN_W-1:0] wr_pt_ptr,
    output wire                    wr_stale,

    output wire                 avail_busy,
    output wire [`SK_CBUFS-1:0] pipe_buf_users,
    output wire                 cm_sent_last,
    output wire [`SK_RID_W-1:0] cm_rid_last
);

  localparam VA_PAGE_LO = `SK_PAGE_4K;

  // cycle 2
  reg p2_valid_reg;
  reg [`SK_SLOT_W-1:0] p2_slot_reg;
  reg p2_cbuf_valid_reg;
  reg [`SK_CBUF_W-1:0] p2_cbuf_reg;
  reg [`SK_RID_W-1:0] p2_rid_reg;
  reg p2_pasid_valid_reg;
  reg [`SK_PASID_W-1:0] p2_pasid_reg;
  reg [`SK_VA_W-1:0] p2_addr_reg;
  reg p2_write_reg;
  reg [`SK_KIND_W-1:0] p2_kind_reg;
  reg [`SK_TAG_W-1:0] p2_tag_reg;
  reg [`SK_LEN_W-1:0] p2_len_reg;
  reg p2_rsv_valid_reg;
  reg [`SK_WALKER_W-1:0] p2_rsv_walker_reg;
  reg p2_avail_reg;
  reg p2_stale_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p2_valid_reg      <= 1'b0;
      p2_cbuf_valid_reg <= 1'b0;
      p2_rsv_valid_reg  <= 1'b0;
      p2_avail_reg      <= 1'b0;
      p2_stale_reg      <= 1'b0;
    end else begin
      p2_valid_reg      <= p1_op == `SK_OP_LOOKUP;
      p2_cbuf_valid_reg <= p1_op == `SK_OP_LOOKUP && p1_cbuf_valid;
      p2_rsv_valid_reg  <= p1_op == `SK_OP_LOOKUP && p1_rsv_valid;
      p2_avail_reg      <= p1_op == `SK_OP_LOOKUP && p1_avail;
      p2_stale_reg      <= p1_stale || inv_window;
    end
  end

  always @(posedge clk) begin
    p2_slot_reg        <= p1_slot;
    p2_cbuf_reg        <= p1_cbuf;
    p2_rid_reg         <= p1_rid;
    p2_pasid_valid_reg <= p1_pasid_valid;
    p2_pasid_reg       <= p1_pasid;
    p2_addr_reg        <= p1_addr;
    p2_write_reg       <= p1_write;
    p2_kind_reg        <= p1_kind;
    p2_tag_reg         <= p1_tag;
    p2_len_reg         <= p1_len;
    p2_rsv_walker_reg  <= p1_rsv_walker;
  end

  // cycle 3, device entry registered from cycle 2
  reg p3_valid_reg;
  reg [`SK_SLOT_W-1:0] p3_slot_reg;
  reg p3_cbuf_valid_reg;
  reg [`SK_CBUF_W-1:0] p3_cbuf_reg;
  reg [`SK_RID_W-1:0] p3_rid_reg;
  reg p3_pasid_valid_reg;
  reg [`SK_PASID_W-1:0] p3_pasid_reg;
  reg [`SK_VA_W-1:0] p3_addr_reg;
  reg p3_write_reg;
  reg [`SK_KIND_W-1:0] p3_kind_reg;
  reg [`SK_TAG_W-1:0] p3_tag_reg;
  reg [`SK_LEN_W-1:0] p3_len_reg;
  reg p3_rsv_valid_reg;
  reg [`SK_WALKER_W-1:0] p3_rsv_walker_reg;
  reg p3_avail_reg;
  reg p3_stale_reg;
  reg p3_hit_reg;
  reg [`SK_ST_W-1:0] p3_status_reg;
  reg [`SK_REASON_W-1:0] p3_reason_reg;
  reg [`SK_DOM_W-1:0] p3_domain_reg;
  reg [`SK_MODE_W-1:0] p3_mode_reg;
  reg p3_r_reg;
  reg p3_w_reg;
  reg p3_ats_reg;
  reg [`SK_PT_SIZE_W-1:0] p3_pt_size_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p3_valid_reg      <= 1'b0;
      p3_cbuf_valid_reg <= 1'b0;
      p3_rsv_valid_reg  <= 1'b0;
      p3_avail_reg      <= 1'b0;
      p3_stale_reg      <= 1'b0;
    end else begin
      p3_valid_reg      <= p2_valid_reg;
      p3_cbuf_valid_reg <= p2_cbuf_valid_reg;
      p3_rsv_valid_reg  <= p2_rsv_valid_reg;
      p3_avail_reg      <= p2_avail_reg;
      p3_stale_reg      <= p2_stale_reg || inv_window || c2_stale;
    end
  end

  always @(posedge clk) begin
    p3_slot_reg        <= p2_slot_reg;
    p3_cbuf_reg        <= p2_cbuf_reg;
    p3_rid_reg         <= p2_rid_reg;
    p3_pasid_valid_reg <= p2_pasid_valid_reg;
    p3_pasid_reg       <= p2_pasid_reg;
    p3_addr_reg        <= p2_addr_reg;
    p3_write_reg       <= p2_write_reg;
    p3_kind_reg        <= p2_kind_reg;
    p3_tag_reg         <= p2_tag_reg;
    p3_len_reg         <= p2_len_reg;
    p3_rsv_walker_reg  <= p2_rsv_walker_reg;
    p3_hit_reg         <= c2_hit;
    p3_status_reg      <= c2_status;
    p3_reason_reg      <= c2_reason;
    p3_domain_reg      <= c2_domain;
    p3_mode_reg        <= c2_mode;
    p3_r_reg           <= c2_r;
    p3_w_reg           <= c2_w;
    p3_ats_reg         <= c2_ats;
    p3_pt_size_reg     <= c2_pt_size;
  end

  // request checks
  wire check_fail;
  wire [`SK_REASON_W-1:0] check_reason;

  sk_req_check u_check (
      .kind       (p3_kind_reg),
      .pasid_valid(p3_pasid_valid_reg),
      .pasid      (p3_pasid_reg),
      .offset     (p3_addr_reg[`SK_PAGE_4K-1:0]),
      .len        (p3_len_reg),
      .ats        (p3_ats_reg),
      .mode       (p3_mode_reg),
      .pt_size    (p3_pt_size_reg),
      .fail       (check_fail),
      .reason     (check_reason)
  );

  // outcome decided in cycle 3
  wire [`SK_PPN_W-1:0] p3_va_page = p3_addr_reg[`SK_PA_W-1:VA_PAGE_LO];
  wire p3_high_bits = |p3_addr_reg[`SK_VA_W-1:`SK_PA_W];
  reg c3_resolved;
  reg c3_idr;
  reg [`SK_ST_W-1:0] c3_status;
  reg [`SK_REASON_W-1:0] c3_reason;
  reg [`SK_PPN_W-1:0] c3_ppn;
  reg [`SK_SIZE_W-1:0] c3_size;
  reg c3_r;
  reg c3_w;

  always @(*) begin
    c3_resolved = 1'b1;
    c3_idr      = 1'b0;
    c3_status   = `SK_ST_OK;
    c3_reason   = p3_reason_reg;
    c3_ppn      = p3_va_page;
    c3_size     = `SK_PAGE_4K;
    c3_r        = 1'b1;
    c3_w        = 1'b1;
    if (p3_status_reg == `SK_ST_INVALID_DTE || p3_status_reg == `SK_ST_DT_HW_ERROR) begin
      c3_status = p3_status_reg;
    end else if (check_fail) begin
      c3_idr = 1'b1;
    end else if (p3_mode_reg > `SK_MODE_NESTED) begin
      c3_status = `SK_ST_INVALID_DTE;
      c3_reason = `SK_IDE_RESERVED;
    end else if (p3_mode_reg == `SK_MODE_BLOCKED) begin
      c3_status = `SK_ST_PAGE_FAULT;
      c3_reason = `SK_PF_BLOCKED;
    end else if (p3_kind_reg == `SK_KIND_TRANSLATED) begin
      c3_status = `SK_ST_OK;
    end else if (p3_mode_reg == `SK_MODE_PASS) begin
      if (p3_high_bits) begin
        c3_status = `SK_ST_PAGE_FAULT;
        c3_reason = `SK_PF_HIGH_BITS;
      end
    end else if (t3_hit) begin
      c3_ppn  = t3_ppn;
      c3_size = t3_size;
      c3_r    = t3_r;
      c3_w    = t3_w;
    end else begin
      c3_resolved = 1'b0;
    end
  end

  wire c3_abort;
  wire c3_read_ok;
  wire c3_write_ok;
  wire c3_ev_valid;
  wire [`SK_EVT_TYPE_W-1:0] c3_ev_type;
  wire [`SK_REASON_W-1:0] c3_ev_reason;
  // no status of cycle 3 asks for a walker again
  /* verilator lint_off UNUSEDSIGNAL */
  wire c3_rewait;
  /* verilator lint_on UNUSEDSIGNAL */

  sk_req_result u_result3 (
      .status   (c3_status),
      .reason   (c3_reason),
      .r        (c3_r),
      .w        (c3_w),
      .ats      (p3_kind_reg == `SK_KIND_ATS),
      .write    (p3_write_reg),
      .dev_r    (p3_r_reg),
      .dev_w    (p3_w_reg),
      .rewait   (c3_rewait),
      .abort    (c3_abort),
      .read_ok  (c3_read_ok),
      .write_ok (c3_write_ok),
      .ev_valid (c3_ev_valid),
      .ev_type  (c3_ev_type),
      .ev_reason(c3_ev_reason)
  );

  // translation off aborts everything without an event
  wire te_off = !cfg_te;
  assign r3_valid = p3_valid_reg && (te_off || (p3_hit_reg && c3_resolved));
  assign r3_write = p3_valid_reg;
  assign r3_slot = p3_slot_reg;
  assign r3_tag = p3_tag_reg;
  assign r3_kind = p3_kind_reg;
  assign r3_addr = p3_addr_reg[`SK_PA_W-1:0];
  assign r3_abort = te_off || c3_idr || c3_abort;
  assign r3_ppn = c3_ppn;
  assign r3_size = c3_size;
  assign r3_read_ok = !te_off && !c3_idr && c3_read_ok;
  assign r3_write_ok = !te_off && !c3_idr && c3_write_ok;
  assign r3_ev_valid = !te_off && (c3_idr || c3_ev_valid);
  assign r3_ev_type = c3_idr ? `SK_EVT_INVALID_DEVICE_REQUEST : c3_ev_type;
  assign r3_ev_reason = c3_idr ? check_reason : c3_ev_reason;

  // cycle 4
  reg p4_valid_reg;
  reg p4_done_reg;
  reg [`SK_SLOT_W-1:0] p4_slot_reg;
  reg p4_cbuf_valid_reg;
  reg [`SK_CBUF_W-1:0] p4_cbuf_reg;
  reg [`SK_RID_W-1:0] p4_rid_reg;
  reg [`SK_PASID_W-1:0] p4_pasid_reg;
  reg [`SK_VA_W-1:0] p4_addr_reg;
  reg p4_write_reg;
  reg [`SK_KIND_W-1:0] p4_kind_reg;
  reg [`SK_TAG_W-1:0] p4_tag_reg;
  reg p4_rsv_valid_reg;
  reg [`SK_WALKER_W-1:0] p4_rsv_walker_reg;
  reg p4_avail_reg;
  reg p4_stale_reg;
  reg p4_hit_reg;
  reg [`SK_DOM_W-1:0] p4_domain_reg;
  reg [`SK_MODE_W-1:0] p4_mode_reg;
  reg p4_r_reg;
  reg p4_w_reg;
  reg [`SK_PPN_W-1:0] p4_s2_root_reg;
  reg [`SK_DEPTH_W-1:0] p4_s2_depth_reg;
  reg [`SK_PPN_W-1:0] p4_pt_ptr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p4_valid_reg      <= 1'b0;
      p4_done_reg       <= 1'b0;
      p4_cbuf_valid_reg <= 1'b0;
      p4_rsv_valid_reg  <= 1'b0;
      p4_avail_reg      <= 1'b0;
      p4_stale_reg      <= 1'b0;
    end else begin
      p4_valid_reg      <= p3_valid_reg;
      p4_done_reg       <= r3_valid;
      p4_cbuf_valid_reg <= p3_cbuf_valid_reg;
      p4_rsv_valid_reg  <= p3_rsv_valid_reg;
      p4_avail_reg      <= p3_avail_reg;
      p4_stale_reg      <= p3_stale_reg || inv_window;
    end
  end

  always @(posedge clk) begin
    p4_slot_reg       <= p3_slot_reg;
    p4_cbuf_reg       <= p3_cbuf_reg;
    p4_rid_reg        <= p3_rid_reg;
    p4_pasid_reg      <= p3_pasid_valid_reg ? p3_pasid_reg : {`SK_PASID_W{1'b0}};
    p4_addr_reg       <= p3_addr_reg;
    p4_write_reg      <= p3_write_reg;
    p4_kind_reg       <= p3_kind_reg;
    p4_tag_reg        <= p3_tag_reg;
    p4_rsv_walker_reg <= p3_rsv_walker_reg;
    p4_hit_reg        <= p3_hit_reg;
    p4_domain_reg     <= p3_domain_reg;
    p4_mode_reg       <= p3_mode_reg;
    p4_r_reg          <= p3_r_reg;
    p4_w_reg          <= p3_w_reg;
    p4_s2_root_reg    <= c3_s2_root;
    p4_s2_depth_reg   <= c3_s2_depth;
    p4_pt_ptr_reg     <= c3_pt_ptr;
  end

  // cycle 5
  reg p5_valid_reg;
  reg p5_done_reg;
  reg [`SK_SLOT_W-1:0] p5_slot_reg;
  reg [`SK_RID_W-1:0] p5_rid_reg;
  reg [`SK_PASID_W-1:0] p5_pasid_reg;
  reg [`SK_VA_W-1:0] p5_addr_reg;
  reg p5_write_reg;
  reg [`SK_KIND_W-1:0] p5_kind_reg;
  reg [`SK_TAG_W-1:0] p5_tag_reg;
  reg p5_rsv_valid_reg;
  reg [`SK_WALKER_W-1:0] p5_rsv_walker_reg;
  reg p5_avail_reg;
  reg p5_stale_reg;
  reg p5_hit_reg;
  reg [`SK_DOM_W-1:0] p5_domain_reg;
  reg [`SK_MODE_W-1:0] p5_mode_reg;
  reg p5_r_reg;
  reg p5_w_reg;
  reg [`SK_PPN_W-1:0] p5_s2_root_reg;
  reg [`SK_DEPTH_W-1:0] p5_s2_depth_reg;
  reg [`SK_PPN_W-1:0] p5_pt_ptr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p5_valid_reg     <= 1'b0;
      p5_done_reg      <= 1'b0;
      p5_rsv_valid_reg <= 1'b0;
      p5_avail_reg     <= 1'b0;
      p5_stale_reg     <= 1'b0;
    end else begin
      p5_valid_reg     <= p4_valid_reg;
      p5_done_reg      <= p4_done_reg;
      p5_rsv_valid_reg <= p4_rsv_valid_reg;
      p5_avail_reg     <= p4_avail_reg;
      p5_stale_reg     <= p4_stale_reg || inv_window;
    end
  end

  always @(posedge clk) begin
    p5_slot_reg       <= p4_slot_reg;
    p5_rid_reg        <= p4_rid_reg;
    p5_pasid_reg      <= p4_pasid_reg;
    p5_addr_reg       <= p4_addr_reg;
    p5_write_reg      <= p4_write_reg;
    p5_kind_reg       <= p4_kind_reg;
    p5_tag_reg        <= p4_tag_reg;
    p5_rsv_walker_reg <= p4_rsv_walker_reg;
    p5_hit_reg        <= p4_hit_reg;
    p5_domain_reg     <= p4_domain_reg;
    p5_mode_reg       <= p4_mode_reg;
    p5_r_reg          <= p4_r_reg;
    p5_w_reg          <= p4_w_reg;
    p5_s2_root_reg    <= p4_s2_root_reg;
    p5_s2_depth_reg   <= p4_s2_depth_reg;
    p5_pt_ptr_reg     <= p4_pt_ptr_reg;
  end

  wire p5_live = p5_valid_reg && !p5_done_reg;
  // an iotlb hit never asks for a walker again
  /* verilator lint_off UNUSEDSIGNAL */
  wire c5_rewait;
  /* verilator lint_on UNUSEDSIGNAL */

  sk_req_result u_result5 (
      .status   (`SK_ST_OK),
      .reason   (`SK_PF_ACCESS),
      .r        (t5_r),
      .w        (t5_w),
      .ats      (p5_kind_reg == `SK_KIND_ATS),
      .write    (p5_write_reg),
      .dev_r    (p5_r_reg),
      .dev_w    (p5_w_reg),
      .rewait   (c5_rewait),
      .abort    (r5_abort),
      .read_ok  (r5_read_ok),
      .write_ok (r5_write_ok),
      .ev_valid (r5_ev_valid),
      .ev_type  (r5_ev_type),
      .ev_reason(r5_ev_reason)
  );

  assign r5_valid = p5_live && p5_hit_reg && t5_hit;
  assign r5_write = p5_live && p5_hit_reg;
  assign r5_slot = p5_slot_reg;
  assign r5_tag = p5_tag_reg;
  assign r5_kind = p5_kind_reg;
  assign r5_addr = p5_addr_reg[`SK_PA_W-1:0];
  assign r5_ppn = t5_ppn;
  assign r5_size = t5_size;

  assign dev_valid = p5_live && p5_hit_reg;
  assign dev_slot = p5_slot_reg;
  assign dev_r = p5_r_reg;
  assign dev_w = p5_w_reg;

  assign cm_valid = p5_live && !p5_hit_reg;
  assign cm_slot = p5_slot_reg;
  assign cm_rid = p5_rid_reg;

  assign wr_valid = p5_live && p5_hit_reg && !t5_hit;
  assign wr_slot = p5_slot_reg;
  assign wr_rid = p5_rid_reg;
  assign wr_domain = p5_domain_reg;
  assign wr_mode = p5_mode_reg;
  assign wr_pasid = p5_pasid_reg;
  assign wr_vpn = p5_addr_reg[`SK_VA_W-1:VA_PAGE_LO];
  assign wr_s2_root = p5_s2_root_reg;
  assign wr_s2_depth = p5_s2_depth_reg;
  assign wr_pt_ptr = p5_pt_ptr_reg;
  assign wr_stale = p5_stale_reg || inv_window;

  // a replay that holds a reservation and needs no walk hands the walker back
  wire rsv_here = p5_valid_reg && p5_rsv_valid_reg;

  assign wr_rsv_valid   = wr_valid && p5_rsv_valid_reg;
  assign wr_rsv_release = rsv_here && !wr_valid;
  assign wr_rsv_walker  = p5_rsv_walker_reg;

  // cycle 6, the acknowledgement cycle
  reg p6_cm_reg;
  reg p6_avail_reg;
  reg [`SK_RID_W-1:0] p6_rid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p6_cm_reg    <= 1'b0;
      p6_avail_reg <= 1'b0;
    end else begin
      p6_cm_reg    <= cm_valid;
      p6_avail_reg <= p5_valid_reg && p5_avail_reg;
    end
  end

  always @(posedge clk) begin
    p6_rid_reg <= p5_rid_reg;
  end

  assign avail_busy = (p1_op == `SK_OP_LOOKUP && p1_avail) || p2_avail_reg || p3_avail_reg ||
      p4_avail_reg || p5_avail_reg || p6_avail_reg;

  genvar b;
  generate
    for (b = 0; b < `SK_CBUFS; b = b + 1) begin : g_buf
      assign pipe_buf_users[b] =
          (p1_op == `SK_OP_LOOKUP && p1_cbuf_valid && p1_cbuf == b) ||
          (p2_cbuf_valid_reg && p2_cbuf_reg == b) ||
          (p3_cbuf_valid_reg && p3_cbuf_reg == b) ||
          (p4_cbuf_valid_reg && p4_cbuf_reg == b);
    end
  endgenerate

  assign cm_sent_last = p6_cm_reg;
  assign cm_rid_last  = p6_rid_reg;

endmodule
