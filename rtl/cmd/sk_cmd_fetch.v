`include "sk_defs.vh"

module sk_cmd_fetch #(
    parameter ENTRY_SHIFT = 4
) (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire                                  run,
    input  wire                                  exec_active,
    input  wire                                  head_advance,
    input  wire                                  cfg_cmd_en,
    input  wire [                 `SK_PPN_W-1:0] cfg_cmd_base,
    input  wire [            `SK_RING_LOG_W-1:0] cfg_cmd_log,
    input  wire [`SK_RING_OFF_W-ENTRY_SHIFT-1:0] tail_entry,
    input  wire                                  cfg_cmd_head_wr,
    input  wire [`SK_RING_OFF_W-ENTRY_SHIFT-1:0] head_entry,
    output wire [            `SK_RING_OFF_W-1:0] head,
    output wire                                  cmd_valid,
    input  wire                                  cmd_pop,
    output wire [                 `SK_CMD_W-1:0] cmd_data,
    output wire                                  cmd_error,
    output wire                                  pending,
    output wire                                  m_ar_valid,
    input  wire                                  m_ar_ready,
    output wire [              `SK_AXI_ID_W-1:0] m_ar_id,
    output wire [            `SK_AXI_ADDR_W-1:0] m_ar_addr,
    output wire [                           1:0] m_ar_len,
    input  wire                                  mr_valid,
    input  wire [              `SK_AXI_ID_W-1:0] mr_id,
    input  wire [            `SK_AXI_DATA_W-1:0] mr_data,
    input  wire                                  mr_error,
    input  wire                                  mr_last
);

  localparam ENT_W = `SK_RING_OFF_W - ENTRY_SHIFT;
  localparam PAGE_ENT_W = `SK_PAGE_4K - ENTRY_SHIFT;
  localparam PAGE_OFF_W = ENT_W - PAGE_ENT_W;
  localparam BASE_HI_W = `SK_PPN_W - PAGE_OFF_W;
  localparam DEPTH = 8;
  localparam PTR_W = 3;
  localparam CNT_W = PTR_W + 1;
  localparam BURST_MAX = 4;
  localparam BURST_W = 3;
  localparam SLOT_W = `SK_CMD_W + 1;

  // ring position
  reg [ENT_W-1:0] head_reg;
  reg [ENT_W-1:0] fetch_reg;
  wire [ENT_W-1:0] ent_mask = ~({ENT_W{1'b1}} << cfg_cmd_log);
  wire [ENT_W-1:0] head_inc = (head_reg + 1'b1) & ent_mask;
  wire [ENT_W-1:0] restart = exec_active ? head_inc : head_reg;

  // command buffer
  reg [SLOT_W-1:0] slot_reg[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [CNT_W-1:0] count_reg;
  reg [CNT_W-1:0] reserve_reg;
  reg drop_reg;

  // next burst, planned a cycle ahead
  reg plan_valid_reg;
  reg plan_room_reg;
  reg [BURST_W-1:0] plan_span_reg;
  reg [ENT_W-1:0] plan_next_reg;
  reg [`SK_AXI_ADDR_W-1:0] plan_addr_reg;

  // read request
  reg ar_valid_reg;
  reg burst_open_reg;
  reg [`SK_AXI_ADDR_W-1:0] ar_addr_reg;
  reg [1:0] ar_len_reg;

  wire beat = mr_valid && (mr_id == `SK_AXI_ID_CMD_RD);
  wire keep = beat && run && !drop_reg;
  wire pop = cmd_pop && (count_reg != {CNT_W{1'b0}});

  // burst size: entries available up to the next 64-byte boundary, which keeps
  // a burst inside one 4 KiB page and inside the ring. A burst waits until the
  // buffer has room for all of it. The plan is made from the fetch pointer of
  // the cycle before, and holds while the pointer stays, because the tail and
  // the room only grow meanwhile.
  wire [ENT_W-1:0] avail = (tail_entry - fetch_reg) & ent_mask;
  wire [BURST_W-1:0] avail_cap = (|avail[ENT_W-1:2]) ? BURST_MAX[BURST_W-1:0] : {1'b0, avail[1:0]};
  wire [BURST_W-1:0] to_boundary = BURST_MAX[BURST_W-1:0] - {1'b0, fetch_reg[1:0]};
  wire [CNT_W-1:0] room = DEPTH[CNT_W-1:0] - count_reg - reserve_reg;
  wire [BURST_W-1:0] span = (avail_cap < to_boundary) ? avail_cap : to_boundary;
  wire issue = run && !drop_reg && !ar_valid_reg && plan_valid_reg && plan_room_reg &&
      (plan_span_reg != {BURST_W{1'b0}});
  wire head_load = cfg_cmd_head_wr && !cfg_cmd_en;

  // ring page: the carry out of the low page bits picks the base or the base
  // plus one, which is kept in a register because the base only changes while
  // the ring is disabled
  reg [BASE_HI_W-1:0] base_inc_reg;
  always @(posedge clk) begin
    base_inc_reg <= cfg_cmd_base[`SK_PPN_W-1:PAGE_OFF_W] + 1'b1;
  end

  wire [PAGE_OFF_W:0] page_low = {1'b0, cfg_cmd_base[PAGE_OFF_W-1:0]} + {1'b0, fetch_reg[ENT_W-1:PAGE_ENT_W]};
  wire [BASE_HI_W-1:0] page_high = page_low[PAGE_OFF_W] ? base_inc_reg : cfg_cmd_base[`SK_PPN_W-1:PAGE_OFF_W];
  wire [`SK_PPN_W-1:0] page = {page_high, page_low[PAGE_OFF_W-1:0]};
  wire [`SK_AXI_ADDR_W-1:0] issue_addr = {page, fetch_reg[PAGE_ENT_W-1:0], {ENTRY_SHIFT{1'b0}}};
  wire [ENT_W-1:0] fetch_next = (fetch_reg + {{(ENT_W - BURST_W) {1'b0}}, span}) & ent_mask;

  // A last beat ends its burst even when it comes early, because the memory port cuts
  // such a burst short with an error. The next request is held back until then, so
  // only a request still waiting for its address handshake keeps beats reserved.
  wire [CNT_W-1:0] reserve_add = issue ? {1'b0, plan_span_reg} : {CNT_W{1'b0}};
  wire [CNT_W-1:0] reserve_waiting = ar_valid_reg ? {{(CNT_W - 2) {1'b0}}, ar_len_reg} + 1'b1 :
      {CNT_W{1'b0}};
  wire [CNT_W-1:0] reserve_next = (beat && mr_last) ? reserve_add + reserve_waiting :
      reserve_reg + reserve_add - {{(CNT_W - 1) {1'b0}}, beat};

  // head
  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg <= {ENT_W{1'b0}};
    end else if (head_load) begin
      head_reg <= head_entry & ent_mask;
    end else if (head_advance) begin
      head_reg <= head_inc;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      plan_valid_reg <= 1'b0;
    end else begin
      plan_valid_reg <= run && !issue && !head_load;
    end
  end

  always @(posedge clk) begin
    plan_room_reg <= (room >= {1'b0, span});
    plan_span_reg <= span;
    plan_next_reg <= fetch_next;
    plan_addr_reg <= issue_addr;
  end

  // fetch pointer and read request
  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_reg      <= {ENT_W{1'b0}};
      ar_valid_reg   <= 1'b0;
      burst_open_reg <= 1'b0;
      ar_addr_reg    <= {`SK_AXI_ADDR_W{1'b0}};
      ar_len_reg     <= 2'd0;
      reserve_reg    <= {CNT_W{1'b0}};
      drop_reg       <= 1'b0;
    end else begin
      reserve_reg <= reserve_next;
      if (m_ar_valid && m_ar_ready) begin
        ar_valid_reg   <= 1'b0;
        burst_open_reg <= 1'b1;
      end else if (beat && mr_last) begin
        burst_open_reg <= 1'b0;
      end
      if (head_load) begin
        fetch_reg <= head_entry & ent_mask;
      end else if (!run) begin
        fetch_reg <= restart;
      end else if (issue) begin
        fetch_reg    <= plan_next_reg;
        ar_valid_reg <= 1'b1;
        ar_addr_reg  <= plan_addr_reg;
        ar_len_reg   <= plan_span_reg[1:0] - 2'd1;
      end

      // beats of requests made before a flush are dropped
      if (!run) begin
        drop_reg <= (reserve_next != {CNT_W{1'b0}});
      end else if (reserve_next == {CNT_W{1'b0}}) begin
        drop_reg <= 1'b0;
      end
    end
  end

  // buffer
  always @(posedge clk) begin
    if (keep) begin
      slot_reg[wr_ptr_reg] <= {mr_error, mr_data};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {CNT_W{1'b0}};
    end else if (!run) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {CNT_W{1'b0}};
    end else begin
      if (keep) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (pop) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      count_reg <= count_reg + {{(CNT_W - 1) {1'b0}}, keep} - {{(CNT_W - 1) {1'b0}}, pop};
    end
  end

  assign head       = {head_reg, {ENTRY_SHIFT{1'b0}}};
  assign cmd_valid  = (count_reg != {CNT_W{1'b0}});
  assign cmd_data   = slot_reg[rd_ptr_reg][`SK_CMD_W-1:0];
  assign cmd_error  = slot_reg[rd_ptr_reg][`SK_CMD_W];
  assign pending    = (count_reg != {CNT_W{1'b0}}) || (reserve_reg != {CNT_W{1'b0}});
  assign m_ar_valid = ar_valid_reg && !burst_open_reg && rst_n;
  assign m_ar_id    = `SK_AXI_ID_CMD_RD;
  assign m_ar_addr  = ar_addr_reg;
  assign m_ar_len   = ar_len_reg;

endmodule
