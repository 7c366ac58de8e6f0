`include "sk_irm_defs.vh"

module sk_irm (
    input wire clk,
    input wire rst_n,

    input  wire                       s_msi_valid,
    output wire                       s_msi_ready,
    input  wire [     `IRM_RID_W-1:0] s_msi_rid,
    input  wire [`IRM_MSI_ADDR_W-1:0] s_msi_addr,
    input  wire [`IRM_MSI_DATA_W-1:0] s_msi_data,

    output wire                     m_int_valid,
    input  wire                     m_int_ready,
    output wire [  `IRM_DEST_W-1:0] m_int_dest,
    output wire [`IRM_VECTOR_W-1:0] m_int_vector,
    output wire [  `IRM_KIND_W-1:0] m_int_kind,

    output wire [  `IRM_AXI_ID_W-1:0] m_axi_awid,
    output wire [`IRM_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [                7:0] m_axi_awlen,
    output wire [                2:0] m_axi_awsize,
    output wire [                1:0] m_axi_awburst,
    output wire [    `IRM_ATOP_W-1:0] m_axi_awatop,
    output wire                       m_axi_awvalid,
    input  wire                       m_axi_awready,
    output wire [`IRM_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`IRM_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire                       m_axi_wlast,
    output wire                       m_axi_wvalid,
    input  wire                       m_axi_wready,
    input  wire [  `IRM_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                1:0] m_axi_bresp,
    input  wire                       m_axi_bvalid,
    output wire                       m_axi_bready,
    output wire [  `IRM_AXI_ID_W-1:0] m_axi_arid,
    output wire [`IRM_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [                7:0] m_axi_arlen,
    output wire [                2:0] m_axi_arsize,
    output wire [                1:0] m_axi_arburst,
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    input  wire [  `IRM_AXI_ID_W-1:0] m_axi_rid,
    input  wire [`IRM_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                1:0] m_axi_rresp,
    input  wire                       m_axi_rlast,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready,

    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [`IRM_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [`IRM_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [                3:0] s_apb_pstrb,
    input  wire [                2:0] s_apb_pprot,
    output wire                       s_apb_pready,
    output wire [`IRM_APB_DATA_W-1:0] s_apb_prdata,
    output wire                       s_apb_pslverr,

    output wire irq
);

  // port handshakes are held low in every cycle in which rst_n is low, so
  // that no transfer meets the edge that resets the logic behind the port
  wire s_msi_ready_unit;
  wire m_int_valid_unit;
  wire m_axi_awvalid_unit;
  wire m_axi_wvalid_unit;
  wire m_axi_bready_unit;
  wire m_axi_arvalid_unit;
  wire m_axi_rready_unit;
  wire s_apb_pready_unit;
  wire irq_unit;

  assign s_msi_ready   = s_msi_ready_unit & rst_n;
  assign m_int_valid   = m_int_valid_unit & rst_n;
  assign m_axi_awvalid = m_axi_awvalid_unit & rst_n;
  assign m_axi_wvalid  = m_axi_wvalid_unit & rst_n;
  assign m_axi_bready  = m_axi_bready_unit & rst_n;
  assign m_axi_arvalid = m_axi_arvalid_unit & rst_n;
  assign m_axi_rready  = m_axi_rready_unit & rst_n;
  assign s_apb_pready  = s_apb_pready_unit & rst_n;
  assign irq           = irq_unit & rst_n;

  // responses reach the units only outside reset
  wire                         m_axi_bvalid_unit = m_axi_bvalid & rst_n;
  wire                         m_axi_rvalid_unit = m_axi_rvalid & rst_n;

  // pipeline stage 1
  wire                         p1_valid;
  wire [        `IRM_OP_W-1:0] p1_op;
  wire [      `IRM_SLOT_W-1:0] p1_slot;
  wire [     `IRM_FETCH_W-1:0] p1_fetch;
  wire [       `IRM_RID_W-1:0] p1_rid;
  wire [    `IRM_HANDLE_W-1:0] p1_handle;
  wire [       `IRM_SET_W-1:0] p1_set;
  wire [  `IRM_MSI_ADDR_W-1:0] p1_addr;
  wire [  `IRM_MSI_DATA_W-1:0] p1_data;
  wire [      `IRM_CODE_W-1:0] p1_code;
  wire [                  4:0] p1_count;
  wire                         p1_kill;
  wire                         p1_epoch;

  // cache to msi
  wire                         req_valid;
  wire                         req_ready;
  wire [        `IRM_OP_W-1:0] req_op;
  wire [     `IRM_FETCH_W-1:0] req_fetch;
  wire [      `IRM_SLOT_W-1:0] req_slot;
  wire                         fetch_free;
  wire                         alloc_ok;
  wire                         p4_valid;
  wire [       `IRM_RES_W-1:0] p4_result;
  wire [      `IRM_SLOT_W-1:0] p4_slot;
  wire                         p4_replay;
  wire [      `IRM_CODE_W-1:0] p4_code;
  wire [       `IRM_RID_W-1:0] p4_rid;
  wire [    `IRM_HANDLE_W-1:0] p4_handle;
  wire [                  1:0] cache_busy;

  // cycle-4 results
  wire                         dq_valid;
  wire [      `IRM_DEST_W-1:0] dq_dest;
  wire [    `IRM_VECTOR_W-1:0] dq_vector;
  wire [      `IRM_KIND_W-1:0] dq_kind;
  wire                         dq_epoch;
  wire                         pb_valid;
  wire [ `IRM_WORD_ADDR_W-1:0] pb_word;
  wire [                  5:0] pb_bit;
  wire                         pb_urgent;
  wire                         pb_epoch;
  wire [       `IRM_RID_W-1:0] pb_rid;
  wire [    `IRM_HANDLE_W-1:0] pb_handle;
  wire                         pf_valid;
  wire [      `IRM_CODE_W-1:0] pf_code;
  wire [       `IRM_RID_W-1:0] pf_rid;
  wire [    `IRM_HANDLE_W-1:0] pf_handle;
  wire [                 63:0] pf_info;

  // posting unit
  wire                         post_space;
  wire [                  1:0] post_busy;
  wire                         own_valid;
  wire                         own_ready;
  wire [      `IRM_DEST_W-1:0] own_dest;
  wire [    `IRM_VECTOR_W-1:0] own_vector;
  wire [      `IRM_KIND_W-1:0] own_kind;
  wire                         df_valid;
  wire [       `IRM_RID_W-1:0] df_rid;
  wire [    `IRM_HANDLE_W-1:0] df_handle;
  wire [        `IRM_PA_W-1:0] df_addr;

  // command unit
  wire                         cop_valid;
  wire                         cop_ready;
  wire [        `IRM_OP_W-1:0] cop_op;
  wire [    `IRM_HANDLE_W-1:0] cop_handle;
  wire [                  4:0] cop_count;
  wire                         rel_valid;
  wire                         rel_ready;
  wire [       `IRM_RID_W-1:0] rel_rid;
  wire                         epoch;
  wire [                  1:0] msi_busy;
  wire                         cf_valid;
  wire [      `IRM_CODE_W-1:0] cf_code;
  wire [`IRM_RING_INDEX_W-1:0] cf_index;
  wire                         ev_cwait;
  wire                         ev_halted;

  // containment
  wire                         xf_valid;
  wire [       `IRM_RID_W-1:0] xf_rid;
  wire [    `IRM_HANDLE_W-1:0] xf_handle;
  wire                         ev_contain;

  // memory-port sources
  wire                         fetch_ar_valid;
  wire                         fetch_ar_ready;
  wire [     `IRM_FETCH_W-1:0] fetch_ar_engine;
  wire [        `IRM_PA_W-1:0] fetch_ar_addr;
  wire                         fetch_r_valid;
  wire [     `IRM_FETCH_W-1:0] fetch_r_engine;
  wire [  `IRM_AXI_DATA_W-1:0] fetch_r_data;
  wire                         fetch_r_error;
  wire                         cmd_ar_valid;
  wire                         cmd_ar_ready;
  wire [        `IRM_PA_W-1:0] cmd_ar_addr;
  wire                         cmd_r_valid;
  wire [  `IRM_AXI_DATA_W-1:0] cmd_r_data;
  wire                         cmd_r_error;
  wire                         cmd_aw_valid;
  wire                         cmd_aw_ready;
  wire [        `IRM_PA_W-1:0] cmd_aw_addr;
  wire [                 31:0] cmd_aw_data;
  wire                         cmd_b_valid;
  wire                         cmd_b_error;
  wire                         eng_aw_valid;
  wire                         eng_aw_ready;
  wire [    `IRM_ENGINE_W-1:0] eng_aw_engine;
  wire [        `IRM_PA_W-1:0] eng_aw_addr;
  wire [      `IRM_ATOP_W-1:0] eng_aw_atop;
  wire [                 63:0] eng_aw_operand;
  wire                         eng_r_valid;
  wire [    `IRM_ENGINE_W-1:0] eng_r_engine;
  wire [  `IRM_AXI_DATA_W-1:0] eng_r_data;
  wire                         eng_r_error;
  wire                         eng_b_valid;
  wire [    `IRM_ENGINE_W-1:0] eng_b_engine;
  wire                         eng_b_error;
  wire                         log_aw_valid;
  wire                         log_aw_ready;
  wire [        `IRM_PA_W-1:0] log_aw_addr;
  wire [  `IRM_AXI_DATA_W-1:0] log_aw_data;
  wire                         log_b_valid;
  wire                         log_b_error;

  // registers
  wire                         cfg_cmd_en;
  wire                         cfg_log_en;
  wire                         cfg_compat_pass;
  wire                         cfg_msg_en;
  wire [      `IRM_DEST_W-1:0] cfg_msg_dest;
  wire [    `IRM_VECTOR_W-1:0] cfg_msg_vector;
  wire [      `IRM_KIND_W-1:0] cfg_msg_kind;
  wire [       `IRM_IRQ_W-1:0] cfg_irq_enable;
  wire [       `IRM_IRQ_W-1:0] cfg_irq_clear;
  wire [                 39:0] cfg_table_base;
  wire [`IRM_TABLE_SIZE_W-1:0] cfg_table_size;
  wire [                 39:0] cfg_cmd_base;
  wire [ `IRM_RING_SIZE_W-1:0] cfg_cmd_size;
  wire [`IRM_RING_INDEX_W-1:0] cfg_cmd_tail;
  wire                         cfg_cmd_head_write;
  wire [`IRM_RING_INDEX_W-1:0] cfg_cmd_head_data;
  wire [                 39:0] cfg_log_base;
  wire [ `IRM_RING_SIZE_W-1:0] cfg_log_size;
  wire [`IRM_RING_INDEX_W-1:0] cfg_log_head;
  wire                         cfg_log_tail_write;
  wire [`IRM_RING_INDEX_W-1:0] cfg_log_tail_data;
  wire                         cfg_log_drops_clear;
  wire [ `IRM_THRESHOLD_W-1:0] cfg_threshold;
  wire [    `IRM_WINDOW_W-1:0] cfg_window;
  wire                         cfg_contain_write;
  wire                         cfg_contain_drops_clear;
  wire [`IRM_RING_INDEX_W-1:0] st_cmd_head;
  wire                         st_cmd_busy;
  wire                         st_cmd_halted;
  wire [`IRM_RING_INDEX_W-1:0] st_log_tail;
  wire [                 31:0] st_log_drops;
  wire                         st_log_overflow_set;
  wire                         st_log_error_set;
  wire                         st_contain_full_set;
  wire [                 31:0] st_contain_status;
  wire [                 31:0] st_contain_drops;
  wire [       `IRM_IRQ_W-1:0] st_irq_status;
  wire                         st_axi_unexpected_set;

  sk_irm_msi u_msi (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .s_msi_valid            (s_msi_valid),
      .s_msi_ready            (s_msi_ready_unit),
      .s_msi_rid              (s_msi_rid),
      .s_msi_addr             (s_msi_addr),
      .s_msi_data             (s_msi_data),
      .p1_valid               (p1_valid),
      .p1_op                  (p1_op),
      .p1_slot                (p1_slot),
      .p1_fetch               (p1_fetch),
      .p1_rid                 (p1_rid),
      .p1_handle              (p1_handle),
      .p1_set                 (p1_set),
      .p1_addr                (p1_addr),
      .p1_data                (p1_data),
      .p1_code                (p1_code),
      .p1_count               (p1_count),
      .p1_kill                (p1_kill),
      .p1_epoch               (p1_epoch),
      .req_valid              (req_valid),
      .req_ready              (req_ready),
      .req_op                 (req_op),
      .req_fetch              (req_fetch),
      .req_slot               (req_slot),
      .fetch_free             (fetch_free),
      .alloc_ok               (alloc_ok),
      .p4_valid               (p4_valid),
      .p4_result              (p4_result),
      .p4_slot                (p4_slot),
      .p4_replay              (p4_replay),
      .p4_code                (p4_code),
      .p4_rid                 (p4_rid),
      .p4_handle              (p4_handle),
      .post_space             (post_space),
      .cop_valid              (cop_valid),
      .cop_ready              (cop_ready),
      .cop_op                 (cop_op),
      .cop_handle             (cop_handle),
      .cop_count              (cop_count),
      .rel_valid              (rel_valid),
      .rel_ready              (rel_ready),
      .rel_rid                (rel_rid),
      .epoch                  (epoch),
      .msi_busy               (msi_busy),
      .xf_valid               (xf_valid),
      .xf_rid                 (xf_rid),
      .xf_handle              (xf_handle),
      .ev_contain             (ev_contain),
      .cfg_table_size         (cfg_table_size),
      .cfg_compat_pass        (cfg_compat_pass),
      .cfg_threshold          (cfg_threshold),
      .cfg_window             (cfg_window),
      .cfg_contain_write      (cfg_contain_write),
      .cfg_contain_drops_clear(cfg_contain_drops_clear),
      .st_contain_full_set    (st_contain_full_set),
      .st_contain_status      (st_contain_status),
      .st_contain_drops       (st_contain_drops)
  );

  sk_irm_cache u_cache (
      .clk            (clk),
      .rst_n          (rst_n),
      .p1_valid       (p1_valid),
      .p1_op          (p1_op),
      .p1_slot        (p1_slot),
      .p1_fetch       (p1_fetch),
      .p1_rid         (p1_rid),
      .p1_handle      (p1_handle),
      .p1_set         (p1_set),
      .p1_addr        (p1_addr),
      .p1_data        (p1_data),
      .p1_code        (p1_code),
      .p1_count       (p1_count),
      .p1_kill        (p1_kill),
      .p1_epoch       (p1_epoch),
      .req_valid      (req_valid),
      .req_ready      (req_ready),
      .req_op         (req_op),
      .req_fetch      (req_fetch),
      .req_slot       (req_slot),
      .fetch_free     (fetch_free),
      .alloc_ok       (alloc_ok),
      .p4_valid       (p4_valid),
      .p4_result      (p4_result),
      .p4_slot        (p4_slot),
      .p4_replay      (p4_replay),
      .p4_code        (p4_code),
      .p4_rid         (p4_rid),
      .p4_handle      (p4_handle),
      .cache_busy     (cache_busy),
      .dq_valid       (dq_valid),
      .dq_dest        (dq_dest),
      .dq_vector      (dq_vector),
      .dq_kind        (dq_kind),
      .dq_epoch       (dq_epoch),
      .pb_valid       (pb_valid),
      .pb_word        (pb_word),
      .pb_bit         (pb_bit),
      .pb_urgent      (pb_urgent),
      .pb_epoch       (pb_epoch),
      .pb_rid         (pb_rid),
      .pb_handle      (pb_handle),
      .pf_valid       (pf_valid),
      .pf_code        (pf_code),
      .pf_rid         (pf_rid),
      .pf_handle      (pf_handle),
      .pf_info        (pf_info),
      .fetch_ar_valid (fetch_ar_valid),
      .fetch_ar_ready (fetch_ar_ready),
      .fetch_ar_engine(fetch_ar_engine),
      .fetch_ar_addr  (fetch_ar_addr),
      .fetch_r_valid  (fetch_r_valid),
      .fetch_r_engine (fetch_r_engine),
      .fetch_r_data   (fetch_r_data),
      .fetch_r_error  (fetch_r_error),
      .cfg_table_base (cfg_table_base),
      .cfg_table_size (cfg_table_size)
  );

  sk_irm_post u_post (
      .clk           (clk),
      .rst_n         (rst_n),
      .dq_valid      (dq_valid),
      .dq_dest       (dq_dest),
      .dq_vector     (dq_vector),
      .dq_kind       (dq_kind),
      .dq_epoch      (dq_epoch),
      .pb_valid      (pb_valid),
      .pb_word       (pb_word),
      .pb_bit        (pb_bit),
      .pb_urgent     (pb_urgent),
      .pb_epoch      (pb_epoch),
      .pb_rid        (pb_rid),
      .pb_handle     (pb_handle),
      .post_space    (post_space),
      .post_busy     (post_busy),
      .own_valid     (own_valid),
      .own_ready     (own_ready),
      .own_dest      (own_dest),
      .own_vector    (own_vector),
      .own_kind      (own_kind),
      .df_valid      (df_valid),
      .df_rid        (df_rid),
      .df_handle     (df_handle),
      .df_addr       (df_addr),
      .eng_aw_valid  (eng_aw_valid),
      .eng_aw_ready  (eng_aw_ready),
      .eng_aw_engine (eng_aw_engine),
      .eng_aw_addr   (eng_aw_addr),
      .eng_aw_atop   (eng_aw_atop),
      .eng_aw_operand(eng_aw_operand),
      .eng_r_valid   (eng_r_valid),
      .eng_r_engine  (eng_r_engine),
      .eng_r_data    (eng_r_data),
      .eng_r_error   (eng_r_error),
      .eng_b_valid   (eng_b_valid),
      .eng_b_engine  (eng_b_engine),
      .eng_b_error   (eng_b_error),
      .m_int_valid   (m_int_valid_unit),
      .m_int_ready   (m_int_ready),
      .m_int_dest    (m_int_dest),
      .m_int_vector  (m_int_vector),
      .m_int_kind    (m_int_kind)
  );

  sk_irm_cmd u_cmd (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_cmd_en        (cfg_cmd_en),
      .cfg_cmd_base      (cfg_cmd_base),
      .cfg_cmd_size      (cfg_cmd_size),
      .cfg_cmd_tail      (cfg_cmd_tail),
      .cfg_cmd_head_write(cfg_cmd_head_write),
      .cfg_cmd_head_data (cfg_cmd_head_data),
      .st_cmd_head       (st_cmd_head),
      .st_cmd_busy       (st_cmd_busy),
      .st_cmd_halted     (st_cmd_halted),
      .cmd_ar_valid      (cmd_ar_valid),
      .cmd_ar_ready      (cmd_ar_ready),
      .cmd_ar_addr       (cmd_ar_addr),
      .cmd_r_valid       (cmd_r_valid),
      .cmd_r_data        (cmd_r_data),
      .cmd_r_error       (cmd_r_error),
      .cmd_aw_valid      (cmd_aw_valid),
      .cmd_aw_ready      (cmd_aw_ready),
      .cmd_aw_addr       (cmd_aw_addr),
      .cmd_aw_data       (cmd_aw_data),
      .cmd_b_valid       (cmd_b_valid),
      .cmd_b_error       (cmd_b_error),
      .cop_valid         (cop_valid),
      .cop_ready         (cop_ready),
      .cop_op            (cop_op),
      .cop_handle        (cop_handle),
      .cop_count         (cop_count),
      .rel_valid         (rel_valid),
      .rel_ready         (rel_ready),
      .rel_rid           (rel_rid),
      .epoch             (epoch),
      .msi_busy          (msi_busy),
      .cache_busy        (cache_busy),
      .post_busy         (post_busy),
      .cf_valid          (cf_valid),
      .cf_code           (cf_code),
      .cf_index          (cf_index),
      .ev_cwait          (ev_cwait),
      .ev_halted         (ev_halted)
  );

  sk_irm_log u_log (
      .clk                (clk),
      .rst_n              (rst_n),
      .pf_valid           (pf_valid),
      .pf_code            (pf_code),
      .pf_rid             (pf_rid),
      .pf_handle          (pf_handle),
      .pf_info            (pf_info),
      .df_valid           (df_valid),
      .df_rid             (df_rid),
      .df_handle          (df_handle),
      .df_addr            (df_addr),
      .xf_valid           (xf_valid),
      .xf_rid             (xf_rid),
      .xf_handle          (xf_handle),
      .cf_valid           (cf_valid),
      .cf_code            (cf_code),
      .cf_index           (cf_index),
      .ev_cwait           (ev_cwait),
      .ev_halted          (ev_halted),
      .ev_contain         (ev_contain),
      .cfg_log_en         (cfg_log_en),
      .cfg_log_base       (cfg_log_base),
      .cfg_log_size       (cfg_log_size),
      .cfg_log_head       (cfg_log_head),
      .cfg_log_tail_write (cfg_log_tail_write),
      .cfg_log_tail_data  (cfg_log_tail_data),
      .cfg_log_drops_clear(cfg_log_drops_clear),
      .cfg_msg_en         (cfg_msg_en),
      .cfg_msg_dest       (cfg_msg_dest),
      .cfg_msg_vector     (cfg_msg_vector),
      .cfg_msg_kind       (cfg_msg_kind),
      .cfg_irq_enable     (cfg_irq_enable),
      .cfg_irq_clear      (cfg_irq_clear),
      .st_log_tail        (st_log_tail),
      .st_log_drops       (st_log_drops),
      .st_log_overflow_set(st_log_overflow_set),
      .st_log_error_set   (st_log_error_set),
      .st_irq_status      (st_irq_status),
      .log_aw_valid       (log_aw_valid),
      .log_aw_ready       (log_aw_ready),
      .log_aw_addr        (log_aw_addr),
      .log_aw_data        (log_aw_data),
      .log_b_valid        (log_b_valid),
      .log_b_error        (log_b_error),
      .own_valid          (own_valid),
      .own_ready          (own_ready),
      .own_dest           (own_dest),
      .own_vector         (own_vector),
      .own_kind           (own_kind),
      .irq                (irq_unit)
  );

  sk_irm_csr u_csr (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .s_apb_psel             (s_apb_psel),
      .s_apb_penable          (s_apb_penable),
      .s_apb_pwrite           (s_apb_pwrite),
      .s_apb_paddr            (s_apb_paddr),
      .s_apb_pwdata           (s_apb_pwdata),
      .s_apb_pstrb            (s_apb_pstrb),
      .s_apb_pready           (s_apb_pready_unit),
      .s_apb_prdata           (s_apb_prdata),
      .s_apb_pslverr          (s_apb_pslverr),
      .cfg_cmd_en             (cfg_cmd_en),
      .cfg_log_en             (cfg_log_en),
      .cfg_compat_pass        (cfg_compat_pass),
      .cfg_msg_en             (cfg_msg_en),
      .cfg_msg_dest           (cfg_msg_dest),
      .cfg_msg_vector         (cfg_msg_vector),
      .cfg_msg_kind           (cfg_msg_kind),
      .cfg_irq_enable         (cfg_irq_enable),
      .cfg_irq_clear          (cfg_irq_clear),
      .cfg_table_base         (cfg_table_base),
      .cfg_table_size         (cfg_table_size),
      .cfg_cmd_base           (cfg_cmd_base),
      .cfg_cmd_size           (cfg_cmd_size),
      .cfg_cmd_tail           (cfg_cmd_tail),
      .cfg_cmd_head_write     (cfg_cmd_head_write),
      .cfg_cmd_head_data      (cfg_cmd_head_data),
      .cfg_log_base           (cfg_log_base),
      .cfg_log_size           (cfg_log_size),
      .cfg_log_head           (cfg_log_head),
      .cfg_log_tail_write     (cfg_log_tail_write),
      .cfg_log_tail_data      (cfg_log_tail_data),
      .cfg_log_drops_clear    (cfg_log_drops_clear),
      .cfg_threshold          (cfg_threshold),
      .cfg_window             (cfg_window),
      .cfg_contain_write      (cfg_contain_write),
      .cfg_contain_drops_clear(cfg_contain_drops_clear),
      .st_cmd_head            (st_cmd_head),
      .st_cmd_busy            (st_cmd_busy),
      .st_cmd_halted          (st_cmd_halted),
      .st_log_tail            (st_log_tail),
      .st_log_drops           (st_log_drops),
      .st_log_overflow_set    (st_log_overflow_set),
      .st_log_error_set       (st_log_error_set),
      .st_contain_full_set    (st_contain_full_set),
      .st_contain_status      (st_contain_status),
      .st_contain_drops       (st_contain_drops),
      .st_irq_status          (st_irq_status),
      .st_axi_unexpected_set  (st_axi_unexpected_set)
  );

  sk_irm_csr_axi u_axi (
      .clk                  (clk),
      .rst_n                (rst_n),
      .fetch_ar_valid       (fetch_ar_valid),
      .fetch_ar_ready       (fetch_ar_ready),
      .fetch_ar_engine      (fetch_ar_engine),
      .fetch_ar_addr        (fetch_ar_addr),
      .fetch_r_valid        (fetch_r_valid),
      .fetch_r_engine       (fetch_r_engine),
      .fetch_r_data         (fetch_r_data),
      .fetch_r_error        (fetch_r_error),
      .cmd_ar_valid         (cmd_ar_valid),
      .cmd_ar_ready         (cmd_ar_ready),
      .cmd_ar_addr          (cmd_ar_addr),
      .cmd_r_valid          (cmd_r_valid),
      .cmd_r_data           (cmd_r_data),
      .cmd_r_error          (cmd_r_error),
      .cmd_aw_valid         (cmd_aw_valid),
      .cmd_aw_ready         (cmd_aw_ready),
      .cmd_aw_addr          (cmd_aw_addr),
      .cmd_aw_data          (cmd_aw_data),
      .cmd_b_valid          (cmd_b_valid),
      .cmd_b_error          (cmd_b_error),
      .eng_aw_valid         (eng_aw_valid),
      .eng_aw_ready         (eng_aw_ready),
      .eng_aw_engine        (eng_aw_engine),
      .eng_aw_addr          (eng_aw_addr),
      .eng_aw_atop          (eng_aw_atop),
      .eng_aw_operand       (eng_aw_operand),
      .eng_r_valid          (eng_r_valid),
      .eng_r_engine         (eng_r_engine),
      .eng_r_data           (eng_r_data),
      .eng_r_error          (eng_r_error),
      .eng_b_valid          (eng_b_valid),
      .eng_b_engine         (eng_b_engine),
      .eng_b_error          (eng_b_error),
      .log_aw_valid         (log_aw_valid),
      .log_aw_ready         (log_aw_ready),
      .log_aw_addr          (log_aw_addr),
      .log_aw_data          (log_aw_data),
      .log_b_valid          (log_b_valid),
      .log_b_error          (log_b_error),
      .m_axi_awid           (m_axi_awid),
      .m_axi_awaddr         (m_axi_awaddr),
      .m_axi_awlen          (m_axi_awlen),
      .m_axi_awsize         (m_axi_awsize),
      .m_axi_awburst        (m_axi_awburst),
      .m_axi_awatop         (m_axi_awatop),
      .m_axi_awvalid        (m_axi_awvalid_unit),
      .m_axi_awready        (m_axi_awready),
      .m_axi_wdata          (m_axi_wdata),
      .m_axi_wstrb          (m_axi_wstrb),
      .m_axi_wlast          (m_axi_wlast),
      .m_axi_wvalid         (m_axi_wvalid_unit),
      .m_axi_wready         (m_axi_wready),
      .m_axi_bid            (m_axi_bid),
      .m_axi_bresp          (m_axi_bresp),
      .m_axi_bvalid         (m_axi_bvalid_unit),
      .m_axi_bready         (m_axi_bready_unit),
      .m_axi_arid           (m_axi_arid),
      .m_axi_araddr         (m_axi_araddr),
      .m_axi_arlen          (m_axi_arlen),
      .m_axi_arsize         (m_axi_arsize),
      .m_axi_arburst        (m_axi_arburst),
      .m_axi_arvalid        (m_axi_arvalid_unit),
      .m_axi_arready        (m_axi_arready),
      .m_axi_rid            (m_axi_rid),
      .m_axi_rdata          (m_axi_rdata),
      .m_axi_rresp          (m_axi_rresp),
      .m_axi_rlast          (m_axi_rlast),
      .m_axi_rvalid         (m_axi_rvalid_unit),
      .m_axi_rready         (m_axi_rready_unit),
      .st_axi_unexpected_set(st_axi_unexpected_set)
  );

  // pprot is ignored
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] unused_pprot = s_apb_pprot;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
