`include "sk_irm_defs.vh"

module sk_irm_csr_axi_sva (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       fetch_ar_valid,
    input logic                       fetch_ar_ready,
    input logic [   `IRM_PA_W-1:0]    fetch_ar_addr,
    input logic                       cmd_ar_valid,
    input logic                       cmd_ar_ready,
    input logic                       cmd_aw_valid,
    input logic                       cmd_aw_ready,
    input logic                       eng_aw_valid,
    input logic                       eng_aw_ready,
    input logic                       log_aw_valid,
    input logic                       log_aw_ready,
    input logic [  `IRM_AXI_ID_W-1:0] m_axi_awid,
    input logic [`IRM_AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [    `IRM_ATOP_W-1:0] m_axi_awatop,
    input logic                       m_axi_awvalid,
    input logic                       m_axi_awready,
    input logic [`IRM_AXI_DATA_W-1:0] m_axi_wdata,
    input logic [`IRM_AXI_STRB_W-1:0] m_axi_wstrb,
    input logic                       m_axi_wvalid,
    input logic                       m_axi_wready,
    input logic [  `IRM_AXI_ID_W-1:0] m_axi_arid,
    input logic [`IRM_AXI_ADDR_W-1:0] m_axi_araddr,
    input logic                       m_axi_arvalid,
    input logic                       m_axi_arready,
    input logic [               31:0] read_open_reg,
    input logic [               31:0] write_open_reg
);

  // master channels hold until the handshake
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(m_axi_arid) &&
      $stable(m_axi_araddr));
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(m_axi_awid) &&
      $stable(m_axi_awaddr) && $stable(m_axi_awatop));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(m_axi_wdata) &&
      $stable(m_axi_wstrb));

  // one transaction per id
  a_ar_id_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && m_axi_arready |-> !read_open_reg[m_axi_arid]);
  a_aw_id_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && m_axi_awready |-> !write_open_reg[m_axi_awid]);

  // atomics only from the posting engines
  a_atop_engine :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && (m_axi_awatop != `IRM_ATOP_NONE) |-> (m_axi_awid < 5'd16));
  a_atop_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> (m_axi_awatop == `IRM_ATOP_NONE) ||
      (m_axi_awatop == `IRM_ATOP_STORE_SET) || (m_axi_awatop == `IRM_ATOP_LOAD_SET));

  // source channels hold until granted
  a_fetch_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_ar_valid && !fetch_ar_ready |=> fetch_ar_valid && $stable(fetch_ar_addr));
  a_cmd_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_ar_valid && !cmd_ar_ready |=> cmd_ar_valid);
  a_cmd_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_aw_valid && !cmd_aw_ready |=> cmd_aw_valid);
  a_eng_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_aw_valid && !eng_aw_ready |=> eng_aw_valid);
  a_log_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_aw_valid && !log_aw_ready |=> log_aw_valid);

  // one grant per channel
  a_one_read_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(fetch_ar_ready && cmd_ar_ready));
  a_one_write_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({eng_aw_ready, cmd_aw_ready, log_aw_ready}));

endmodule

module sk_irm_csr_sva (
    input logic clk,
    input logic rst_n,
    input logic s_apb_psel,
    input logic s_apb_penable,
    input logic s_apb_pslverr,
    input logic cfg_cmd_en,
    input logic st_cmd_busy,
    input logic cfg_cmd_head_write,
    input logic cfg_log_en,
    input logic cfg_log_tail_write,
    input logic [`IRM_KIND_W-1:0] cfg_msg_kind
);

  // pslverr only in the access phase
  a_pslverr_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_pslverr |-> s_apb_psel && s_apb_penable);

  // protected index writes
  a_head_write_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_cmd_head_write |-> !cfg_cmd_en && !st_cmd_busy);
  a_tail_write_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_log_tail_write |-> !cfg_log_en);

  // own message kind
  a_msg_kind_legal :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_msg_kind != `IRM_KIND_RSVD);

endmodule

bind sk_irm_csr_axi sk_irm_csr_axi_sva u_sk_irm_csr_axi_sva (.*);
bind sk_irm_csr sk_irm_csr_sva u_sk_irm_csr_sva (.*);
