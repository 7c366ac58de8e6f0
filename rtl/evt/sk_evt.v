`include "sk_defs.vh"

module sk_evt (
    input wire clk,
    input wire rst_n,
    input wire ev0_valid,
    input wire [`SK_EVT_TYPE_W-1:0] ev0_type,
    input wire [`SK_REASON_W-1:0] ev0_reason,
    input wire [`SK_RID_W-1:0] ev0_rid,
    input wire ev0_pasid_valid,
    input wire [`SK_PASID_W-1:0] ev0_pasid,
    input wire ev0_write,
    input wire [`SK_VA_W-1:0] ev0_addr,
    input wire ev1_valid,
    input wire [`SK_EVT_TYPE_W-1:0] ev1_type,
    input wire [`SK_REASON_W-1:0] ev1_reason,
    input wire [`SK_RID_W-1:0] ev1_rid,
    input wire ev1_pasid_valid,
    input wire [`SK_PASID_W-1:0] ev1_pasid,
    input wire ev1_write,
    input wire [`SK_VA_W-1:0] ev1_addr,
    input wire cw_irq,
    input wire halt_irq,
    output wire m_aw_valid,
    input wire m_aw_ready,
    output wire [`SK_AXI_ID_W-1:0] m_aw_id,
    output wire [`SK_AXI_ADDR_W-1:0] m_aw_addr,
    output wire [`SK_AXI_DATA_W-1:0] m_aw_data,
    output wire [`SK_AXI_STRB_W-1:0] m_aw_strb,
    input wire mb_valid,
    input wire [`SK_AXI_ID_W-1:0] mb_id,
    input wire [1:0] mb_resp,
    input wire cfg_evt_en,
    input wire [`SK_PPN_W-1:0] cfg_evt_base,
    input wire [`SK_RING_LOG_W-1:0] cfg_evt_log,
    input wire [`SK_RING_OFF_W-1:0] cfg_evt_head,
    input wire cfg_evt_tail_wr,
    input wire [`SK_RING_OFF_W-1:0] cfg_evt_tail,
    input wire cfg_msi_en,
    input wire [`SK_PA_W-1:0] cfg_msi_addr,
    input wire [31:0] cfg_msi_data,
    input wire [`SK_IRQ_W-1:0] cfg_irq_en,
    input wire [`SK_IRQ_W-1:0] cfg_irq_clr,
    input wire cfg_ovf_clr,
    input wire cfg_err_clr,
    input wire cfg_drop_clr,
    output wire [`SK_RING_OFF_W-1:0] st_evt_tail,
    output wire [`SK_IRQ_W-1:0] st_irq_status,
    output wire st_evt_overflow,
    output wire st_evt_error,
    output wire [31:0] st_drop_count,
    output wire irq
);

  localparam ENTRY_SHIFT = 4;
  localparam ENT_W = `SK_RING_OFF_W - ENTRY_SHIFT;

  // okay and exclusive okay are not told apart, ring offsets are whole entries
  wire unused = &{1'b0, mb_resp[0], cfg_evt_head[ENTRY_SHIFT-1:0], cfg_evt_tail[ENTRY_SHIFT-1:0]};

  wire event_valid;
  wire event_ready;
  wire [`SK_AXI_ADDR_W-1:0] event_addr;
  wire [`SK_AXI_DATA_W-1:0] event_data;
  wire msi_valid;
  wire msi_ready;
  wire [`SK_AXI_ADDR_W-1:0] msi_addr;
  wire [`SK_AXI_DATA_W-1:0] msi_data;
  wire [`SK_AXI_STRB_W-1:0] msi_strb;
  wire written;
  wire dropped;
  wire halt_set;
  wire halt_clear;
  wire [ENT_W-1:0] tail;

  sk_evt_queue #(
      .ENTRY_SHIFT(ENTRY_SHIFT)
  ) u_queue (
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
      .halt_irq       (halt_irq),
      .cfg_evt_en     (cfg_evt_en),
      .cfg_evt_base   (cfg_evt_base),
      .cfg_evt_log    (cfg_evt_log),
      .head_entry     (cfg_evt_head[`SK_RING_OFF_W-1:ENTRY_SHIFT]),
      .tail_load      (cfg_evt_tail_wr),
      .tail_value     (cfg_evt_tail[`SK_RING_OFF_W-1:ENTRY_SHIFT]),
      .cfg_ovf_clr    (cfg_ovf_clr),
      .cfg_err_clr    (cfg_err_clr),
      .cfg_drop_clr   (cfg_drop_clr),
      .aw_valid       (event_valid),
      .aw_ready       (event_ready),
      .aw_addr        (event_addr),
      .aw_data        (event_data),
      .mb_valid       (mb_valid),
      .mb_id          (mb_id),
      .mb_error       (mb_resp[1]),
      .written        (written),
      .dropped        (dropped),
      .halt_set       (halt_set),
      .halt_clear     (halt_clear),
      .tail           (tail),
      .st_evt_overflow(st_evt_overflow),
      .st_evt_error   (st_evt_error),
      .st_drop_count  (st_drop_count)
  );

  sk_evt_irq u_irq (
      .clk          (clk),
      .rst_n        (rst_n),
      .written      (written),
      .dropped      (dropped),
      .cw_irq       (cw_irq),
      .halt_set     (halt_set),
      .halt_clear   (halt_clear),
      .cfg_msi_en   (cfg_msi_en),
      .cfg_msi_addr (cfg_msi_addr),
      .cfg_msi_data (cfg_msi_data),
      .cfg_irq_en   (cfg_irq_en),
      .cfg_irq_clr  (cfg_irq_clr),
      .msi_valid    (msi_valid),
      .msi_ready    (msi_ready),
      .msi_addr     (msi_addr),
      .msi_data     (msi_data),
      .msi_strb     (msi_strb),
      .mb_valid     (mb_valid),
      .mb_id        (mb_id),
      .st_irq_status(st_irq_status),
      .irq          (irq)
  );

  // write port, a message goes ahead of the next event
  reg                       aw_valid_reg;
  reg  [  `SK_AXI_ID_W-1:0] aw_id_reg;
  reg  [`SK_AXI_ADDR_W-1:0] aw_addr_reg;
  reg  [`SK_AXI_DATA_W-1:0] aw_data_reg;
  reg  [`SK_AXI_STRB_W-1:0] aw_strb_reg;

  wire                      aw_free = !aw_valid_reg || m_aw_ready;
  assign msi_ready   = aw_free;
  assign event_ready = aw_free && !msi_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_valid_reg <= 1'b0;
      aw_id_reg    <= {`SK_AXI_ID_W{1'b0}};
      aw_addr_reg  <= {`SK_AXI_ADDR_W{1'b0}};
      aw_data_reg  <= {`SK_AXI_DATA_W{1'b0}};
      aw_strb_reg  <= {`SK_AXI_STRB_W{1'b0}};
    end else if (aw_free) begin
      aw_valid_reg <= msi_valid || event_valid;
      if (msi_valid) begin
        aw_id_reg   <= `SK_AXI_ID_MSI_WR;
        aw_addr_reg <= msi_addr;
        aw_data_reg <= msi_data;
        aw_strb_reg <= msi_strb;
      end else begin
        aw_id_reg   <= `SK_AXI_ID_EVT_WR;
        aw_addr_reg <= event_addr;
        aw_data_reg <= event_data;
        aw_strb_reg <= {`SK_AXI_STRB_W{1'b1}};
      end
    end
  end

  assign m_aw_valid  = aw_valid_reg && rst_n;
  assign m_aw_id     = aw_id_reg;
  assign m_aw_addr   = aw_addr_reg;
  assign m_aw_data   = aw_data_reg;
  assign m_aw_strb   = aw_strb_reg;
  assign st_evt_tail = {tail, {ENTRY_SHIFT{1'b0}}};

endmodule
