`include "sk_defs.vh"

module sk_req_rsp #(
    parameter DEPTH  = 4,
    parameter ADDR_W = 2
) (
    input wire clk,
    input wire rst_n,

    input wire                  park_any,
    input wire [`SK_SLOT_W-1:0] park_slot,
    input wire [ `SK_TAG_W-1:0] park_tag,
    input wire [`SK_KIND_W-1:0] park_kind,
    input wire [  `SK_PA_W-1:0] park_addr,
    input wire                  park_abort,
    input wire [ `SK_PPN_W-1:0] park_ppn,
    input wire [`SK_SIZE_W-1:0] park_size,
    input wire                  park_read_ok,
    input wire                  park_write_ok,

    input wire                  r3_valid,
    input wire [`SK_SLOT_W-1:0] r3_slot,
    input wire [ `SK_TAG_W-1:0] r3_tag,
    input wire [`SK_KIND_W-1:0] r3_kind,
    input wire [  `SK_PA_W-1:0] r3_addr,
    input wire                  r3_abort,
    input wire [ `SK_PPN_W-1:0] r3_ppn,
    input wire [`SK_SIZE_W-1:0] r3_size,
    input wire                  r3_read_ok,
    input wire                  r3_write_ok,

    input wire                  r5_valid,
    input wire [`SK_SLOT_W-1:0] r5_slot,
    input wire [ `SK_TAG_W-1:0] r5_tag,
    input wire [`SK_KIND_W-1:0] r5_kind,
    input wire [  `SK_PA_W-1:0] r5_addr,
    input wire                  r5_abort,
    input wire [ `SK_PPN_W-1:0] r5_ppn,
    input wire [`SK_SIZE_W-1:0] r5_size,
    input wire                  r5_read_ok,
    input wire                  r5_write_ok,

    input wire [`SK_SLOTS-1:0] pred_wait_vec,

    output wire                  push_valid,
    output wire [`SK_SLOT_W-1:0] push_slot,

    output wire                  m_rsp_valid,
    input  wire                  m_rsp_ready,
    output wire [ `SK_TAG_W-1:0] m_rsp_tag,
    output wire                  m_rsp_status,
    output wire [  `SK_PA_W-1:0] m_rsp_addr,
    output wire [`SK_SIZE_W-1:0] m_rsp_size,
    output wire                  m_rsp_read_ok,
    output wire                  m_rsp_write_ok,

    output wire                  pop_valid,
    output wire [`SK_SLOT_W-1:0] pop_slot,
    output wire [ `SK_TAG_W-1:0] pop_tag,
    output wire                  pop_release
);

  localparam ENTRY_W = `SK_SLOT_W + `SK_TAG_W + 1 + `SK_PA_W + `SK_SIZE_W + 3;

  wire space;

  // one push a cycle: parked results first, then the older pipeline stage
  wire r3_go = r3_valid && !pred_wait_vec[r3_slot];
  wire r5_go = r5_valid && !pred_wait_vec[r5_slot];
  wire use_r5 = !park_any && r5_go;
  wire use_r3 = !park_any && !r5_go;

  assign push_valid = space && (park_any || r5_go || r3_go);

  reg [`SK_SLOT_W-1:0] sel_slot;
  reg [`SK_TAG_W-1:0] sel_tag;
  reg [`SK_KIND_W-1:0] sel_kind;
  reg [`SK_PA_W-1:0] sel_addr;
  reg sel_abort;
  reg [`SK_PPN_W-1:0] sel_ppn;
  reg [`SK_SIZE_W-1:0] sel_size;
  reg sel_read_ok;
  reg sel_write_ok;

  always @(*) begin
    sel_slot     = park_slot;
    sel_tag      = park_tag;
    sel_kind     = park_kind;
    sel_addr     = park_addr;
    sel_abort    = park_abort;
    sel_ppn      = park_ppn;
    sel_size     = park_size;
    sel_read_ok  = park_read_ok;
    sel_write_ok = park_write_ok;
    if (use_r5) begin
      sel_slot     = r5_slot;
      sel_tag      = r5_tag;
      sel_kind     = r5_kind;
      sel_addr     = r5_addr;
      sel_abort    = r5_abort;
      sel_ppn      = r5_ppn;
      sel_size     = r5_size;
      sel_read_ok  = r5_read_ok;
      sel_write_ok = r5_write_ok;
    end else if (use_r3) begin
      sel_slot     = r3_slot;
      sel_tag      = r3_tag;
      sel_kind     = r3_kind;
      sel_addr     = r3_addr;
      sel_abort    = r3_abort;
      sel_ppn      = r3_ppn;
      sel_size     = r3_size;
      sel_read_ok  = r3_read_ok;
      sel_write_ok = r3_write_ok;
    end
  end

  // response fields: page offset bits come from the request address
  reg [`SK_PA_W-1:0] page_mask;
  integer k;
  always @(*) begin
    for (k = 0; k < `SK_PA_W; k = k + 1) begin
      page_mask[k] = k < sel_size;
    end
  end

  wire sel_ats = sel_kind == `SK_KIND_ATS;
  wire ats_grant = sel_read_ok || sel_write_ok;
  wire [`SK_PA_W-1:0] page_base = {sel_ppn, {`SK_PAGE_4K{1'b0}}} & ~page_mask;

  reg [`SK_PA_W-1:0] out_addr;
  reg [`SK_SIZE_W-1:0] out_size;
  always @(*) begin
    out_addr = {`SK_PA_W{1'b0}};
    out_size = `SK_PAGE_4K;
    if (!sel_abort) begin
      if (!sel_ats) begin
        out_addr = page_base | (sel_addr & page_mask);
      end else if (ats_grant) begin
        out_addr = page_base;
        out_size = sel_size;
      end
    end
  end

  wire out_release = !sel_abort && !sel_ats;
  wire [ENTRY_W-1:0] push_data = {
    sel_slot,
    sel_tag,
    sel_abort ? `SK_RSP_ABORT : `SK_RSP_OK,
    out_addr,
    out_size,
    sel_read_ok && !sel_abort,
    sel_write_ok && !sel_abort,
    out_release
  };

  wire fifo_valid;
  wire [ENTRY_W-1:0] pop_data;
  // fullness comes from s_ready, the count is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ADDR_W:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  sk_fifo #(
      .WIDTH (ENTRY_W),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(push_valid),
      .s_ready(space),
      .s_data (push_data),
      .m_valid(fifo_valid),
      .m_ready(m_rsp_ready),
      .m_data (pop_data),
      .count  (fifo_count)
  );

  assign push_slot = sel_slot;

  assign m_rsp_valid = fifo_valid;
  assign {pop_slot, m_rsp_tag, m_rsp_status, m_rsp_addr, m_rsp_size, m_rsp_read_ok, m_rsp_write_ok, pop_release} = pop_data;
  assign pop_valid = m_rsp_valid && m_rsp_ready;
  assign pop_tag = m_rsp_tag;

endmodule
