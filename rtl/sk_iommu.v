`include "sk_defs.vh"

module sk_iommu (
    input wire clk,
    input wire rst_n,

    input  wire                   s_req_valid,
    output wire                   s_req_ready,
    input  wire [  `SK_TAG_W-1:0] s_req_tag,
    input  wire [  `SK_RID_W-1:0] s_req_rid,
    input  wire                   s_req_pasid_valid,
    input  wire [`SK_PASID_W-1:0] s_req_pasid,
    input  wire [   `SK_VA_W-1:0] s_req_addr,
    input  wire [  `SK_LEN_W-1:0] s_req_len,
    input  wire                   s_req_write,
    input  wire [ `SK_KIND_W-1:0] s_req_kind,

    output wire                  m_rsp_valid,
    input  wire                  m_rsp_ready,
    output wire [ `SK_TAG_W-1:0] m_rsp_tag,
    output wire                  m_rsp_status,
    output wire [  `SK_PA_W-1:0] m_rsp_addr,
    output wire [`SK_SIZE_W-1:0] m_rsp_size,
    output wire                  m_rsp_read_ok,
    output wire                  m_rsp_write_ok,

    input  wire                 s_rel_valid,
    output wire                 s_rel_ready,
    input  wire [`SK_TAG_W-1:0] s_rel_tag,

    output wire                   m_atsi_valid,
    input  wire                   m_atsi_ready,
    output wire [  `SK_RID_W-1:0] m_atsi_rid,
    output wire                   m_atsi_pasid_valid,
    output wire [`SK_PASID_W-1:0] m_atsi_pasid,
    output wire [   `SK_VA_W-1:0] m_atsi_addr,
    output wire [ `SK_SIZE_W-1:0] m_atsi_size,
    output wire [ `SK_ITAG_W-1:0] m_atsi_itag,

    input  wire                  s_atsc_valid,
    output wire                  s_atsc_ready,
    input  wire [ `SK_RID_W-1:0] s_atsc_rid,
    input  wire [`SK_ITAG_W-1:0] s_atsc_itag,

    output wire [  `SK_AXI_ID_W-1:0] m_axi_awid,
    output wire [`SK_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [               7:0] m_axi_awlen,
    output wire [               2:0] m_axi_awsize,
    output wire [               1:0] m_axi_awburst,
    output wire                      m_axi_awvalid,
    input  wire                      m_axi_awready,
    output wire [`SK_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`SK_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire                      m_axi_wlast,
    output wire                      m_axi_wvalid,
    input  wire                      m_axi_wready,
    input  wire [  `SK_AXI_ID_W-1:0] m_axi_bid,
    input  wire [               1:0] m_axi_bresp,
    input  wire                      m_axi_bvalid,
    output wire                      m_axi_bready,
    output wire [  `SK_AXI_ID_W-1:0] m_axi_arid,
    output wire [`SK_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [               7:0] m_axi_arlen,
    output wire [               2:0] m_axi_arsize,
    output wire [               1:0] m_axi_arburst,
    output wire                      m_axi_arvalid,
    input  wire                      m_axi_arready,
    input  wire [  `SK_AXI_ID_W-1:0] m_axi_rid,
    input  wire [`SK_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [               1:0] m_axi_rresp,
    input  wire                      m_axi_rlast,
    input  wire                      m_axi_rvalid,
    output wire                      m_axi_rready,

    input  wire                      s_apb_psel,
    input  wire                      s_apb_penable,
    input  wire                      s_apb_pwrite,
    input  wire [`SK_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [`SK_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [               3:0] s_apb_pstrb,
    input  wire [               2:0] s_apb_pprot,
    output wire                      s_apb_pready,
    output wire [`SK_APB_DATA_W-1:0] s_apb_prdata,
    output wire                      s_apb_pslverr,

    output wire irq
);

  // port handshakes are held low in every cycle in which rst_n is low, so
  // that no transfer meets the edge that resets the logic behind the port
  wire s_req_ready_unit;
  wire m_rsp_valid_unit;
  wire s_rel_ready_unit;
  wire m_atsi_valid_unit;
  wire s_atsc_ready_unit;
  wire m_axi_awvalid_unit;
  wire m_axi_wvalid_unit;
  wire m_axi_bready_unit;
  wire m_axi_arvalid_unit;
  wire m_axi_rready_unit;
  wire s_apb_pready_unit;
  wire irq_unit;

  assign s_req_ready = s_req_ready_unit & rst_n;
  assign m_rsp_valid = m_rsp_valid_unit & rst_n;
  assign s_rel_ready = s_rel_ready_unit & rst_n;
  assign m_atsi_valid = m_atsi_valid_unit & rst_n;
  assign s_atsc_ready = s_atsc_ready_unit & rst_n;
  assign m_axi_awvalid = m_axi_awvalid_unit & rst_n;
  assign m_axi_wvalid = m_axi_wvalid_unit & rst_n;
  assign m_axi_bready = m_axi_bready_unit & rst_n;
  assign m_axi_arvalid = m_axi_arvalid_unit & rst_n;
  assign m_axi_rready = m_axi_rready_unit & rst_n;
  assign s_apb_pready = s_apb_pready_unit & rst_n;
  assign irq = irq_unit & rst_n;

  // lookup pipeline, cycle 1
  wire [      `SK_OP_W-1:0] p1_op;
  wire [    `SK_SLOT_W-1:0] p1_slot;
  wire                      p1_cbuf_valid;
  wire [    `SK_CBUF_W-1:0] p1_cbuf;
  wire [     `SK_RID_W-1:0] p1_rid;
  wire                      p1_pasid_valid;
  wire [   `SK_PASID_W-1:0] p1_pasid;
  wire [      `SK_VA_W-1:0] p1_addr;

  // maintenance requests to the entry arbiter
  wire                      mnt_valid;
  wire                      mnt_scan;

  // device context, cycles 2 and 3
  wire                      c2_hit;
  wire                      c2_stale;
  wire [      `SK_ST_W-1:0] c2_status;
  wire [  `SK_REASON_W-1:0] c2_reason;
  wire [     `SK_DOM_W-1:0] c2_domain;
  wire [    `SK_MODE_W-1:0] c2_mode;
  wire                      c2_r;
  wire                      c2_w;
  wire                      c2_ats;
  wire [ `SK_PT_SIZE_W-1:0] c2_pt_size;
  wire [     `SK_PPN_W-1:0] c3_s2_root;
  wire [   `SK_DEPTH_W-1:0] c3_s2_depth;
  wire [     `SK_PPN_W-1:0] c3_pt_ptr;

  // tlb results, cycles 3 and 5
  wire                      t3_hit;
  wire [     `SK_PPN_W-1:0] t3_ppn;
  wire [    `SK_SIZE_W-1:0] t3_size;
  wire                      t3_r;
  wire                      t3_w;
  wire                      t5_hit;
  wire [     `SK_PPN_W-1:0] t5_ppn;
  wire [    `SK_SIZE_W-1:0] t5_size;
  wire                      t5_r;
  wire                      t5_w;

  // context fetch requests
  wire                      cm_valid;
  wire [    `SK_SLOT_W-1:0] cm_slot;
  wire [     `SK_RID_W-1:0] cm_rid;
  wire                      cm_ack_valid;
  wire [    `SK_SLOT_W-1:0] cm_ack_slot;
  wire                      cm_ack_accept;
  wire [    `SK_CBUF_W-1:0] cm_ack_buf;
  wire                      cm_ack_done;
  wire                      cd_valid;
  wire [    `SK_CBUF_W-1:0] cd_buf;
  wire                      crel_valid;
  wire [    `SK_CBUF_W-1:0] crel_buf;
  wire                      cbuf_avail;

  // walk requests and results
  wire                      wr_valid;
  wire [    `SK_SLOT_W-1:0] wr_slot;
  wire                      wr_rsv_valid;
  wire [  `SK_WALKER_W-1:0] wr_rsv_walker;
  wire                      wr_rsv_release;
  wire [     `SK_RID_W-1:0] wr_rid;
  wire [     `SK_DOM_W-1:0] wr_domain;
  wire [    `SK_MODE_W-1:0] wr_mode;
  wire [   `SK_PASID_W-1:0] wr_pasid;
  wire [     `SK_VPN_W-1:0] wr_vpn;
  wire [     `SK_PPN_W-1:0] wr_s2_root;
  wire [   `SK_DEPTH_W-1:0] wr_s2_depth;
  wire [     `SK_PPN_W-1:0] wr_pt_ptr;
  wire                      wr_stale;

  wire                      wa_valid;
  wire [    `SK_SLOT_W-1:0] wa_slot;
  wire [    `SK_WACK_W-1:0] wa_kind;
  wire [  `SK_WALKER_W-1:0] wa_walker;
  wire [      `SK_ST_W-1:0] wa_status;
  wire [  `SK_REASON_W-1:0] wa_reason;
  wire [     `SK_PPN_W-1:0] wa_ppn;
  wire [    `SK_SIZE_W-1:0] wa_size;
  wire                      wa_r;
  wire                      wa_w;

  wire                      ww_any;
  wire                      wr_start_ok;
  wire                      wr_start_ok_extra;
  wire [   `SK_WALKERS-1:0] walker_held;
  wire                      wf_valid;
  wire [  `SK_WALKER_W-1:0] wf_walker;

  wire                      dl_valid;
  wire [  `SK_WALKER_W-1:0] dl_walker;
  wire [      `SK_ST_W-1:0] dl_status;
  wire [  `SK_REASON_W-1:0] dl_reason;
  wire [     `SK_PPN_W-1:0] dl_ppn;
  wire [    `SK_SIZE_W-1:0] dl_size;
  wire                      dl_r;
  wire                      dl_w;
  wire                      dl_rewait_others;
  wire [     `SK_RID_W-1:0] dl_rid;

  // tlb fills from the walkers
  wire                      fl_valid;
  wire                      fl_ready;
  wire [  `SK_WALKER_W-1:0] fl_walker;
  wire [     `SK_DOM_W-1:0] fl_domain;
  wire [   `SK_PASID_W-1:0] fl_pasid;
  wire                      fl_s1;
  wire                      fl_s2;
  wire [     `SK_VPN_W-1:0] fl_vpn;
  wire [    `SK_SIZE_W-1:0] fl_size;
  wire [     `SK_PPN_W-1:0] fl_ppn;
  wire                      fl_r;
  wire                      fl_w;
  wire                      fp_valid;
  wire [  `SK_WALKER_W-1:0] fp_walker;

  // pasid contexts
  wire                      pc_req_valid;
  wire                      pc_req_ready;
  wire [  `SK_WALKER_W-1:0] pc_req_walker;
  wire [     `SK_RID_W-1:0] pc_req_rid;
  wire [     `SK_DOM_W-1:0] pc_req_domain;
  wire [   `SK_PASID_W-1:0] pc_req_pasid;
  wire [     `SK_PPN_W-1:0] pc_req_pt_ptr;
  wire                      pc_rsp_valid;
  wire [  `SK_WALKER_W-1:0] pc_rsp_walker;
  wire [      `SK_ST_W-1:0] pc_rsp_status;
  wire [  `SK_REASON_W-1:0] pc_rsp_reason;
  wire [     `SK_PPN_W-1:0] pc_rsp_root;
  wire [   `SK_DEPTH_W-1:0] pc_rsp_depth;
  wire                      pc_rsp_root_spa_valid;
  wire [     `SK_PPN_W-1:0] pc_rsp_root_spa;
  wire                      pc_upd_valid;
  wire [     `SK_RID_W-1:0] pc_upd_rid;
  wire [   `SK_PASID_W-1:0] pc_upd_pasid;
  wire [     `SK_PPN_W-1:0] pc_upd_root_spa;

  // invalidations and fences
  wire                      inv_valid;
  wire [     `SK_INV_W-1:0] inv_type;
  wire [     `SK_RID_W-1:0] inv_rid;
  wire [     `SK_DOM_W-1:0] inv_domain;
  wire [   `SK_PASID_W-1:0] inv_pasid;
  wire                      inv_all_pasid;
  wire                      inv_stage2;
  wire                      inv_all_addr;
  wire [     `SK_VPN_W-1:0] inv_vpn;
  wire [    `SK_SIZE_W-1:0] inv_size;
  wire                      inv_done_ctx;
  wire                      inv_done_tlb;
  wire                      inv_done_ptw;

  wire                      fn_valid;
  wire                      fn_ready;
  wire                      fn_dma;
  wire                      fn_done;

  // events
  wire                      ev0_valid;
  wire [`SK_EVT_TYPE_W-1:0] ev0_type;
  wire [  `SK_REASON_W-1:0] ev0_reason;
  wire [     `SK_RID_W-1:0] ev0_rid;
  wire                      ev0_pasid_valid;
  wire [   `SK_PASID_W-1:0] ev0_pasid;
  wire                      ev0_write;
  wire [      `SK_VA_W-1:0] ev0_addr;
  wire                      ev1_valid;
  wire [`SK_EVT_TYPE_W-1:0] ev1_type;
  wire [  `SK_REASON_W-1:0] ev1_reason;
  wire [     `SK_RID_W-1:0] ev1_rid;
  wire                      ev1_pasid_valid;
  wire [   `SK_PASID_W-1:0] ev1_pasid;
  wire                      ev1_write;
  wire [      `SK_VA_W-1:0] ev1_addr;
  wire                      cw_irq;
  wire                      halt_irq;

  // memory port sources
  wire                      ptw_ar_valid;
  wire                      ptw_ar_ready;
  wire [  `SK_AXI_ID_W-1:0] ptw_ar_id;
  wire [`SK_AXI_ADDR_W-1:0] ptw_ar_addr;
  wire [               1:0] ptw_ar_len;
  wire                      ctx_ar_valid;
  wire                      ctx_ar_ready;
  wire [  `SK_AXI_ID_W-1:0] ctx_ar_id;
  wire [`SK_AXI_ADDR_W-1:0] ctx_ar_addr;
  wire [               1:0] ctx_ar_len;
  wire                      cmd_ar_valid;
  wire                      cmd_ar_ready;
  wire [  `SK_AXI_ID_W-1:0] cmd_ar_id;
  wire [`SK_AXI_ADDR_W-1:0] cmd_ar_addr;
  wire [               1:0] cmd_ar_len;
  wire                      cmd_aw_valid;
  wire                      cmd_aw_ready;
  wire [  `SK_AXI_ID_W-1:0] cmd_aw_id;
  wire [`SK_AXI_ADDR_W-1:0] cmd_aw_addr;
  wire [`SK_AXI_DATA_W-1:0] cmd_aw_data;
  wire [`SK_AXI_STRB_W-1:0] cmd_aw_strb;
  wire                      evt_aw_valid;
  wire                      evt_aw_ready;
  wire [  `SK_AXI_ID_W-1:0] evt_aw_id;
  wire [`SK_AXI_ADDR_W-1:0] evt_aw_addr;
  wire [`SK_AXI_DATA_W-1:0] evt_aw_data;
  wire [`SK_AXI_STRB_W-1:0] evt_aw_strb;

  wire                      mr_valid;
  wire [  `SK_AXI_ID_W-1:0] mr_id;
  wire [`SK_AXI_DATA_W-1:0] mr_data;
  wire [               1:0] mr_resp;
  wire                      mr_last;
  wire                      mb_valid;
  wire [  `SK_AXI_ID_W-1:0] mb_id;
  wire [               1:0] mb_resp;

  // configuration and status
  wire                      cfg_te;
  wire [     `SK_PPN_W-1:0] cfg_dt_base;
  wire [       `SK_RID_W:0] cfg_dt_size;
  wire [  `SK_REASON_W-1:0] cfg_contain_thresh;
  wire                      st_contain_valid;
  wire [     `SK_RID_W-1:0] st_contain_rid;
  wire                      cfg_cmd_en;
  wire [     `SK_PPN_W-1:0] cfg_cmd_base;
  wire [`SK_RING_LOG_W-1:0] cfg_cmd_log;
  wire [`SK_RING_OFF_W-1:0] cfg_cmd_tail;
  wire                      cfg_cmd_head_wr;
  wire [`SK_RING_OFF_W-1:0] cfg_cmd_head;
  wire                      cfg_halt_clr;
  wire [              31:0] cfg_ats_timeout;
  wire [`SK_RING_OFF_W-1:0] st_cmd_head;
  wire                      st_cmd_halted;
  wire                      st_cmd_busy;
  wire [              31:0] st_cw_count;
  wire                      cfg_evt_en;
  wire [     `SK_PPN_W-1:0] cfg_evt_base;
  wire [`SK_RING_LOG_W-1:0] cfg_evt_log;
  wire [`SK_RING_OFF_W-1:0] cfg_evt_head;
  wire                      cfg_evt_tail_wr;
  wire [`SK_RING_OFF_W-1:0] cfg_evt_tail;
  wire                      cfg_msi_en;
  wire [      `SK_PA_W-1:0] cfg_msi_addr;
  wire [              31:0] cfg_msi_data;
  wire [     `SK_IRQ_W-1:0] cfg_irq_en;
  wire [     `SK_IRQ_W-1:0] cfg_irq_clr;
  wire                      cfg_ovf_clr;
  wire                      cfg_err_clr;
  wire                      cfg_drop_clr;
  wire [`SK_RING_OFF_W-1:0] st_evt_tail;
  wire [     `SK_IRQ_W-1:0] st_irq_status;
  wire                      st_evt_overflow;
  wire                      st_evt_error;
  wire [              31:0] st_drop_count;

  sk_req u_req (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_req_valid      (s_req_valid),
      .s_req_ready      (s_req_ready_unit),
      .s_req_tag        (s_req_tag),
      .s_req_rid        (s_req_rid),
      .s_req_pasid_valid(s_req_pasid_valid),
      .s_req_pasid      (s_req_pasid),
      .s_req_addr       (s_req_addr),
      .s_req_len        (s_req_len),
      .s_req_write      (s_req_write),
      .s_req_kind       (s_req_kind),
      .m_rsp_valid      (m_rsp_valid_unit),
      .m_rsp_ready      (m_rsp_ready),
      .m_rsp_tag        (m_rsp_tag),
      .m_rsp_status     (m_rsp_status),
      .m_rsp_addr       (m_rsp_addr),
      .m_rsp_size       (m_rsp_size),
      .m_rsp_read_ok    (m_rsp_read_ok),
      .m_rsp_write_ok   (m_rsp_write_ok),
      .s_rel_valid      (s_rel_valid),
      .s_rel_ready      (s_rel_ready_unit),
      .s_rel_tag        (s_rel_tag),
      .p1_op            (p1_op),
      .p1_slot          (p1_slot),
      .p1_cbuf_valid    (p1_cbuf_valid),
      .p1_cbuf          (p1_cbuf),
      .p1_rid           (p1_rid),
      .p1_pasid_valid   (p1_pasid_valid),
      .p1_pasid         (p1_pasid),
      .p1_addr          (p1_addr),
      .mnt_valid        (mnt_valid),
      .mnt_scan         (mnt_scan),
      .c2_hit           (c2_hit),
      .c2_stale         (c2_stale),
      .c2_status        (c2_status),
      .c2_reason        (c2_reason),
      .c2_domain        (c2_domain),
      .c2_mode          (c2_mode),
      .c2_r             (c2_r),
      .c2_w             (c2_w),
      .c2_ats           (c2_ats),
      .c2_pt_size       (c2_pt_size),
      .c3_s2_root       (c3_s2_root),
      .c3_s2_depth      (c3_s2_depth),
      .c3_pt_ptr        (c3_pt_ptr),
      .t3_hit           (t3_hit),
      .t3_ppn           (t3_ppn),
      .t3_size          (t3_size),
      .t3_r             (t3_r),
      .t3_w             (t3_w),
      .t5_hit           (t5_hit),
      .t5_ppn           (t5_ppn),
      .t5_size          (t5_size),
      .t5_r             (t5_r),
      .t5_w             (t5_w),
      .cm_valid         (cm_valid),
      .cm_slot          (cm_slot),
      .cm_rid           (cm_rid),
      .cm_ack_valid     (cm_ack_valid),
      .cm_ack_slot      (cm_ack_slot),
      .cm_ack_accept    (cm_ack_accept),
      .cm_ack_buf       (cm_ack_buf),
      .cm_ack_done      (cm_ack_done),
      .cd_valid         (cd_valid),
      .cd_buf           (cd_buf),
      .crel_valid       (crel_valid),
      .crel_buf         (crel_buf),
      .cbuf_avail       (cbuf_avail),
      .wr_valid         (wr_valid),
      .wr_slot          (wr_slot),
      .wr_rsv_valid     (wr_rsv_valid),
      .wr_rsv_walker    (wr_rsv_walker),
      .wr_rsv_release   (wr_rsv_release),
      .wr_rid           (wr_rid),
      .wr_domain        (wr_domain),
      .wr_mode          (wr_mode),
      .wr_pasid         (wr_pasid),
      .wr_vpn           (wr_vpn),
      .wr_s2_root       (wr_s2_root),
      .wr_s2_depth      (wr_s2_depth),
      .wr_pt_ptr        (wr_pt_ptr),
      .wr_stale         (wr_stale),
      .wr_start_ok      (wr_start_ok),
      .wr_start_ok_extra(wr_start_ok_extra),
      .wa_valid         (wa_valid),
      .wa_slot          (wa_slot),
      .wa_kind          (wa_kind),
      .wa_walker        (wa_walker),
      .wa_status        (wa_status),
      .wa_reason        (wa_reason),
      .wa_ppn           (wa_ppn),
      .wa_size          (wa_size),
      .wa_r             (wa_r),
      .wa_w             (wa_w),
      .ww_any           (ww_any),
      .walker_held      (walker_held),
      .wf_valid         (wf_valid),
      .wf_walker        (wf_walker),
      .dl_valid         (dl_valid),
      .dl_walker        (dl_walker),
      .dl_status        (dl_status),
      .dl_reason        (dl_reason),
      .dl_ppn           (dl_ppn),
      .dl_size          (dl_size),
      .dl_r             (dl_r),
      .dl_w             (dl_w),
      .dl_rewait_others (dl_rewait_others),
      .dl_rid           (dl_rid),
      .inv_window       (inv_valid),
      .fn_valid         (fn_valid),
      .fn_ready         (fn_ready),
      .fn_dma           (fn_dma),
      .fn_done          (fn_done),
      .ev_valid         (ev0_valid),
      .ev_type          (ev0_type),
      .ev_reason        (ev0_reason),
      .ev_rid           (ev0_rid),
      .ev_pasid_valid   (ev0_pasid_valid),
      .ev_pasid         (ev0_pasid),
      .ev_write         (ev0_write),
      .ev_addr          (ev0_addr),
      .cfg_te           (cfg_te)
  );

  sk_ctx u_ctx (
      .clk                  (clk),
      .rst_n                (rst_n),
      .p1_op                (p1_op),
      .p1_slot              (p1_slot),
      .p1_cbuf_valid        (p1_cbuf_valid),
      .p1_cbuf              (p1_cbuf),
      .p1_rid               (p1_rid),
      .c2_hit               (c2_hit),
      .c2_stale             (c2_stale),
      .c2_status            (c2_status),
      .c2_reason            (c2_reason),
      .c2_domain            (c2_domain),
      .c2_mode              (c2_mode),
      .c2_r                 (c2_r),
      .c2_w                 (c2_w),
      .c2_ats               (c2_ats),
      .c2_pt_size           (c2_pt_size),
      .c3_s2_root           (c3_s2_root),
      .c3_s2_depth          (c3_s2_depth),
      .c3_pt_ptr            (c3_pt_ptr),
      .cm_valid             (cm_valid),
      .cm_slot              (cm_slot),
      .cm_rid               (cm_rid),
      .cm_ack_valid         (cm_ack_valid),
      .cm_ack_slot          (cm_ack_slot),
      .cm_ack_accept        (cm_ack_accept),
      .cm_ack_buf           (cm_ack_buf),
      .cm_ack_done          (cm_ack_done),
      .cd_valid             (cd_valid),
      .cd_buf               (cd_buf),
      .crel_valid           (crel_valid),
      .crel_buf             (crel_buf),
      .cbuf_avail           (cbuf_avail),
      .pc_req_valid         (pc_req_valid),
      .pc_req_ready         (pc_req_ready),
      .pc_req_walker        (pc_req_walker),
      .pc_req_rid           (pc_req_rid),
      .pc_req_domain        (pc_req_domain),
      .pc_req_pasid         (pc_req_pasid),
      .pc_req_pt_ptr        (pc_req_pt_ptr),
      .pc_rsp_valid         (pc_rsp_valid),
      .pc_rsp_walker        (pc_rsp_walker),
      .pc_rsp_status        (pc_rsp_status),
      .pc_rsp_reason        (pc_rsp_reason),
      .pc_rsp_root          (pc_rsp_root),
      .pc_rsp_depth         (pc_rsp_depth),
      .pc_rsp_root_spa_valid(pc_rsp_root_spa_valid),
      .pc_rsp_root_spa      (pc_rsp_root_spa),
      .pc_upd_valid         (pc_upd_valid),
      .pc_upd_rid           (pc_upd_rid),
      .pc_upd_pasid         (pc_upd_pasid),
      .pc_upd_root_spa      (pc_upd_root_spa),
      .inv_valid            (inv_valid),
      .inv_type             (inv_type),
      .inv_rid              (inv_rid),
      .inv_domain           (inv_domain),
      .inv_stage2           (inv_stage2),
      .inv_done             (inv_done_ctx),
      .m_ar_valid           (ctx_ar_valid),
      .m_ar_ready           (ctx_ar_ready),
      .m_ar_id              (ctx_ar_id),
      .m_ar_addr            (ctx_ar_addr),
      .m_ar_len             (ctx_ar_len),
      .mr_valid             (mr_valid),
      .mr_id                (mr_id),
      .mr_data              (mr_data),
      .mr_resp              (mr_resp),
      .mr_last              (mr_last),
      .cfg_dt_base          (cfg_dt_base),
      .cfg_dt_size          (cfg_dt_size)
  );

  sk_tlb u_tlb (
      .clk           (clk),
      .rst_n         (rst_n),
      .p1_op         (p1_op),
      .p1_pasid_valid(p1_pasid_valid),
      .p1_pasid      (p1_pasid),
      .p1_addr       (p1_addr),
      .mnt_valid     (mnt_valid),
      .mnt_scan      (mnt_scan),
      .c2_hit        (c2_hit),
      .c2_stale      (c2_stale),
      .c2_status     (c2_status),
      .c2_domain     (c2_domain),
      .c2_mode       (c2_mode),
      .t3_hit        (t3_hit),
      .t3_ppn        (t3_ppn),
      .t3_size       (t3_size),
      .t3_r          (t3_r),
      .t3_w          (t3_w),
      .t5_hit        (t5_hit),
      .t5_ppn        (t5_ppn),
      .t5_size       (t5_size),
      .t5_r          (t5_r),
      .t5_w          (t5_w),
      .fl_valid      (fl_valid),
      .fl_ready      (fl_ready),
      .fl_walker     (fl_walker),
      .fl_domain     (fl_domain),
      .fl_pasid      (fl_pasid),
      .fl_s1         (fl_s1),
      .fl_s2         (fl_s2),
      .fl_vpn        (fl_vpn),
      .fl_size       (fl_size),
      .fl_ppn        (fl_ppn),
      .fl_r          (fl_r),
      .fl_w          (fl_w),
      .fp_valid      (fp_valid),
      .fp_walker     (fp_walker),
      .inv_valid     (inv_valid),
      .inv_type      (inv_type),
      .inv_domain    (inv_domain),
      .inv_pasid     (inv_pasid),
      .inv_all_pasid (inv_all_pasid),
      .inv_stage2    (inv_stage2),
      .inv_all_addr  (inv_all_addr),
      .inv_vpn       (inv_vpn),
      .inv_size      (inv_size),
      .inv_done      (inv_done_tlb)
  );

  sk_ptw u_ptw (
      .clk                  (clk),
      .rst_n                (rst_n),
      .wr_valid             (wr_valid),
      .wr_slot              (wr_slot),
      .wr_rsv_valid         (wr_rsv_valid),
      .wr_rsv_walker        (wr_rsv_walker),
      .wr_rsv_release       (wr_rsv_release),
      .wr_rid               (wr_rid),
      .wr_domain            (wr_domain),
      .wr_mode              (wr_mode),
      .wr_pasid             (wr_pasid),
      .wr_vpn               (wr_vpn),
      .wr_s2_root           (wr_s2_root),
      .wr_s2_depth          (wr_s2_depth),
      .wr_pt_ptr            (wr_pt_ptr),
      .wr_stale             (wr_stale),
      .wr_start_ok          (wr_start_ok),
      .wr_start_ok_extra    (wr_start_ok_extra),
      .wa_valid             (wa_valid),
      .wa_slot              (wa_slot),
      .wa_kind              (wa_kind),
      .wa_walker            (wa_walker),
      .wa_status            (wa_status),
      .wa_reason            (wa_reason),
      .wa_ppn               (wa_ppn),
      .wa_size              (wa_size),
      .wa_r                 (wa_r),
      .wa_w                 (wa_w),
      .ww_any               (ww_any),
      .walker_held          (walker_held),
      .wf_valid             (wf_valid),
      .wf_walker            (wf_walker),
      .dl_valid             (dl_valid),
      .dl_walker            (dl_walker),
      .dl_status            (dl_status),
      .dl_reason            (dl_reason),
      .dl_ppn               (dl_ppn),
      .dl_size              (dl_size),
      .dl_r                 (dl_r),
      .dl_w                 (dl_w),
      .dl_rewait_others     (dl_rewait_others),
      .dl_rid               (dl_rid),
      .fl_valid             (fl_valid),
      .fl_ready             (fl_ready),
      .fl_walker            (fl_walker),
      .fl_domain            (fl_domain),
      .fl_pasid             (fl_pasid),
      .fl_s1                (fl_s1),
      .fl_s2                (fl_s2),
      .fl_vpn               (fl_vpn),
      .fl_size              (fl_size),
      .fl_ppn               (fl_ppn),
      .fl_r                 (fl_r),
      .fl_w                 (fl_w),
      .fp_valid             (fp_valid),
      .fp_walker            (fp_walker),
      .pc_req_valid         (pc_req_valid),
      .pc_req_ready         (pc_req_ready),
      .pc_req_walker        (pc_req_walker),
      .pc_req_rid           (pc_req_rid),
      .pc_req_domain        (pc_req_domain),
      .pc_req_pasid         (pc_req_pasid),
      .pc_req_pt_ptr        (pc_req_pt_ptr),
      .pc_rsp_valid         (pc_rsp_valid),
      .pc_rsp_walker        (pc_rsp_walker),
      .pc_rsp_status        (pc_rsp_status),
      .pc_rsp_reason        (pc_rsp_reason),
      .pc_rsp_root          (pc_rsp_root),
      .pc_rsp_depth         (pc_rsp_depth),
      .pc_rsp_root_spa_valid(pc_rsp_root_spa_valid),
      .pc_rsp_root_spa      (pc_rsp_root_spa),
      .pc_upd_valid         (pc_upd_valid),
      .pc_upd_rid           (pc_upd_rid),
      .pc_upd_pasid         (pc_upd_pasid),
      .pc_upd_root_spa      (pc_upd_root_spa),
      .inv_valid            (inv_valid),
      .inv_type             (inv_type),
      .inv_rid              (inv_rid),
      .inv_domain           (inv_domain),
      .inv_stage2           (inv_stage2),
      .inv_done             (inv_done_ptw),
      .m_ar_valid           (ptw_ar_valid),
      .m_ar_ready           (ptw_ar_ready),
      .m_ar_id              (ptw_ar_id),
      .m_ar_addr            (ptw_ar_addr),
      .m_ar_len             (ptw_ar_len),
      .mr_valid             (mr_valid),
      .mr_id                (mr_id),
      .mr_data              (mr_data),
      .mr_resp              (mr_resp),
      .mr_last              (mr_last),
      .cfg_contain_thresh   (cfg_contain_thresh),
      .st_contain_valid     (st_contain_valid),
      .st_contain_rid       (st_contain_rid)
  );

  sk_cmd u_cmd (
      .clk               (clk),
      .rst_n             (rst_n),
      .m_atsi_valid      (m_atsi_valid_unit),
      .m_atsi_ready      (m_atsi_ready),
      .m_atsi_rid        (m_atsi_rid),
      .m_atsi_pasid_valid(m_atsi_pasid_valid),
      .m_atsi_pasid      (m_atsi_pasid),
      .m_atsi_addr       (m_atsi_addr),
      .m_atsi_size       (m_atsi_size),
      .m_atsi_itag       (m_atsi_itag),
      .s_atsc_valid      (s_atsc_valid),
      .s_atsc_ready      (s_atsc_ready_unit),
      .s_atsc_rid        (s_atsc_rid),
      .s_atsc_itag       (s_atsc_itag),
      .inv_valid         (inv_valid),
      .inv_type          (inv_type),
      .inv_rid           (inv_rid),
      .inv_domain        (inv_domain),
      .inv_pasid         (inv_pasid),
      .inv_all_pasid     (inv_all_pasid),
      .inv_stage2        (inv_stage2),
      .inv_all_addr      (inv_all_addr),
      .inv_vpn           (inv_vpn),
      .inv_size          (inv_size),
      .inv_done_ctx      (inv_done_ctx),
      .inv_done_tlb      (inv_done_tlb),
      .inv_done_ptw      (inv_done_ptw),
      .fn_valid          (fn_valid),
      .fn_ready          (fn_ready),
      .fn_dma            (fn_dma),
      .fn_done           (fn_done),
      .ev_valid          (ev1_valid),
      .ev_type           (ev1_type),
      .ev_reason         (ev1_reason),
      .ev_rid            (ev1_rid),
      .ev_pasid_valid    (ev1_pasid_valid),
      .ev_pasid          (ev1_pasid),
      .ev_write          (ev1_write),
      .ev_addr           (ev1_addr),
      .cw_irq            (cw_irq),
      .halt_irq          (halt_irq),
      .m_ar_valid        (cmd_ar_valid),
      .m_ar_ready        (cmd_ar_ready),
      .m_ar_id           (cmd_ar_id),
      .m_ar_addr         (cmd_ar_addr),
      .m_ar_len          (cmd_ar_len),
      .m_aw_valid        (cmd_aw_valid),
      .m_aw_ready        (cmd_aw_ready),
      .m_aw_id           (cmd_aw_id),
      .m_aw_addr         (cmd_aw_addr),
      .m_aw_data         (cmd_aw_data),
      .m_aw_strb         (cmd_aw_strb),
      .mr_valid          (mr_valid),
      .mr_id             (mr_id),
      .mr_data           (mr_data),
      .mr_resp           (mr_resp),
      .mr_last           (mr_last),
      .mb_valid          (mb_valid),
      .mb_id             (mb_id),
      .mb_resp           (mb_resp),
      .cfg_cmd_en        (cfg_cmd_en),
      .cfg_cmd_base      (cfg_cmd_base),
      .cfg_cmd_log       (cfg_cmd_log),
      .cfg_cmd_tail      (cfg_cmd_tail),
      .cfg_cmd_head_wr   (cfg_cmd_head_wr),
      .cfg_cmd_head      (cfg_cmd_head),
      .cfg_halt_clr      (cfg_halt_clr),
      .cfg_ats_timeout   (cfg_ats_timeout),
      .st_cmd_head       (st_cmd_head),
      .st_cmd_halted     (st_cmd_halted),
      .st_cmd_busy       (st_cmd_busy),
      .st_cw_count       (st_cw_count)
  );

  sk_evt u_evt (
      .clk            (clk),
      .rst_n          (rst_n),
      .ev0_valid      (ev0_valid),
      .ev0_type       (ev0_type),
      .ev0_reason     (ev0_reason),
      .ev0_rid        (ev0_rid),
      .ev0_pasid_valid(ev0_pasid_valid),
      .ev0_pasid      (ev0_pasid),
      .ev0_write      (ev0_write),
      .ev0_addr       (ev0_addr),
      .ev1_valid      (ev1_valid),
      .ev1_type       (ev1_type),
      .ev1_reason     (ev1_reason),
      .ev1_rid        (ev1_rid),
      .ev1_pasid_valid(ev1_pasid_valid),
      .ev1_pasid      (ev1_pasid),
      .ev1_write      (ev1_write),
      .ev1_addr       (ev1_addr),
      .cw_irq         (cw_irq),
      .halt_irq       (halt_irq),
      .m_aw_valid     (evt_aw_valid),
      .m_aw_ready     (evt_aw_ready),
      .m_aw_id        (evt_aw_id),
      .m_aw_addr      (evt_aw_addr),
      .m_aw_data      (evt_aw_data),
      .m_aw_strb      (evt_aw_strb),
      .mb_valid       (mb_valid),
      .mb_id          (mb_id),
      .mb_resp        (mb_resp),
      .cfg_evt_en     (cfg_evt_en),
      .cfg_evt_base   (cfg_evt_base),
      .cfg_evt_log    (cfg_evt_log),
      .cfg_evt_head   (cfg_evt_head),
      .cfg_evt_tail_wr(cfg_evt_tail_wr),
      .cfg_evt_tail   (cfg_evt_tail),
      .cfg_msi_en     (cfg_msi_en),
      .cfg_msi_addr   (cfg_msi_addr),
      .cfg_msi_data   (cfg_msi_data),
      .cfg_irq_en     (cfg_irq_en),
      .cfg_irq_clr    (cfg_irq_clr),
      .cfg_ovf_clr    (cfg_ovf_clr),
      .cfg_err_clr    (cfg_err_clr),
      .cfg_drop_clr   (cfg_drop_clr),
      .st_evt_tail    (st_evt_tail),
      .st_irq_status  (st_irq_status),
      .st_evt_overflow(st_evt_overflow),
      .st_evt_error   (st_evt_error),
      .st_drop_count  (st_drop_count),
      .irq            (irq_unit)
  );

  sk_csr u_csr (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_apb_psel        (s_apb_psel),
      .s_apb_penable     (s_apb_penable),
      .s_apb_pwrite      (s_apb_pwrite),
      .s_apb_paddr       (s_apb_paddr),
      .s_apb_pwdata      (s_apb_pwdata),
      .s_apb_pstrb       (s_apb_pstrb),
      .s_apb_pprot       (s_apb_pprot),
      .s_apb_pready      (s_apb_pready_unit),
      .s_apb_prdata      (s_apb_prdata),
      .s_apb_pslverr     (s_apb_pslverr),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_awvalid     (m_axi_awvalid_unit),
      .m_axi_awready     (m_axi_awready),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_wvalid      (m_axi_wvalid_unit),
      .m_axi_wready      (m_axi_wready),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready_unit),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_arvalid     (m_axi_arvalid_unit),
      .m_axi_arready     (m_axi_arready),
      .m_axi_rid         (m_axi_rid),
      .m_axi_rdata       (m_axi_rdata),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (m_axi_rlast),
      .m_axi_rvalid      (m_axi_rvalid),
      .m_axi_rready      (m_axi_rready_unit),
      .ptw_ar_valid      (ptw_ar_valid),
      .ptw_ar_ready      (ptw_ar_ready),
      .ptw_ar_id         (ptw_ar_id),
      .ptw_ar_addr       (ptw_ar_addr),
      .ptw_ar_len        (ptw_ar_len),
      .ctx_ar_valid      (ctx_ar_valid),
      .ctx_ar_ready      (ctx_ar_ready),
      .ctx_ar_id         (ctx_ar_id),
      .ctx_ar_addr       (ctx_ar_addr),
      .ctx_ar_len        (ctx_ar_len),
      .cmd_ar_valid      (cmd_ar_valid),
      .cmd_ar_ready      (cmd_ar_ready),
      .cmd_ar_id         (cmd_ar_id),
      .cmd_ar_addr       (cmd_ar_addr),
      .cmd_ar_len        (cmd_ar_len),
      .cmd_aw_valid      (cmd_aw_valid),
      .cmd_aw_ready      (cmd_aw_ready),
      .cmd_aw_id         (cmd_aw_id),
      .cmd_aw_addr       (cmd_aw_addr),
      .cmd_aw_data       (cmd_aw_data),
      .cmd_aw_strb       (cmd_aw_strb),
      .evt_aw_valid      (evt_aw_valid),
      .evt_aw_ready      (evt_aw_ready),
      .evt_aw_id         (evt_aw_id),
      .evt_aw_addr       (evt_aw_addr),
      .evt_aw_data       (evt_aw_data),
      .evt_aw_strb       (evt_aw_strb),
      .mr_valid          (mr_valid),
      .mr_id             (mr_id),
      .mr_data           (mr_data),
      .mr_resp           (mr_resp),
      .mr_last           (mr_last),
      .mb_valid          (mb_valid),
      .mb_id             (mb_id),
      .mb_resp           (mb_resp),
      .cfg_te            (cfg_te),
      .cfg_dt_base       (cfg_dt_base),
      .cfg_dt_size       (cfg_dt_size),
      .cfg_contain_thresh(cfg_contain_thresh),
      .st_contain_valid  (st_contain_valid),
      .st_contain_rid    (st_contain_rid),
      .cfg_cmd_en        (cfg_cmd_en),
      .cfg_cmd_base      (cfg_cmd_base),
      .cfg_cmd_log       (cfg_cmd_log),
      .cfg_cmd_tail      (cfg_cmd_tail),
      .cfg_cmd_head_wr   (cfg_cmd_head_wr),
      .cfg_cmd_head      (cfg_cmd_head),
      .cfg_halt_clr      (cfg_halt_clr),
      .cfg_ats_timeout   (cfg_ats_timeout),
      .st_cmd_head       (st_cmd_head),
      .st_cmd_halted     (st_cmd_halted),
      .st_cmd_busy       (st_cmd_busy),
      .st_cw_count       (st_cw_count),
      .cfg_evt_en        (cfg_evt_en),
      .cfg_evt_base      (cfg_evt_base),
      .cfg_evt_log       (cfg_evt_log),
      .cfg_evt_head      (cfg_evt_head),
      .cfg_evt_tail_wr   (cfg_evt_tail_wr),
      .cfg_evt_tail      (cfg_evt_tail),
      .cfg_msi_en        (cfg_msi_en),
      .cfg_msi_addr      (cfg_msi_addr),
      .cfg_msi_data      (cfg_msi_data),
      .cfg_irq_en        (cfg_irq_en),
      .cfg_irq_clr       (cfg_irq_clr),
      .cfg_ovf_clr       (cfg_ovf_clr),
      .cfg_err_clr       (cfg_err_clr),
      .cfg_drop_clr      (cfg_drop_clr),
      .st_evt_tail       (st_evt_tail),
      .st_irq_status     (st_irq_status),
      .st_evt_overflow   (st_evt_overflow),
      .st_evt_error      (st_evt_error),
      .st_drop_count     (st_drop_count)
  );

endmodule
