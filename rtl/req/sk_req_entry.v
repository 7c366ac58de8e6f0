`include "sk_defs.vh"

module sk_req_entry (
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

    input wire mnt_valid,
    input wire mnt_scan,
    input wire inv_window,

    input wire [   `SK_SLOTS-1:0] free_vec,
    input wire [   `SK_SLOTS-1:0] replay_cand,
    input wire [   `SK_SLOTS-1:0] replay_sel,
    input wire [  `SK_SLOT_W-1:0] replay_slot,
    input wire                    replay_any,
    input wire [   `SK_TAG_W-1:0] replay_tag,
    input wire [   `SK_RID_W-1:0] replay_rid,
    input wire                    replay_pasid_valid,
    input wire [ `SK_PASID_W-1:0] replay_pasid,
    input wire [    `SK_VA_W-1:0] replay_addr,
    input wire [   `SK_LEN_W-1:0] replay_len,
    input wire                    replay_write,
    input wire [  `SK_KIND_W-1:0] replay_kind,
    input wire                    replay_cbuf_valid,
    input wire [  `SK_CBUF_W-1:0] replay_cbuf,
    input wire                    replay_rsv_valid,
    input wire [`SK_WALKER_W-1:0] replay_rsv_walker,
    input wire                    replay_avail,

    output wire [ `SK_SLOTS-1:0] replay_grant,
    output wire                  alloc_valid,
    output wire [`SK_SLOT_W-1:0] alloc_slot,

    output wire [    `SK_OP_W-1:0] p1_op,
    output wire [  `SK_SLOT_W-1:0] p1_slot,
    output wire                    p1_cbuf_valid,
    output wire [  `SK_CBUF_W-1:0] p1_cbuf,
    output wire [   `SK_RID_W-1:0] p1_rid,
    output wire                    p1_pasid_valid,
    output wire [ `SK_PASID_W-1:0] p1_pasid,
    output wire [    `SK_VA_W-1:0] p1_addr,
    output wire                    p1_write,
    output wire [  `SK_KIND_W-1:0] p1_kind,
    output wire                    p1_new,
    output wire [   `SK_TAG_W-1:0] p1_tag,
    output wire [   `SK_LEN_W-1:0] p1_len,
    output wire                    p1_rsv_valid,
    output wire [`SK_WALKER_W-1:0] p1_rsv_walker,
    output wire                    p1_avail,
    output wire                    p1_stale
);

  reg ready_reg;
  reg [`SK_SLOT_W-1:0] alloc_slot_reg;

  reg [`SK_OP_W-1:0] op_reg;
  reg [`SK_SLOT_W-1:0] slot_reg;
  reg cbuf_valid_reg;
  reg [`SK_CBUF_W-1:0] cbuf_reg;
  reg [`SK_RID_W-1:0] rid_reg;
  reg pasid_valid_reg;
  reg [`SK_PASID_W-1:0] pasid_reg;
  reg [`SK_VA_W-1:0] addr_reg;
  reg write_reg;
  reg [`SK_KIND_W-1:0] kind_reg;
  reg new_reg;
  reg [`SK_TAG_W-1:0] tag_reg;
  reg [`SK_LEN_W-1:0] len_reg;
  reg rsv_valid_reg;
  reg [`SK_WALKER_W-1:0] rsv_walker_reg;
  reg avail_reg;
  reg stale_reg;

  // arbitration: a ready request owns the cycle, then maintenance, then replays
  wire req_go = s_req_valid && s_req_ready;
  wire mnt_in_p1 = op_reg == `SK_OP_FILL || op_reg == `SK_OP_SCAN;
  wire mnt_ok = mnt_valid && !mnt_in_p1;
  wire mnt_go = !req_go && mnt_ok;
  wire replay_go = !req_go && !mnt_ok && replay_any;

  assign replay_grant = replay_sel & {`SK_SLOTS{replay_go}};
  assign alloc_valid  = req_go;
  assign alloc_slot   = alloc_slot_reg;

  // both outcomes of the handshake are prepared from registers and picked by
  // it last, so the request port reaches only the final multiplexers
  reg [`SK_SLOTS-1:0] current;
  integer k;
  always @(*) begin
    for (k = 0; k < `SK_SLOTS; k = k + 1) begin
      current[k] = alloc_slot_reg == k[`SK_SLOT_W-1:0];
    end
  end

  wire [ `SK_SLOTS-1:0] free_other = free_vec & ~current;
  wire [ `SK_SLOTS-1:0] first_any;
  wire [ `SK_SLOTS-1:0] first_other;
  wire [`SK_SLOT_W-1:0] slot_any;
  wire [`SK_SLOT_W-1:0] slot_other;

  sk_lowest_one #(
      .N(`SK_SLOTS)
  ) u_any_lowest (
      .bits  (free_vec),
      .lowest(first_any)
  );

  sk_lowest_one #(
      .N(`SK_SLOTS)
  ) u_other_lowest (
      .bits  (free_other),
      .lowest(first_other)
  );

  sk_req_encode u_any_encode (
      .onehot(first_any),
      .index (slot_any)
  );

  sk_req_encode u_other_encode (
      .onehot(first_other),
      .index (slot_other)
  );

  wire [`SK_SLOT_W-1:0] free_slot = req_go ? slot_other : slot_any;
  wire free_next = req_go ? |free_other : |free_vec;

  // the grant register of sk_tlb still shows the granted operation in the
  // cycle after a grant, so maintenance is predicted only when it waited
  wire mnt_next = mnt_ok && req_go;
  wire replay_more = |(replay_cand & ~replay_sel);
  wire replay_next = replay_go ? replay_more : replay_any;
  wire ready_next = free_next && !mnt_next && !replay_next;

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg      <= 1'b0;
      alloc_slot_reg <= {`SK_SLOT_W{1'b0}};
      op_reg         <= `SK_OP_NONE;
      new_reg        <= 1'b0;
      cbuf_valid_reg <= 1'b0;
      rsv_valid_reg  <= 1'b0;
      avail_reg      <= 1'b0;
      stale_reg      <= 1'b0;
    end else begin
      ready_reg      <= ready_next;
      alloc_slot_reg <= free_slot;
      stale_reg      <= inv_window;
      if (req_go) begin
        op_reg         <= `SK_OP_LOOKUP;
        new_reg        <= 1'b1;
        cbuf_valid_reg <= 1'b0;
        rsv_valid_reg  <= 1'b0;
        avail_reg      <= 1'b0;
      end else if (mnt_go) begin
        op_reg         <= mnt_scan ? `SK_OP_SCAN : `SK_OP_FILL;
        new_reg        <= 1'b0;
        cbuf_valid_reg <= 1'b0;
        rsv_valid_reg  <= 1'b0;
        avail_reg      <= 1'b0;
      end else if (replay_go) begin
        op_reg         <= `SK_OP_LOOKUP;
        new_reg        <= 1'b0;
        cbuf_valid_reg <= replay_cbuf_valid;
        rsv_valid_reg  <= replay_rsv_valid;
        avail_reg      <= replay_avail;
      end else begin
        op_reg         <= `SK_OP_NONE;
        new_reg        <= 1'b0;
        cbuf_valid_reg <= 1'b0;
        rsv_valid_reg  <= 1'b0;
        avail_reg      <= 1'b0;
      end
    end
  end

  // request fields, from the port or the replayed slot
  always @(posedge clk) begin
    if (req_go) begin
      slot_reg        <= alloc_slot_reg;
      rid_reg         <= s_req_rid;
      pasid_valid_reg <= s_req_pasid_valid;
      pasid_reg       <= s_req_pasid;
      addr_reg        <= s_req_addr;
      write_reg       <= s_req_write;
      kind_reg        <= s_req_kind;
      tag_reg         <= s_req_tag;
      len_reg         <= s_req_len;
    end else if (replay_go) begin
      slot_reg        <= replay_slot;
      rid_reg         <= replay_rid;
      pasid_valid_reg <= replay_pasid_valid;
      pasid_reg       <= replay_pasid;
      addr_reg        <= replay_addr;
      write_reg       <= replay_write;
      kind_reg        <= replay_kind;
      tag_reg         <= replay_tag;
      len_reg         <= replay_len;
      cbuf_reg        <= replay_cbuf;
      rsv_walker_reg  <= replay_rsv_walker;
    end
  end

  assign s_req_ready = ready_reg;

  assign p1_op = op_reg;
  assign p1_slot = slot_reg;
  assign p1_cbuf_valid = cbuf_valid_reg;
  assign p1_cbuf = cbuf_reg;
  assign p1_rid = rid_reg;
  assign p1_pasid_valid = pasid_valid_reg;
  assign p1_pasid = pasid_reg;
  assign p1_addr = addr_reg;
  assign p1_write = write_reg;
  assign p1_kind = kind_reg;
  assign p1_new = new_reg;
  assign p1_tag = tag_reg;
  assign p1_len = len_reg;
  assign p1_rsv_valid = rsv_valid_reg;
  assign p1_rsv_walker = rsv_walker_reg;
  assign p1_avail = avail_reg;
  assign p1_stale = stale_reg;

endmodule
