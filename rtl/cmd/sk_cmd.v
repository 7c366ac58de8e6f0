`include "sk_defs.vh"

module sk_cmd (
    input wire clk,
    input wire rst_n,
    output wire m_atsi_valid,
    input wire m_atsi_ready,
    output wire [`SK_RID_W-1:0] m_atsi_rid,
    output wire m_atsi_pasid_valid,
    output wire [`SK_PASID_W-1:0] m_atsi_pasid,
    output wire [`SK_VA_W-1:0] m_atsi_addr,
    output wire [`SK_SIZE_W-1:0] m_atsi_size,
    output wire [`SK_ITAG_W-1:0] m_atsi_itag,
    input wire s_atsc_valid,
    output wire s_atsc_ready,
    input wire [`SK_RID_W-1:0] s_atsc_rid,
    input wire [`SK_ITAG_W-1:0] s_atsc_itag,
    output wire inv_valid,
    output wire [`SK_INV_W-1:0] inv_type,
    output wire [`SK_RID_W-1:0] inv_rid,
    output wire [`SK_DOM_W-1:0] inv_domain,
    output wire [`SK_PASID_W-1:0] inv_pasid,
    output wire inv_all_pasid,
    output wire inv_stage2,
    output wire inv_all_addr,
    output wire [`SK_VPN_W-1:0] inv_vpn,
    output wire [`SK_SIZE_W-1:0] inv_size,
    input wire inv_done_ctx,
    input wire inv_done_tlb,
    input wire inv_done_ptw,
    output wire fn_valid,
    input wire fn_ready,
    output wire fn_dma,
    input wire fn_done,
    output wire ev_valid,
    output wire [`SK_EVT_TYPE_W-1:0] ev_type,
    output wire [`SK_REASON_W-1:0] ev_reason,
    output wire [`SK_RID_W-1:0] ev_rid,
    output wire ev_pasid_valid,
    output wire [`SK_PASID_W-1:0] ev_pasid,
    output wire ev_write,
    output wire [`SK_VA_W-1:0] ev_addr,
    output wire cw_irq,
    output wire halt_irq,
    output wire m_ar_valid,
    input wire m_ar_ready,
    output wire [`SK_AXI_ID_W-1:0] m_ar_id,
    output wire [`SK_AXI_ADDR_W-1:0] m_ar_addr,
    output wire [1:0] m_ar_len,
    output wire m_aw_valid,
    input wire m_aw_ready,
    output wire [`SK_AXI_ID_W-1:0] m_aw_id,
    output wire [`SK_AXI_ADDR_W-1:0] m_aw_addr,
    output wire [`SK_AXI_DATA_W-1:0] m_aw_data,
    output wire [`SK_AXI_STRB_W-1:0] m_aw_strb,
    input wire mr_valid,
    input wire [`SK_AXI_ID_W-1:0] mr_id,
    input wire [`SK_AXI_DATA_W-1:0] mr_data,
    input wire [1:0] mr_resp,
    input wire mr_last,
    input wire mb_valid,
    input wire [`SK_AXI_ID_W-1:0] mb_id,
    input wire [1:0] mb_resp,
    input wire cfg_cmd_en,
    input wire [`SK_PPN_W-1:0] cfg_cmd_base,
    input wire [`SK_RING_LOG_W-1:0] cfg_cmd_log,
    input wire [`SK_RING_OFF_W-1:0] cfg_cmd_tail,
    input wire cfg_cmd_head_wr,
    input wire [`SK_RING_OFF_W-1:0] cfg_cmd_head,
    input wire cfg_halt_clr,
    input wire [31:0] cfg_ats_timeout,
    output wire [`SK_RING_OFF_W-1:0] st_cmd_head,
    output wire st_cmd_halted,
    output wire st_cmd_busy,
    output wire [31:0] st_cw_count
);

  localparam OFF_PAD = `SK_VA_W - `SK_RING_OFF_W;
  localparam ENTRY_SHIFT = 4;

  // okay and exclusive okay are not told apart
  wire unused = &{1'b0, mr_resp[0], mb_resp[0], cfg_cmd_head[ENTRY_SHIFT-1:0], cfg_cmd_tail[ENTRY_SHIFT-1:0]};

  wire run;
  wire exec_active;
  wire head_advance;
  wire [`SK_RING_OFF_W-1:0] head;
  wire cmd_valid;
  wire cmd_pop;
  wire [`SK_CMD_W-1:0] cmd_data;
  wire cmd_error;
  wire fetch_pending;
  wire ats_valid;
  wire ats_ready;
  wire [`SK_RID_W-1:0] ats_rid;
  wire ats_pasid_valid;
  wire [`SK_PASID_W-1:0] ats_pasid;
  wire [`SK_VA_W-1:0] ats_addr;
  wire [`SK_SIZE_W-1:0] ats_size;
  wire ats_busy;
  wire halt;
  wire [`SK_EVT_TYPE_W-1:0] halt_type;
  wire [`SK_REASON_W-1:0] halt_reason;
  wire timeout_valid;
  wire [`SK_RID_W-1:0] timeout_rid;
  wire timeout_pasid_valid;
  wire [`SK_PASID_W-1:0] timeout_pasid;
  wire [`SK_VA_W-1:0] timeout_addr;

  sk_cmd_fetch #(
      .ENTRY_SHIFT(ENTRY_SHIFT)
  ) u_fetch (
      .clk            (clk),
      .rst_n          (rst_n),
      .run            (run),
      .exec_active    (exec_active),
      .head_advance   (head_advance),
      .cfg_cmd_en     (cfg_cmd_en),
      .cfg_cmd_base   (cfg_cmd_base),
      .cfg_cmd_log    (cfg_cmd_log),
      .tail_entry     (cfg_cmd_tail[`SK_RING_OFF_W-1:ENTRY_SHIFT]),
      .cfg_cmd_head_wr(cfg_cmd_head_wr),
      .head_entry     (cfg_cmd_head[`SK_RING_OFF_W-1:ENTRY_SHIFT]),
      .head           (head),
      .cmd_valid      (cmd_valid),
      .cmd_pop        (cmd_pop),
      .cmd_data       (cmd_data),
      .cmd_error      (cmd_error),
      .pending        (fetch_pending),
      .m_ar_valid     (m_ar_valid),
      .m_ar_ready     (m_ar_ready),
      .m_ar_id        (m_ar_id),
      .m_ar_addr      (m_ar_addr),
      .m_ar_len       (m_ar_len),
      .mr_valid       (mr_valid),
      .mr_id          (mr_id),
      .mr_data        (mr_data),
      .mr_error       (mr_resp[1]),
      .mr_last        (mr_last)
  );

  sk_cmd_exec u_exec (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_cmd_en     (cfg_cmd_en),
      .cfg_halt_clr   (cfg_halt_clr),
      .run            (run),
      .exec_active    (exec_active),
      .head_advance   (head_advance),
      .cmd_valid      (cmd_valid),
      .cmd_pop        (cmd_pop),
      .cmd_data       (cmd_data),
      .cmd_error      (cmd_error),
      .inv_valid      (inv_valid),
      .inv_type       (inv_type),
      .inv_rid        (inv_rid),
      .inv_domain     (inv_domain),
      .inv_pasid      (inv_pasid),
      .inv_all_pasid  (inv_all_pasid),
      .inv_stage2     (inv_stage2),
      .inv_all_addr   (inv_all_addr),
      .inv_vpn        (inv_vpn),
      .inv_size       (inv_size),
      .inv_done_ctx   (inv_done_ctx),
      .inv_done_tlb   (inv_done_tlb),
      .inv_done_ptw   (inv_done_ptw),
      .fn_valid       (fn_valid),
      .fn_ready       (fn_ready),
      .fn_dma         (fn_dma),
      .fn_done        (fn_done),
      .ats_valid      (ats_valid),
      .ats_ready      (ats_ready),
      .ats_rid        (ats_rid),
      .ats_pasid_valid(ats_pasid_valid),
      .ats_pasid      (ats_pasid),
      .ats_addr       (ats_addr),
      .ats_size       (ats_size),
      .ats_busy       (ats_busy),
      .m_aw_valid     (m_aw_valid),
      .m_aw_ready     (m_aw_ready),
      .m_aw_addr      (m_aw_addr),
      .m_aw_data      (m_aw_data),
      .m_aw_strb      (m_aw_strb),
      .mb_valid       (mb_valid),
      .mb_id          (mb_id),
      .mb_error       (mb_resp[1]),
      .halt           (halt),
      .halt_type      (halt_type),
      .halt_reason    (halt_reason),
      .cw_irq         (cw_irq),
      .st_cmd_halted  (st_cmd_halted),
      .st_cw_count    (st_cw_count)
  );

  sk_cmd_ats u_ats (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_ats_timeout   (cfg_ats_timeout),
      .req_valid         (ats_valid),
      .req_ready         (ats_ready),
      .req_rid           (ats_rid),
      .req_pasid_valid   (ats_pasid_valid),
      .req_pasid         (ats_pasid),
      .req_addr          (ats_addr),
      .req_size          (ats_size),
      .busy              (ats_busy),
      .m_atsi_valid      (m_atsi_valid),
      .m_atsi_ready      (m_atsi_ready),
      .m_atsi_rid        (m_atsi_rid),
      .m_atsi_pasid_valid(m_atsi_pasid_valid),
      .m_atsi_pasid      (m_atsi_pasid),
      .m_atsi_addr       (m_atsi_addr),
      .m_atsi_size       (m_atsi_size),
      .m_atsi_itag       (m_atsi_itag),
      .s_atsc_valid      (s_atsc_valid),
      .s_atsc_ready      (s_atsc_ready),
      .s_atsc_rid        (s_atsc_rid),
      .s_atsc_itag       (s_atsc_itag),
      .ev_valid          (timeout_valid),
      .ev_ready          (!halt),
      .ev_rid            (timeout_rid),
      .ev_pasid_valid    (timeout_pasid_valid),
      .ev_pasid          (timeout_pasid),
      .ev_addr           (timeout_addr)
  );

  // event output, a halt goes first and its interrupt leaves with it
  reg                      ev_valid_reg;
  reg [`SK_EVT_TYPE_W-1:0] ev_type_reg;
  reg [  `SK_REASON_W-1:0] ev_reason_reg;
  reg [     `SK_RID_W-1:0] ev_rid_reg;
  reg                      ev_pasid_valid_reg;
  reg [   `SK_PASID_W-1:0] ev_pasid_reg;
  reg [      `SK_VA_W-1:0] ev_addr_reg;
  reg                      halt_irq_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ev_valid_reg       <= 1'b0;
      ev_type_reg        <= {`SK_EVT_TYPE_W{1'b0}};
      ev_reason_reg      <= {`SK_REASON_W{1'b0}};
      ev_rid_reg         <= {`SK_RID_W{1'b0}};
      ev_pasid_valid_reg <= 1'b0;
      ev_pasid_reg       <= {`SK_PASID_W{1'b0}};
      ev_addr_reg        <= {`SK_VA_W{1'b0}};
      halt_irq_reg       <= 1'b0;
    end else begin
      ev_valid_reg <= halt || timeout_valid;
      halt_irq_reg <= halt;
      if (halt) begin
        ev_type_reg        <= halt_type;
        ev_reason_reg      <= halt_reason;
        ev_rid_reg         <= {`SK_RID_W{1'b0}};
        ev_pasid_valid_reg <= 1'b0;
        ev_pasid_reg       <= {`SK_PASID_W{1'b0}};
        ev_addr_reg        <= {{OFF_PAD{1'b0}}, head};
      end else begin
        ev_type_reg        <= `SK_EVT_IOTLB_INV_TIMEOUT;
        ev_reason_reg      <= {`SK_REASON_W{1'b0}};
        ev_rid_reg         <= timeout_rid;
        ev_pasid_valid_reg <= timeout_pasid_valid;
        ev_pasid_reg       <= timeout_pasid;
        ev_addr_reg        <= timeout_addr;
      end
    end
  end

  assign ev_valid       = ev_valid_reg && rst_n;
  assign ev_type        = ev_type_reg;
  assign ev_reason      = ev_reason_reg;
  assign ev_rid         = ev_rid_reg;
  assign ev_pasid_valid = ev_pasid_valid_reg;
  assign ev_pasid       = ev_pasid_reg;
  assign ev_write       = 1'b0;
  assign ev_addr        = ev_addr_reg;
  assign halt_irq       = halt_irq_reg && rst_n;

  assign m_aw_id        = `SK_AXI_ID_CMD_WR;
  assign st_cmd_head    = head;
  assign st_cmd_busy    = exec_active || fetch_pending || (run && (head != cfg_cmd_tail));

endmodule
