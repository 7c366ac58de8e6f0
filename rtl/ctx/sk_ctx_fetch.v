`include "sk_defs.vh"

module sk_ctx_fetch (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      cm_valid,
    input  wire [    `SK_SLOT_W-1:0] cm_slot,
    input  wire [     `SK_RID_W-1:0] cm_rid,
    output wire                      cm_ack_valid,
    output wire [    `SK_SLOT_W-1:0] cm_ack_slot,
    output wire                      cm_ack_accept,
    output wire [    `SK_CBUF_W-1:0] cm_ack_buf,
    output wire                      cm_ack_done,
    output wire                      cd_valid,
    output wire [    `SK_CBUF_W-1:0] cd_buf,
    input  wire                      crel_valid,
    input  wire [    `SK_CBUF_W-1:0] crel_buf,
    output wire                      cbuf_avail,
    input  wire [    `SK_CBUF_W-1:0] rp_buf,
    output wire [      `SK_ST_W-1:0] rp_status,
    output wire [  `SK_REASON_W-1:0] rp_reason,
    output wire [     `SK_DOM_W-1:0] rp_domain,
    output wire [    `SK_MODE_W-1:0] rp_mode,
    output wire                      rp_r,
    output wire                      rp_w,
    output wire                      rp_ats,
    output wire [ `SK_PT_SIZE_W-1:0] rp_pt_size,
    output wire [     `SK_PPN_W-1:0] rp_s2_root,
    output wire [   `SK_DEPTH_W-1:0] rp_s2_depth,
    output wire [     `SK_PPN_W-1:0] rp_pt_ptr,
    output wire                      rp_stale,
    output wire                      fill_valid,
    input  wire                      fill_taken,
    output wire [     `SK_RID_W-1:0] fill_rid,
    output wire [     `SK_DOM_W-1:0] fill_domain,
    output wire [    `SK_MODE_W-1:0] fill_mode,
    output wire                      fill_r,
    output wire                      fill_w,
    output wire                      fill_ats,
    output wire [ `SK_PT_SIZE_W-1:0] fill_pt_size,
    output wire [     `SK_PPN_W-1:0] fill_s2_root,
    output wire [   `SK_DEPTH_W-1:0] fill_s2_depth,
    output wire [     `SK_PPN_W-1:0] fill_pt_ptr,
    input  wire [               1:0] pc_inflight,
    output wire                      pc_room,
    input  wire                      pm_valid,
    input  wire [  `SK_WALKER_W-1:0] pm_walker,
    input  wire [     `SK_RID_W-1:0] pm_rid,
    input  wire [     `SK_DOM_W-1:0] pm_domain,
    input  wire [   `SK_PASID_W-1:0] pm_pasid,
    input  wire [     `SK_PPN_W-1:0] pm_pt_ptr,
    output wire                      pf_valid,
    input  wire                      pf_take,
    output wire [    `SK_CBUF_W-1:0] pf_buf,
    output wire [     `SK_RID_W-1:0] pf_rid,
    output wire [     `SK_DOM_W-1:0] pf_domain,
    output wire [   `SK_PASID_W-1:0] pf_pasid,
    output wire [     `SK_PPN_W-1:0] pf_root,
    output wire [   `SK_DEPTH_W-1:0] pf_depth,
    input  wire                      pf_passed,
    input  wire [    `SK_CBUF_W-1:0] pf_passed_buf,
    input  wire                      dl_allow,
    output wire                      dl_pending,
    output reg                       dl_valid,
    output reg  [  `SK_WALKER_W-1:0] dl_walker,
    output reg  [      `SK_ST_W-1:0] dl_status,
    output reg  [  `SK_REASON_W-1:0] dl_reason,
    output reg  [     `SK_PPN_W-1:0] dl_root,
    output reg  [   `SK_DEPTH_W-1:0] dl_depth,
    input  wire                      inv_valid,
    output wire                      m_ar_valid,
    input  wire                      m_ar_ready,
    output wire [  `SK_AXI_ID_W-1:0] m_ar_id,
    output wire [`SK_AXI_ADDR_W-1:0] m_ar_addr,
    output wire [               1:0] m_ar_len,
    input  wire                      mr_valid,
    input  wire [  `SK_AXI_ID_W-1:0] mr_id,
    input  wire [`SK_AXI_DATA_W-1:0] mr_data,
    input  wire [               1:0] mr_resp,
    input  wire                      mr_last,
    input  wire [     `SK_PPN_W-1:0] cfg_dt_base,
    input  wire [       `SK_RID_W:0] cfg_dt_size
);

  localparam BUFS = `SK_CBUFS;
  localparam BUF_W = `SK_CBUF_W;
  localparam WALKERS = `SK_WALKERS;
  localparam COUNT_W = BUF_W + 1;
  localparam HISTORY = 4;
  localparam PAGE_SHIFT = 12;
  localparam DTE_SHIFT = 5;
  localparam PASID_ENTRY_SHIFT = 4;
  localparam ENTRY_ADDR_W = `SK_AXI_ADDR_W - PASID_ENTRY_SHIFT;
  localparam BEAT_W = `SK_AXI_DATA_W;
  localparam [`SK_DTE_W-1:0] DTE_RSVD = `SK_DTE_RSVD_MASK;
  localparam [`SK_PTE_ENTRY_W-1:0] PASID_RSVD = `SK_PASID_RSVD_MASK;
  localparam PT_PTR_LO = `SK_DTE_PT_PTR_LO - BEAT_W;
  localparam [1:0] LEN_DTE = 2'd1;
  localparam [1:0] LEN_PASID = 2'd0;
  localparam [`SK_DEPTH_W-1:0] DEPTH_MIN = 3'd1;
  localparam [`SK_DEPTH_W-1:0] DEPTH_MAX = `SK_LEVEL_MAX;

  // buffer state
  reg     [          BUFS-1:0] busy_reg;
  reg     [          BUFS-1:0] kind_pasid_reg;
  reg     [          BUFS-1:0] issued_reg;
  reg     [          BUFS-1:0] done_reg;
  reg     [          BUFS-1:0] second_beat_reg;
  reg     [          BUFS-1:0] stale_reg;
  reg     [          BUFS-1:0] nofill_reg;
  reg     [          BUFS-1:0] fill_reg;
  reg     [          BUFS-1:0] pfill_reg;
  reg     [          BUFS-1:0] pfill_pipe_reg;
  reg     [          BUFS-1:0] entry_v_reg;
  reg     [          BUFS-1:0] bad_reg;
  reg     [          BUFS-1:0] err_reg;
  reg     [  `SK_REASON_W-1:0] err_reason_reg  [   0:BUFS-1];
  reg     [      `SK_ST_W-1:0] status_reg      [   0:BUFS-1];
  reg     [  `SK_REASON_W-1:0] reason_reg      [   0:BUFS-1];
  reg     [       WALKERS-1:0] waiters_reg     [   0:BUFS-1];

  // buffer contents
  reg     [     `SK_RID_W-1:0] rid_reg         [   0:BUFS-1];
  reg     [  ENTRY_ADDR_W-1:0] entry_addr_reg  [   0:BUFS-1];
  reg     [   `SK_PASID_W-1:0] pasid_reg       [   0:BUFS-1];
  reg     [     `SK_DOM_W-1:0] domain_reg      [   0:BUFS-1];
  reg     [    `SK_MODE_W-1:0] mode_reg        [   0:BUFS-1];
  reg     [          BUFS-1:0] r_reg;
  reg     [          BUFS-1:0] w_reg;
  reg     [          BUFS-1:0] ats_reg;
  reg     [ `SK_PT_SIZE_W-1:0] pt_size_reg     [   0:BUFS-1];
  reg     [     `SK_PPN_W-1:0] root_reg        [   0:BUFS-1];
  reg     [   `SK_DEPTH_W-1:0] depth_reg       [   0:BUFS-1];
  reg     [     `SK_PPN_W-1:0] pt_ptr_reg      [   0:BUFS-1];

  // recent device-cache fills
  reg     [       HISTORY-1:0] hist_valid_reg;
  reg     [     `SK_RID_W-1:0] hist_rid_reg    [0:HISTORY-1];

  // ar register
  reg                          ar_valid_reg;
  reg     [         BUF_W-1:0] ar_buf_reg;
  reg     [`SK_AXI_ADDR_W-1:0] ar_addr_reg;
  reg     [               1:0] ar_len_reg;

  // acknowledge and done pulses
  reg                          ack_valid_reg;
  reg     [    `SK_SLOT_W-1:0] ack_slot_reg;
  reg                          ack_accept_reg;
  reg     [         BUF_W-1:0] ack_buf_reg;
  reg                          ack_done_reg;
  reg                          cd_valid_reg;
  reg     [         BUF_W-1:0] cd_buf_reg;

  integer                      b;
  integer                      k;

  function [BUF_W-1:0] first_index;
    input [BUFS-1:0] vec;
    integer n;
    begin
      first_index = {BUF_W{1'b0}};
      for (n = BUFS - 1; n >= 0; n = n - 1) begin
        if (vec[n]) begin
          first_index = n[BUF_W-1:0];
        end
      end
    end
  endfunction

  function [`SK_WALKER_W-1:0] first_walker;
    input [WALKERS-1:0] vec;
    integer n;
    begin
      first_walker = {`SK_WALKER_W{1'b0}};
      for (n = WALKERS - 1; n >= 0; n = n - 1) begin
        if (vec[n]) begin
          first_walker = n[`SK_WALKER_W-1:0];
        end
      end
    end
  endfunction

  function [BUFS-1:0] onehot;
    input enable;
    input [BUF_W-1:0] index;
    begin
      onehot = {{(BUFS - 1) {1'b0}}, enable} << index;
    end
  endfunction

  wire [BUFS-1:0] crel_vec = onehot(crel_valid, crel_buf);

  // free buffers, some held back for pasid lookups in flight
  wire [BUFS-1:0] free = ~busy_reg;
  reg [COUNT_W-1:0] free_count;

  always @(*) begin
    free_count = {COUNT_W{1'b0}};
    for (b = 0; b < BUFS; b = b + 1) begin
      free_count = free_count + {{(COUNT_W - 1) {1'b0}}, free[b]};
    end
  end

  wire [COUNT_W-1:0] inflight = {{(COUNT_W - 2) {1'b0}}, pc_inflight};
  wire               cm_room = (free_count > inflight);

  // the miss handshake with the request unit is not gated with rst_n, which
  // would carry the reset port through both units. its valids are clear from
  // the second cycle of reset, and no miss comes in reset
  assign cbuf_avail = cm_room;
  assign pc_room    = (free_count >= inflight + 2'd2);

  // read beats
  // ctx ids are aligned to the buffer count, so the low id bits name the buffer
  wire [BUF_W-1:0] beat_buf = mr_id[BUF_W-1:0];
  wire beat_id = (mr_id >= `SK_AXI_ID_CTX_BASE) && (mr_id < `SK_AXI_ID_CTX_BASE + BUFS);
  wire             beat = mr_valid && beat_id && busy_reg[beat_buf] && issued_reg[beat_buf] &&
                   !done_reg[beat_buf];
  wire beat_pasid = kind_pasid_reg[beat_buf];
  wire beat_second = second_beat_reg[beat_buf];
  wire beat_err = (mr_resp == `SK_AXI_RESP_SLVERR) || (mr_resp == `SK_AXI_RESP_DECERR);
  wire [`SK_REASON_W-1:0] beat_err_reason =
      (mr_resp == `SK_AXI_RESP_DECERR) ? `SK_HW_DECERR : `SK_HW_SLVERR;

  // first device-entry beat
  wire [`SK_MODE_W-1:0] dte_mode = mr_data[`SK_DTE_MODE_HI:`SK_DTE_MODE_LO];
  wire [`SK_DEPTH_W-1:0] dte_depth = mr_data[`SK_DTE_S2_DEPTH_HI:`SK_DTE_S2_DEPTH_LO];
  wire [`SK_PT_SIZE_W-1:0] dte_pt_size = mr_data[`SK_DTE_PT_SIZE_HI:`SK_DTE_PT_SIZE_LO];
  wire dte_s2 = (dte_mode == `SK_MODE_S2) || (dte_mode == `SK_MODE_NESTED);
  wire dte_s1 = (dte_mode == `SK_MODE_S1) || (dte_mode == `SK_MODE_NESTED);
  wire dte_bad_mode = (dte_mode > `SK_MODE_NESTED);
  wire dte_bad_depth = dte_s2 && ((dte_depth < DEPTH_MIN) || (dte_depth > DEPTH_MAX));
  wire dte_bad_pt_size = dte_s1 && (dte_pt_size > `SK_PT_SIZE_MAX);
  wire dte_rsvd_lo = |(mr_data & DTE_RSVD[BEAT_W-1:0]);
  wire dte_rsvd_hi = |(mr_data & DTE_RSVD[`SK_DTE_W-1:BEAT_W]);
  wire dte_bad_first = dte_bad_mode || dte_bad_depth || dte_bad_pt_size || dte_rsvd_lo;

  // pasid-table entry
  wire [`SK_DEPTH_W-1:0] pte_depth = mr_data[`SK_PASID_DEPTH_HI:`SK_PASID_DEPTH_LO];
  wire pte_v = mr_data[`SK_PASID_V];
  wire pte_bad = (pte_depth < DEPTH_MIN) || (pte_depth > DEPTH_MAX) || (|(mr_data & PASID_RSVD));

  // status at the last beat
  wire last_err = err_reg[beat_buf] || beat_err;
  wire [`SK_REASON_W-1:0] last_err_reason =
      err_reg[beat_buf] ? err_reason_reg[beat_buf] : beat_err_reason;
  wire last_v = beat_pasid ? pte_v : entry_v_reg[beat_buf];
  wire last_bad = beat_pasid ? pte_bad : (bad_reg[beat_buf] || dte_rsvd_hi);
  reg [`SK_ST_W-1:0] last_status;
  reg [`SK_REASON_W-1:0] last_reason;

  always @(*) begin
    if (last_err) begin
      last_status = `SK_ST_DT_HW_ERROR;
      last_reason = last_err_reason;
    end else if (!last_v) begin
      last_status = `SK_ST_INVALID_DTE;
      last_reason = beat_pasid ? `SK_IDE_PASID_NOT_VALID : `SK_IDE_NOT_VALID;
    end else if (last_bad) begin
      last_status = `SK_ST_INVALID_DTE;
      last_reason = beat_pasid ? `SK_IDE_PASID_RESERVED : `SK_IDE_RESERVED;
    end else begin
      last_status = `SK_ST_OK;
      last_reason = {`SK_REASON_W{1'b0}};
    end
  end

  wire last_ok = (last_status == `SK_ST_OK);
  wire completing = beat && mr_last;

  // device misses: merge, allocate or refuse. A buffer released in this cycle takes
  // no merge, because the request unit cannot count a slot it has not been told of.
  reg [BUFS-1:0] cm_match;
  reg [BUFS-1:0] pm_match;

  always @(*) begin
    for (b = 0; b < BUFS; b = b + 1) begin
      cm_match[b] = busy_reg[b] && !kind_pasid_reg[b] && !stale_reg[b] && !inv_valid &&
          !(done_reg[b] && (status_reg[b] != `SK_ST_OK)) && !crel_vec[b] &&
          (rid_reg[b] == cm_rid);
      pm_match[b] = busy_reg[b] && kind_pasid_reg[b] && !stale_reg[b] && !inv_valid &&
          !(done_reg[b] && (status_reg[b] != `SK_ST_OK)) && (rid_reg[b] == pm_rid) &&
          (pasid_reg[b] == pm_pasid);
    end
  end

  // a probe that missed in the last few cycles may have raced the fill of its own
  // entry, so its fetch must not fill the cache a second time
  reg recent_fill;

  always @(*) begin
    recent_fill = fill_taken && (fill_rid == cm_rid);
    for (k = 0; k < HISTORY; k = k + 1) begin
      recent_fill = recent_fill || (hist_valid_reg[k] && (hist_rid_reg[k] == cm_rid));
    end
  end

  wire [BUF_W-1:0] cm_merge_buf = first_index(cm_match);
  wire cm_merge = cm_valid && (|cm_match);
  wire cm_alloc = cm_valid && !(|cm_match) && cm_room;
  wire [BUF_W-1:0] cm_alloc_buf = first_index(free);
  wire cm_range = ({1'b0, cm_rid} >= cfg_dt_size);
  wire cm_merge_done = done_reg[cm_merge_buf] || (completing && (beat_buf == cm_merge_buf));

  // pasid misses: join or allocate, room is kept for them
  wire [BUF_W-1:0] pm_join_buf = first_index(pm_match);
  wire pm_join = pm_valid && (|pm_match);
  wire pm_alloc = pm_valid && !(|pm_match);
  wire [BUFS-1:0] pm_free = free & ~({{(BUFS - 1) {1'b0}}, cm_alloc} << cm_alloc_buf);
  wire [BUF_W-1:0] pm_alloc_buf = first_index(pm_free);
  wire [WALKERS-1:0] pm_bit = {{(WALKERS - 1) {1'b0}}, 1'b1} << pm_walker;

  // deliveries of pasid fetches
  reg [BUFS-1:0] dl_ready;

  always @(*) begin
    for (b = 0; b < BUFS; b = b + 1) begin
      dl_ready[b] = busy_reg[b] && kind_pasid_reg[b] && done_reg[b] && (|waiters_reg[b]);
    end
  end

  wire [       BUF_W-1:0] dl_buf = first_index(dl_ready);
  wire [`SK_WALKER_W-1:0] dl_pick = first_walker(waiters_reg[dl_buf]);
  wire                    dl_go = dl_allow && (|dl_ready);
  wire [     WALKERS-1:0] dl_bit = {{(WALKERS - 1) {1'b0}}, 1'b1} << dl_pick;

  assign dl_pending = |dl_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      dl_valid <= 1'b0;
    end else begin
      dl_valid <= dl_go;
    end
  end

  always @(posedge clk) begin
    dl_walker <= dl_pick;
    dl_status <= status_reg[dl_buf];
    dl_reason <= reason_reg[dl_buf];
    dl_root   <= root_reg[dl_buf];
    dl_depth  <= depth_reg[dl_buf];
  end

  // fills
  wire [BUF_W-1:0] fill_buf = first_index(fill_reg);

  assign fill_valid    = |fill_reg;
  assign fill_rid      = rid_reg[fill_buf];
  assign fill_domain   = domain_reg[fill_buf];
  assign fill_mode     = mode_reg[fill_buf];
  assign fill_r        = r_reg[fill_buf];
  assign fill_w        = w_reg[fill_buf];
  assign fill_ats      = ats_reg[fill_buf];
  assign fill_pt_size  = pt_size_reg[fill_buf];
  assign fill_s2_root  = root_reg[fill_buf];
  assign fill_s2_depth = depth_reg[fill_buf];
  assign fill_pt_ptr   = pt_ptr_reg[fill_buf];

  assign pf_buf        = first_index(pfill_reg);
  assign pf_valid      = |pfill_reg;
  assign pf_rid        = rid_reg[pf_buf];
  assign pf_domain     = domain_reg[pf_buf];
  assign pf_pasid      = pasid_reg[pf_buf];
  assign pf_root       = root_reg[pf_buf];
  assign pf_depth      = depth_reg[pf_buf];

  // replay read port, fields of a failed entry read as a blocked device
  wire rp_ok = (status_reg[rp_buf] == `SK_ST_OK);

  assign rp_status   = status_reg[rp_buf];
  assign rp_reason   = reason_reg[rp_buf];
  assign rp_domain   = rp_ok ? domain_reg[rp_buf] : {`SK_DOM_W{1'b0}};
  assign rp_mode     = rp_ok ? mode_reg[rp_buf] : `SK_MODE_BLOCKED;
  assign rp_r        = rp_ok && r_reg[rp_buf];
  assign rp_w        = rp_ok && w_reg[rp_buf];
  assign rp_ats      = rp_ok && ats_reg[rp_buf];
  assign rp_pt_size  = rp_ok ? pt_size_reg[rp_buf] : {`SK_PT_SIZE_W{1'b0}};
  assign rp_s2_root  = rp_ok ? root_reg[rp_buf] : {`SK_PPN_W{1'b0}};
  assign rp_s2_depth = rp_ok ? depth_reg[rp_buf] : {`SK_DEPTH_W{1'b0}};
  assign rp_pt_ptr   = rp_ok ? pt_ptr_reg[rp_buf] : {`SK_PPN_W{1'b0}};
  assign rp_stale    = stale_reg[rp_buf] || inv_valid;

  // read issue
  reg [BUFS-1:0] ar_want;

  always @(*) begin
    for (b = 0; b < BUFS; b = b + 1) begin
      ar_want[b] = busy_reg[b] && !issued_reg[b];
    end
  end

  wire [BUF_W-1:0] ar_pick = first_index(ar_want);
  wire ar_load = (!ar_valid_reg || m_ar_ready) && (|ar_want);

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_reg <= 1'b0;
    end else if (ar_load) begin
      ar_valid_reg <= 1'b1;
    end else if (m_ar_ready) begin
      ar_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (ar_load) begin
      ar_buf_reg  <= ar_pick;
      ar_addr_reg <= {entry_addr_reg[ar_pick], {PASID_ENTRY_SHIFT{1'b0}}};
      ar_len_reg  <= kind_pasid_reg[ar_pick] ? LEN_PASID : LEN_DTE;
    end
  end

  assign m_ar_valid = rst_n && ar_valid_reg;
  assign m_ar_id    = `SK_AXI_ID_CTX_BASE + {{(`SK_AXI_ID_W - BUF_W) {1'b0}}, ar_buf_reg};
  assign m_ar_addr  = ar_addr_reg;
  assign m_ar_len   = ar_len_reg;

  // acknowledge one cycle after the miss
  always @(posedge clk) begin
    if (!rst_n) begin
      ack_valid_reg <= 1'b0;
      cd_valid_reg  <= 1'b0;
    end else begin
      ack_valid_reg <= cm_valid;
      cd_valid_reg  <= completing && !beat_pasid;
    end
  end

  always @(posedge clk) begin
    ack_slot_reg   <= cm_slot;
    ack_accept_reg <= cm_merge || cm_alloc;
    ack_buf_reg    <= cm_merge ? cm_merge_buf : cm_alloc_buf;
    ack_done_reg   <= cm_merge ? cm_merge_done : cm_range;
    cd_buf_reg     <= beat_buf;
  end

  assign cm_ack_valid  = ack_valid_reg;
  assign cm_ack_slot   = ack_slot_reg;
  assign cm_ack_accept = ack_accept_reg;
  assign cm_ack_buf    = ack_buf_reg;
  assign cm_ack_done   = ack_done_reg;
  assign cd_valid      = cd_valid_reg;
  assign cd_buf        = cd_buf_reg;

  // fill history
  always @(posedge clk) begin
    if (!rst_n) begin
      hist_valid_reg <= {HISTORY{1'b0}};
    end else begin
      hist_valid_reg <= {hist_valid_reg[HISTORY-2:0], fill_taken};
    end
  end

  always @(posedge clk) begin
    hist_rid_reg[0] <= fill_rid;
    for (k = 1; k < HISTORY; k = k + 1) begin
      hist_rid_reg[k] <= hist_rid_reg[k-1];
    end
  end

  // entry addresses, formed at allocation so that the read issue only selects.
  // they are kept in units of the smaller entry
  wire [ENTRY_ADDR_W-1:0] dte_addr = {cfg_dt_base, {(PAGE_SHIFT - PASID_ENTRY_SHIFT) {1'b0}}} +
      {{(ENTRY_ADDR_W - `SK_RID_W - DTE_SHIFT + PASID_ENTRY_SHIFT) {1'b0}}, cm_rid,
       {(DTE_SHIFT - PASID_ENTRY_SHIFT) {1'b0}}};
  wire [ENTRY_ADDR_W-1:0] pasid_addr = {pm_pt_ptr, {(PAGE_SHIFT - PASID_ENTRY_SHIFT) {1'b0}}} +
      {{(ENTRY_ADDR_W - `SK_PASID_W) {1'b0}}, pm_pasid};

  // index decodes
  wire [BUFS-1:0] cm_alloc_vec = onehot(cm_alloc, cm_alloc_buf);
  wire [BUFS-1:0] pm_alloc_vec = onehot(pm_alloc, pm_alloc_buf);
  wire [BUFS-1:0] pm_join_vec = onehot(pm_join, pm_join_buf);
  wire [BUFS-1:0] ar_vec = onehot(ar_load, ar_pick);
  wire [BUFS-1:0] beat_vec = onehot(beat, beat_buf);
  wire [BUFS-1:0] done_vec = onehot(completing, beat_buf);
  wire [BUFS-1:0] fill_vec = onehot(fill_taken, fill_buf);
  wire [BUFS-1:0] pf_take_vec = onehot(pf_take, pf_buf);
  wire [BUFS-1:0] pf_passed_vec = onehot(pf_passed, pf_passed_buf);
  wire [BUFS-1:0] dl_vec = onehot(dl_go, dl_buf);

  // buffer control
  reg [BUFS-1:0] busy_next;
  reg [BUFS-1:0] issued_next;
  reg [BUFS-1:0] done_next;
  reg [BUFS-1:0] stale_next;
  reg [BUFS-1:0] fill_next;
  reg [BUFS-1:0] pfill_next;
  reg [BUFS-1:0] pipe_next;
  reg [WALKERS-1:0] waiters_next[0:BUFS-1];

  always @(*) begin
    for (b = 0; b < BUFS; b = b + 1) begin
      busy_next[b] = busy_reg[b];
      issued_next[b] = issued_reg[b] || ar_vec[b];
      done_next[b] = done_reg[b] || done_vec[b];
      stale_next[b] = stale_reg[b] || (busy_reg[b] && inv_valid);
      fill_next[b] = fill_reg[b] && !fill_vec[b] && !inv_valid;
      pfill_next[b] = pfill_reg[b] && !pf_take_vec[b] && !inv_valid;
      pipe_next[b] = (pfill_pipe_reg[b] || pf_take_vec[b]) && !pf_passed_vec[b];
      waiters_next[b] = waiters_reg[b];

      // completion
      if (done_vec[b]) begin
        fill_next[b] = !kind_pasid_reg[b] && last_ok && !nofill_reg[b] && !stale_reg[b] &&
            !inv_valid;
        pfill_next[b] = kind_pasid_reg[b] && last_ok && !stale_reg[b] && !inv_valid;
      end

      // waiting walkers
      if (dl_vec[b]) begin
        waiters_next[b] = waiters_next[b] & ~dl_bit;
      end
      if (pm_join_vec[b]) begin
        waiters_next[b] = waiters_next[b] | pm_bit;
      end

      // release
      if (!kind_pasid_reg[b] && crel_vec[b]) begin
        busy_next[b] = 1'b0;
        fill_next[b] = 1'b0;
      end
      if (kind_pasid_reg[b] && done_reg[b] && (waiters_next[b] == {WALKERS{1'b0}}) &&
          !pfill_next[b] && !pipe_next[b]) begin
        busy_next[b] = 1'b0;
      end

      // allocation
      if (cm_alloc_vec[b] || pm_alloc_vec[b]) begin
        busy_next[b] = 1'b1;
        issued_next[b] = cm_alloc_vec[b] && cm_range;
        done_next[b] = cm_alloc_vec[b] && cm_range;
        stale_next[b] = inv_valid;
        fill_next[b] = 1'b0;
        pfill_next[b] = 1'b0;
        pipe_next[b] = 1'b0;
        waiters_next[b] = pm_alloc_vec[b] ? pm_bit : {WALKERS{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg       <= {BUFS{1'b0}};
      issued_reg     <= {BUFS{1'b0}};
      done_reg       <= {BUFS{1'b0}};
      stale_reg      <= {BUFS{1'b0}};
      fill_reg       <= {BUFS{1'b0}};
      pfill_reg      <= {BUFS{1'b0}};
      pfill_pipe_reg <= {BUFS{1'b0}};
      for (b = 0; b < BUFS; b = b + 1) begin
        waiters_reg[b] <= {WALKERS{1'b0}};
      end
    end else begin
      busy_reg       <= busy_next;
      issued_reg     <= issued_next;
      done_reg       <= done_next;
      stale_reg      <= stale_next;
      fill_reg       <= fill_next;
      pfill_reg      <= pfill_next;
      pfill_pipe_reg <= pipe_next;
      for (b = 0; b < BUFS; b = b + 1) begin
        waiters_reg[b] <= waiters_next[b];
      end
    end
  end

  // buffer data
  always @(posedge clk) begin
    for (b = 0; b < BUFS; b = b + 1) begin
      if (cm_alloc_vec[b]) begin
        kind_pasid_reg[b]  <= 1'b0;
        second_beat_reg[b] <= 1'b0;
        nofill_reg[b]      <= recent_fill;
        entry_v_reg[b]     <= 1'b0;
        bad_reg[b]         <= 1'b0;
        err_reg[b]         <= 1'b0;
        rid_reg[b]         <= cm_rid;
        entry_addr_reg[b]  <= dte_addr;
        status_reg[b]      <= cm_range ? `SK_ST_INVALID_DTE : `SK_ST_OK;
        reason_reg[b]      <= cm_range ? `SK_IDE_RID_RANGE : {`SK_REASON_W{1'b0}};
      end else if (pm_alloc_vec[b]) begin
        kind_pasid_reg[b]  <= 1'b1;
        second_beat_reg[b] <= 1'b0;
        nofill_reg[b]      <= 1'b0;
        entry_v_reg[b]     <= 1'b0;
        bad_reg[b]         <= 1'b0;
        err_reg[b]         <= 1'b0;
        rid_reg[b]         <= pm_rid;
        pasid_reg[b]       <= pm_pasid;
        domain_reg[b]      <= pm_domain;
        pt_ptr_reg[b]      <= pm_pt_ptr;
        entry_addr_reg[b]  <= pasid_addr;
        status_reg[b]      <= `SK_ST_OK;
        reason_reg[b]      <= {`SK_REASON_W{1'b0}};
      end else if (beat_vec[b]) begin
        second_beat_reg[b] <= 1'b1;
        if (beat_err && !err_reg[b]) begin
          err_reg[b]        <= 1'b1;
          err_reason_reg[b] <= beat_err_reason;
        end
        if (mr_last) begin
          status_reg[b] <= last_status;
          reason_reg[b] <= last_reason;
        end
        if (beat_pasid) begin
          root_reg[b]  <= mr_data[`SK_PASID_ROOT_HI:`SK_PASID_ROOT_LO];
          depth_reg[b] <= pte_depth;
        end else if (!beat_second) begin
          entry_v_reg[b] <= mr_data[`SK_DTE_V];
          bad_reg[b]     <= dte_bad_first;
          mode_reg[b]    <= dte_mode;
          r_reg[b]       <= mr_data[`SK_DTE_R];
          w_reg[b]       <= mr_data[`SK_DTE_W_BIT];
          ats_reg[b]     <= mr_data[`SK_DTE_ATS];
          domain_reg[b]  <= mr_data[`SK_DTE_DOM_HI:`SK_DTE_DOM_LO];
          depth_reg[b]   <= dte_depth;
          pt_size_reg[b] <= dte_pt_size;
          root_reg[b]    <= mr_data[`SK_DTE_S2_ROOT_HI:`SK_DTE_S2_ROOT_LO];
        end else begin
          bad_reg[b]    <= bad_reg[b] || dte_rsvd_hi;
          pt_ptr_reg[b] <= mr_data[PT_PTR_LO+:`SK_PPN_W];
        end
      end
    end
  end

endmodule
