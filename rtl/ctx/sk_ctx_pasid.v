`include "sk_defs.vh"

module sk_ctx_pasid (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    pc_req_valid,
    output wire                    pc_req_ready,
    input  wire [`SK_WALKER_W-1:0] pc_req_walker,
    input  wire [   `SK_RID_W-1:0] pc_req_rid,
    input  wire [   `SK_DOM_W-1:0] pc_req_domain,
    input  wire [ `SK_PASID_W-1:0] pc_req_pasid,
    input  wire [   `SK_PPN_W-1:0] pc_req_pt_ptr,
    output wire                    pc_rsp_valid,
    output wire [`SK_WALKER_W-1:0] pc_rsp_walker,
    output wire [    `SK_ST_W-1:0] pc_rsp_status,
    output wire [`SK_REASON_W-1:0] pc_rsp_reason,
    output wire [   `SK_PPN_W-1:0] pc_rsp_root,
    output wire [ `SK_DEPTH_W-1:0] pc_rsp_depth,
    output wire                    pc_rsp_root_spa_valid,
    output wire [   `SK_PPN_W-1:0] pc_rsp_root_spa,
    input  wire                    pc_upd_valid,
    input  wire [   `SK_RID_W-1:0] pc_upd_rid,
    input  wire [ `SK_PASID_W-1:0] pc_upd_pasid,
    input  wire [   `SK_PPN_W-1:0] pc_upd_root_spa,
    input  wire                    inv_valid,
    input  wire                    inv_req,
    input  wire                    inv_by_rid,
    input  wire [   `SK_RID_W-1:0] inv_rid,
    input  wire [   `SK_DOM_W-1:0] inv_domain,
    output wire                    inv_ack,
    output wire [             1:0] pc_inflight,
    input  wire                    pc_room,
    output wire                    pm_valid,
    output wire [`SK_WALKER_W-1:0] pm_walker,
    output wire [   `SK_RID_W-1:0] pm_rid,
    output wire [   `SK_DOM_W-1:0] pm_domain,
    output wire [ `SK_PASID_W-1:0] pm_pasid,
    output wire [   `SK_PPN_W-1:0] pm_pt_ptr,
    input  wire                    pf_valid,
    output wire                    pf_take,
    input  wire [  `SK_CBUF_W-1:0] pf_buf,
    input  wire [   `SK_RID_W-1:0] pf_rid,
    input  wire [   `SK_DOM_W-1:0] pf_domain,
    input  wire [ `SK_PASID_W-1:0] pf_pasid,
    input  wire [   `SK_PPN_W-1:0] pf_root,
    input  wire [ `SK_DEPTH_W-1:0] pf_depth,
    output wire                    pf_passed,
    output wire [  `SK_CBUF_W-1:0] pf_passed_buf,
    output wire                    dl_allow,
    input  wire                    dl_pending,
    input  wire                    dl_valid,
    input  wire [`SK_WALKER_W-1:0] dl_walker,
    input  wire [    `SK_ST_W-1:0] dl_status,
    input  wire [`SK_REASON_W-1:0] dl_reason,
    input  wire [   `SK_PPN_W-1:0] dl_root,
    input  wire [ `SK_DEPTH_W-1:0] dl_depth
);

  localparam ENTRIES = 128;
  localparam INDEX_W = 7;
  localparam RAM_W = 64;
  localparam UPD_W = `SK_RID_W + `SK_PASID_W + `SK_PPN_W;
  localparam UPD_DEPTH = 4;
  localparam UPD_ADDR_W = 2;
  localparam ROOT_W = `SK_PPN_W + `SK_DEPTH_W;
  localparam SPA_W = `SK_PPN_W + 1;

  // operations through the pipeline
  localparam [1:0] OP_LOOKUP = 2'd0;
  localparam [1:0] OP_UPDATE = 2'd1;
  localparam [1:0] OP_FILL = 2'd2;
  localparam [1:0] OP_INV = 2'd3;

  // tags
  reg [ENTRIES-1:0] valid_reg;
  reg [`SK_RID_W-1:0] rid_reg[0:ENTRIES-1];
  reg [`SK_PASID_W-1:0] pasid_reg[0:ENTRIES-1];
  reg [`SK_DOM_W-1:0] domain_reg[0:ENTRIES-1];
  reg [INDEX_W-1:0] victim_reg;
  reg inv_issued_reg;

  // stage 1
  reg s1_valid_reg;
  reg [1:0] s1_op_reg;
  reg [`SK_WALKER_W-1:0] s1_walker_reg;
  reg [`SK_RID_W-1:0] s1_rid_reg;
  reg [`SK_PASID_W-1:0] s1_pasid_reg;
  reg [`SK_DOM_W-1:0] s1_domain_reg;
  reg [`SK_PPN_W-1:0] s1_ppn_reg;
  reg [`SK_DEPTH_W-1:0] s1_depth_reg;
  reg [`SK_CBUF_W-1:0] s1_buf_reg;
  reg s1_by_rid_reg;

  // stage 2
  reg s2_valid_reg;
  reg [1:0] s2_op_reg;
  reg [ENTRIES-1:0] s2_hit_vec_reg;
  reg s2_hit_reg;
  reg s2_write_reg;
  reg [INDEX_W-1:0] s2_victim_reg;
  reg [`SK_WALKER_W-1:0] s2_walker_reg;
  reg [`SK_RID_W-1:0] s2_rid_reg;
  reg [`SK_PASID_W-1:0] s2_pasid_reg;
  reg [`SK_DOM_W-1:0] s2_domain_reg;
  reg [`SK_PPN_W-1:0] s2_ppn_reg;
  reg [`SK_DEPTH_W-1:0] s2_depth_reg;

  // stage 3
  reg s3_valid_reg;
  reg [`SK_WALKER_W-1:0] s3_walker_reg;

  integer i;

  // root updates wait in a small queue that an invalidation empties, and an
  // update that finds it full is dropped because it only saves a stage-2 walk
  reg [UPD_W-1:0] upd_mem_reg[0:UPD_DEPTH-1];
  reg [UPD_ADDR_W-1:0] upd_wr_reg;
  reg [UPD_ADDR_W-1:0] upd_rd_reg;
  reg [UPD_ADDR_W:0] upd_count_reg;
  wire sel_upd;
  wire upd_valid = (upd_count_reg != {(UPD_ADDR_W + 1) {1'b0}});
  wire upd_push = pc_upd_valid && !inv_valid && (upd_count_reg != UPD_DEPTH[UPD_ADDR_W:0]);
  wire [UPD_W-1:0] upd_data = upd_mem_reg[upd_rd_reg];

  always @(posedge clk) begin
    if (!rst_n || inv_valid) begin
      upd_wr_reg    <= {UPD_ADDR_W{1'b0}};
      upd_rd_reg    <= {UPD_ADDR_W{1'b0}};
      upd_count_reg <= {(UPD_ADDR_W + 1) {1'b0}};
    end else begin
      if (upd_push) begin
        upd_wr_reg <= upd_wr_reg + 1'b1;
      end
      if (sel_upd) begin
        upd_rd_reg <= upd_rd_reg + 1'b1;
      end
      upd_count_reg <= upd_count_reg + {{UPD_ADDR_W{1'b0}}, upd_push} -
          {{UPD_ADDR_W{1'b0}}, sel_upd};
    end
  end

  always @(posedge clk) begin
    if (upd_push) begin
      upd_mem_reg[upd_wr_reg] <= {pc_upd_rid, pc_upd_pasid, pc_upd_root_spa};
    end
  end

  // entry select: invalidation, fill, update, request
  wire sel_inv = inv_req && !inv_issued_reg;
  wire sel_fill = !sel_inv && pf_valid && !inv_valid;
  assign sel_upd = !sel_inv && !sel_fill && upd_valid && !inv_valid;

  assign pc_req_ready = !sel_inv && !(pf_valid && !inv_valid) && !upd_valid && pc_room &&
      !dl_pending;

  wire sel_req = pc_req_valid && pc_req_ready;

  assign pf_take = sel_fill;

  always @(posedge clk) begin
    if (!rst_n) begin
      inv_issued_reg <= 1'b0;
      s1_valid_reg   <= 1'b0;
    end else begin
      if (sel_inv) begin
        inv_issued_reg <= 1'b1;
      end else if (!inv_req) begin
        inv_issued_reg <= 1'b0;
      end
      s1_valid_reg <= sel_inv || sel_fill || sel_upd || sel_req;
    end
  end

  always @(posedge clk) begin
    s1_by_rid_reg <= inv_by_rid;
    s1_buf_reg    <= pf_buf;
    s1_walker_reg <= pc_req_walker;
    if (sel_inv) begin
      s1_op_reg     <= OP_INV;
      s1_rid_reg    <= inv_rid;
      s1_domain_reg <= inv_domain;
    end else if (sel_fill) begin
      s1_op_reg     <= OP_FILL;
      s1_rid_reg    <= pf_rid;
      s1_pasid_reg  <= pf_pasid;
      s1_domain_reg <= pf_domain;
      s1_ppn_reg    <= pf_root;
      s1_depth_reg  <= pf_depth;
    end else if (sel_upd) begin
      s1_op_reg    <= OP_UPDATE;
      s1_rid_reg   <= upd_data[UPD_W-1-:`SK_RID_W];
      s1_pasid_reg <= upd_data[`SK_PPN_W+:`SK_PASID_W];
      s1_ppn_reg   <= upd_data[`SK_PPN_W-1:0];
    end else begin
      s1_op_reg     <= OP_LOOKUP;
      s1_rid_reg    <= pc_req_rid;
      s1_pasid_reg  <= pc_req_pasid;
      s1_domain_reg <= pc_req_domain;
      s1_ppn_reg    <= pc_req_pt_ptr;
    end
  end

  // stage 1 compare
  reg [ENTRIES-1:0] rid_eq;
  reg [ENTRIES-1:0] hit_vec;
  reg [ENTRIES-1:0] clear_vec;

  always @(*) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      rid_eq[i]    = (rid_reg[i] == s1_rid_reg);
      hit_vec[i]   = valid_reg[i] && rid_eq[i] && (pasid_reg[i] == s1_pasid_reg);
      clear_vec[i] = s1_by_rid_reg ? rid_eq[i] : (domain_reg[i] == s1_domain_reg);
    end
  end

  wire s1_hit = |hit_vec;
  wire s1_inv = s1_valid_reg && (s1_op_reg == OP_INV);
  wire s1_fill = s1_valid_reg && (s1_op_reg == OP_FILL);

  // a fill never finds its key present: a lookup that missed before the fill joins the
  // fetch buffer, which is held until the fill has passed this stage
  wire fill_write = s1_fill && !inv_valid;

  assign inv_ack       = s1_inv;
  assign pf_passed     = s1_fill;
  assign pf_passed_buf = s1_buf_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg  <= {ENTRIES{1'b0}};
      victim_reg <= {INDEX_W{1'b0}};
    end else begin
      if (s1_inv) begin
        valid_reg <= valid_reg & ~clear_vec;
      end
      if (fill_write) begin
        valid_reg[victim_reg] <= 1'b1;
        victim_reg <= victim_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (fill_write) begin
      rid_reg[victim_reg]    <= s1_rid_reg;
      pasid_reg[victim_reg]  <= s1_pasid_reg;
      domain_reg[victim_reg] <= s1_domain_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    s2_op_reg      <= s1_op_reg;
    s2_hit_vec_reg <= hit_vec;
    s2_hit_reg     <= s1_hit;
    s2_write_reg   <= fill_write;
    s2_victim_reg  <= victim_reg;
    s2_walker_reg  <= s1_walker_reg;
    s2_rid_reg     <= s1_rid_reg;
    s2_pasid_reg   <= s1_pasid_reg;
    s2_domain_reg  <= s1_domain_reg;
    s2_ppn_reg     <= s1_ppn_reg;
    s2_depth_reg   <= s1_depth_reg;
  end

  // stage 2 ram access
  reg [INDEX_W-1:0] hit_index;

  always @(*) begin
    hit_index = {INDEX_W{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      hit_index = hit_index | ({INDEX_W{s2_hit_vec_reg[i]}} & i[INDEX_W-1:0]);
    end
  end

  wire s2_lookup = s2_valid_reg && (s2_op_reg == OP_LOOKUP);
  wire s2_read = s2_lookup && s2_hit_reg;
  wire s2_fill = s2_valid_reg && (s2_op_reg == OP_FILL) && s2_write_reg;
  wire s2_update = s2_valid_reg && (s2_op_reg == OP_UPDATE) && s2_hit_reg;
  wire [INDEX_W-1:0] ram_addr = s2_fill ? s2_victim_reg : hit_index;
  wire [RAM_W-1:0] root_wdata = {{(RAM_W - ROOT_W) {1'b0}}, s2_depth_reg, s2_ppn_reg};
  wire [RAM_W-1:0] spa_wdata = {{(RAM_W - SPA_W) {1'b0}}, s2_update, s2_ppn_reg};
  // the rams are wider than the fields, upper bits are padding
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RAM_W-1:0] root_rdata;
  wire [RAM_W-1:0] spa_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  sk_ram_sp #(
      .DEPTH (ENTRIES),
      .WIDTH (RAM_W),
      .ADDR_W(INDEX_W)
  ) u_root (
      .clk  (clk),
      .en   (s2_read || s2_fill),
      .we   (s2_fill),
      .addr (ram_addr),
      .wdata(root_wdata),
      .rdata(root_rdata)
  );

  sk_ram_sp #(
      .DEPTH (ENTRIES),
      .WIDTH (RAM_W),
      .ADDR_W(INDEX_W)
  ) u_spa (
      .clk  (clk),
      .en   (s2_read || s2_fill || s2_update),
      .we   (s2_fill || s2_update),
      .addr (ram_addr),
      .wdata(spa_wdata),
      .rdata(spa_rdata)
  );

  // misses go to the fetch buffers
  assign pm_valid  = s2_lookup && !s2_hit_reg;
  assign pm_walker = s2_walker_reg;
  assign pm_rid    = s2_rid_reg;
  assign pm_domain = s2_domain_reg;
  assign pm_pasid  = s2_pasid_reg;
  assign pm_pt_ptr = s2_ppn_reg;

  wire s1_lookup = s1_valid_reg && (s1_op_reg == OP_LOOKUP);

  assign pc_inflight = {1'b0, s1_lookup} + {1'b0, s2_lookup};

  // fetch deliveries use the response port when stage 3 leaves it free
  assign dl_allow = !s2_read;

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_read;
    end
  end

  always @(posedge clk) begin
    s3_walker_reg <= s2_walker_reg;
  end

  // stage 3 response
  assign pc_rsp_valid = rst_n && (s3_valid_reg || dl_valid);
  assign pc_rsp_walker = s3_valid_reg ? s3_walker_reg : dl_walker;
  assign pc_rsp_status = s3_valid_reg ? `SK_ST_OK : dl_status;
  assign pc_rsp_reason = s3_valid_reg ? {`SK_REASON_W{1'b0}} : dl_reason;
  assign pc_rsp_root = s3_valid_reg ? root_rdata[`SK_PPN_W-1:0] : dl_root;
  assign pc_rsp_depth = s3_valid_reg ? root_rdata[`SK_PPN_W+:`SK_DEPTH_W] : dl_depth;
  assign pc_rsp_root_spa_valid = s3_valid_reg && spa_rdata[`SK_PPN_W];
  assign pc_rsp_root_spa = s3_valid_reg ? spa_rdata[`SK_PPN_W-1:0] : {`SK_PPN_W{1'b0}};

endmodule
