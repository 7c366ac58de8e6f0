`include "sk_irm_defs.vh"

module sk_irm_cache (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         p1_valid,
    input  wire [        `IRM_OP_W-1:0] p1_op,
    input  wire [      `IRM_SLOT_W-1:0] p1_slot,
    input  wire [     `IRM_FETCH_W-1:0] p1_fetch,
    input  wire [       `IRM_RID_W-1:0] p1_rid,
    input  wire [    `IRM_HANDLE_W-1:0] p1_handle,
    input  wire [       `IRM_SET_W-1:0] p1_set,
    input  wire [  `IRM_MSI_ADDR_W-1:0] p1_addr,
    input  wire [  `IRM_MSI_DATA_W-1:0] p1_data,
    input  wire [      `IRM_CODE_W-1:0] p1_code,
    input  wire [                  4:0] p1_count,
    input  wire                         p1_kill,
    input  wire                         p1_epoch,
    output wire                         req_valid,
    input  wire                         req_ready,
    output wire [        `IRM_OP_W-1:0] req_op,
    output wire [     `IRM_FETCH_W-1:0] req_fetch,
    output wire [      `IRM_SLOT_W-1:0] req_slot,
    output wire                         fetch_free,
    input  wire                         alloc_ok,
    output wire                         p4_valid,
    output wire [       `IRM_RES_W-1:0] p4_result,
    output wire [      `IRM_SLOT_W-1:0] p4_slot,
    output wire                         p4_replay,
    output wire [      `IRM_CODE_W-1:0] p4_code,
    output wire [       `IRM_RID_W-1:0] p4_rid,
    output wire [    `IRM_HANDLE_W-1:0] p4_handle,
    output wire [                  1:0] cache_busy,
    output wire                         dq_valid,
    output wire [      `IRM_DEST_W-1:0] dq_dest,
    output wire [    `IRM_VECTOR_W-1:0] dq_vector,
    output wire [      `IRM_KIND_W-1:0] dq_kind,
    output wire                         dq_epoch,
    output wire                         pb_valid,
    output wire [ `IRM_WORD_ADDR_W-1:0] pb_word,
    output wire [                  5:0] pb_bit,
    output wire                         pb_urgent,
    output wire                         pb_epoch,
    output wire [       `IRM_RID_W-1:0] pb_rid,
    output wire [    `IRM_HANDLE_W-1:0] pb_handle,
    output wire                         pf_valid,
    output wire [      `IRM_CODE_W-1:0] pf_code,
    output wire [       `IRM_RID_W-1:0] pf_rid,
    output wire [    `IRM_HANDLE_W-1:0] pf_handle,
    output wire [                 63:0] pf_info,
    output wire                         fetch_ar_valid,
    input  wire                         fetch_ar_ready,
    output wire [     `IRM_FETCH_W-1:0] fetch_ar_engine,
    output wire [        `IRM_PA_W-1:0] fetch_ar_addr,
    input  wire                         fetch_r_valid,
    input  wire [     `IRM_FETCH_W-1:0] fetch_r_engine,
    input  wire [  `IRM_AXI_DATA_W-1:0] fetch_r_data,
    input  wire                         fetch_r_error,
    input  wire [                 39:0] cfg_table_base,
    input  wire [`IRM_TABLE_SIZE_W-1:0] cfg_table_size
);

  localparam OP_W = `IRM_OP_W;
  localparam SLOT_W = `IRM_SLOT_W;
  localparam FETCH_W = `IRM_FETCH_W;
  localparam RID_W = `IRM_RID_W;
  localparam HANDLE_W = `IRM_HANDLE_W;
  localparam ADDR_W = `IRM_MSI_ADDR_W;
  localparam DATA_W = `IRM_MSI_DATA_W;
  localparam CODE_W = `IRM_CODE_W;
  localparam RES_W = `IRM_RES_W;
  localparam ENTRY_W = `IRM_ENTRY_W;
  localparam SET_W = `IRM_SET_W;
  localparam WAY_W = `IRM_WAY_W;
  localparam LINE_W = `IRM_CACHE_ADDR_W;
  localparam LINES = 1 << LINE_W;
  localparam DEST_W = `IRM_DEST_W;
  localparam VECTOR_W = `IRM_VECTOR_W;
  localparam KIND_W = `IRM_KIND_W;
  localparam PDA_W = `IRM_PDA_W;
  localparam BIT_W = 6;
  localparam COMPAT_DEST_W = `IRM_MSI_COMPAT_DEST_HI - `IRM_MSI_COMPAT_DEST_LO + 1;

  localparam RID_BUS_LO = 8;
  localparam RID_FUNCTION_LO = 3;

  // cycle 1 decode
  wire c1_lookup = p1_valid && (p1_op == `IRM_OP_LOOKUP);
  wire c1_replay = p1_valid && (p1_op == `IRM_OP_REPLAY);
  wire c1_fill = p1_valid && (p1_op == `IRM_OP_FILL);
  wire c1_inv = p1_valid && (p1_op == `IRM_OP_INV);
  wire c1_pass = p1_valid && (p1_op == `IRM_OP_PASS);
  wire c1_fault = p1_valid && (p1_op == `IRM_OP_FAULT);
  wire c1_interrupt = c1_lookup || c1_replay || c1_pass || c1_fault;
  wire c1_live = c1_interrupt && !p1_kill;

  wire c1_stale;
  wire [HANDLE_W-1:0] eng_handle;
  wire [SET_W-1:0] eng_set;
  wire eng_bad;

  // a fill takes its handle and set from its engine
  wire [HANDLE_W-1:0] c1_handle = c1_fill ? eng_handle : p1_handle;
  wire [SET_W-1:0] c1_set = c1_fill ? eng_set : p1_set;

  // a count of 16 shifts the mask out, so every handle matches
  wire [HANDLE_W-1:0] c1_inv_mask = {HANDLE_W{1'b1}} << p1_count;
  wire c1_fill_live = c1_fill && !c1_stale;

  wire tag_hit;
  wire [WAY_W-1:0] tag_hit_way;
  wire tag_fill_cached;
  wire [WAY_W-1:0] tag_fill_way;

  sk_irm_cache_tags u_tags (
      .clk        (clk),
      .rst_n      (rst_n),
      .set        (c1_set),
      .handle     (c1_handle),
      .fill       (c1_fill_live),
      .fill_bad   (eng_bad),
      .inv        (c1_inv),
      .inv_mask   (c1_inv_mask),
      .hit        (tag_hit),
      .hit_way    (tag_hit_way),
      .fill_cached(tag_fill_cached),
      .fill_way   (tag_fill_way)
  );

  // stage 2
  reg                s2_valid_reg;
  reg                s2_ram_reg;
  reg                s2_write_reg;
  reg [  LINE_W-1:0] s2_line_reg;
  reg [    OP_W-1:0] s2_op_reg;
  reg                s2_hit_reg;
  reg                s2_back_reg;
  reg [  SLOT_W-1:0] s2_slot_reg;
  reg [ FETCH_W-1:0] s2_fetch_reg;
  reg [   RID_W-1:0] s2_rid_reg;
  reg [HANDLE_W-1:0] s2_handle_reg;
  reg [  ADDR_W-1:0] s2_addr_reg;
  reg [  DATA_W-1:0] s2_data_reg;
  reg [  CODE_W-1:0] s2_code_reg;
  reg                s2_epoch_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
      s2_ram_reg   <= 1'b0;
      s2_write_reg <= 1'b0;
    end else begin
      s2_valid_reg <= c1_live;
      s2_ram_reg   <= (c1_lookup && tag_hit) || (c1_fill_live && tag_fill_cached);
      s2_write_reg <= c1_fill;
    end
  end

  always @(posedge clk) begin
    s2_line_reg   <= {c1_set, c1_fill ? tag_fill_way : tag_hit_way};
    s2_op_reg     <= p1_op;
    s2_hit_reg    <= tag_hit;
    s2_back_reg   <= c1_stale;
    s2_slot_reg   <= p1_slot;
    s2_fetch_reg  <= p1_fetch;
    s2_rid_reg    <= p1_rid;
    s2_handle_reg <= p1_handle;
    s2_addr_reg   <= p1_addr;
    s2_data_reg   <= p1_data;
    s2_code_reg   <= p1_code;
    s2_epoch_reg  <= p1_epoch;
  end

  // ram read of the hit way or write of the fill
  wire [ENTRY_W-1:0] fill_entry;
  wire [ENTRY_W-1:0] ram_rdata;

  sk_ram_sp #(
      .DEPTH (LINES),
      .WIDTH (ENTRY_W),
      .ADDR_W(LINE_W)
  ) u_ram (
      .clk  (clk),
      .en   (s2_ram_reg),
      .we   (s2_write_reg),
      .addr (s2_line_reg),
      .wdata(fill_entry),
      .rdata(ram_rdata)
  );

  // stage 3
  reg                s3_valid_reg;
  reg [    OP_W-1:0] s3_op_reg;
  reg                s3_hit_reg;
  reg                s3_back_reg;
  reg [  SLOT_W-1:0] s3_slot_reg;
  reg [ FETCH_W-1:0] s3_fetch_reg;
  reg [   RID_W-1:0] s3_rid_reg;
  reg [HANDLE_W-1:0] s3_handle_reg;
  reg [   SET_W-1:0] s3_set_reg;
  reg [  ADDR_W-1:0] s3_addr_reg;
  reg [  DATA_W-1:0] s3_data_reg;
  reg [  CODE_W-1:0] s3_code_reg;
  reg                s3_epoch_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    s3_op_reg     <= s2_op_reg;
    s3_hit_reg    <= s2_hit_reg;
    s3_back_reg   <= s2_back_reg;
    s3_slot_reg   <= s2_slot_reg;
    s3_fetch_reg  <= s2_fetch_reg;
    s3_rid_reg    <= s2_rid_reg;
    s3_handle_reg <= s2_handle_reg;
    s3_set_reg    <= s2_line_reg[LINE_W-1:WAY_W];
    s3_addr_reg   <= s2_addr_reg;
    s3_data_reg   <= s2_data_reg;
    s3_code_reg   <= s2_code_reg;
    s3_epoch_reg  <= s2_epoch_reg;
  end

  // entry from the ram or from the replay's engine
  wire s3_lookup = s3_op_reg == `IRM_OP_LOOKUP;
  wire s3_replay = s3_op_reg == `IRM_OP_REPLAY;
  wire s3_pass = s3_op_reg == `IRM_OP_PASS;
  wire c3_miss = s3_valid_reg && s3_lookup && !s3_hit_reg;
  wire c3_wait;
  wire [ENTRY_W-1:0] eng_entry;
  wire eng_error;
  wire eng_range;
  wire [ENTRY_W-1:0] entry = s3_replay ? eng_entry : ram_rdata;

  wire present;
  wire reserved;

  sk_irm_cache_check u_check (
      .entry   (entry),
      .present (present),
      .reserved(reserved)
  );

  wire [RID_W-1:0] sid = entry[`IRM_ENTRY_SID_HI:`IRM_ENTRY_SID_LO];
  wire [1:0] sq = entry[`IRM_ENTRY_SQ_HI:`IRM_ENTRY_SQ_LO];
  wire posted = entry[`IRM_ENTRY_MODE] == `IRM_MODE_POST;
  reg source_ok;

  always @(*) begin
    case (sq)
      `IRM_SQ_EXACT: source_ok = s3_rid_reg == sid;
      `IRM_SQ_FUNCTION:
      source_ok = s3_rid_reg[RID_W-1:RID_FUNCTION_LO] == sid[RID_W-1:RID_FUNCTION_LO];
      `IRM_SQ_BUS: source_ok = s3_rid_reg[RID_W-1:RID_BUS_LO] == sid[RID_W-1:RID_BUS_LO];
      default: source_ok = 1'b0;
    endcase
  end

  // checks in the order of the entry's faults
  reg [ RES_W-1:0] entry_result;
  reg [CODE_W-1:0] entry_code;

  always @(*) begin
    entry_result = `IRM_RES_FAULT;
    entry_code   = {CODE_W{1'b0}};
    if (!present) begin
      entry_code = `IRM_CODE_NOT_PRESENT;
    end else if (reserved) begin
      entry_code = `IRM_CODE_RESERVED;
    end else if (!source_ok) begin
      entry_code = `IRM_CODE_SOURCE;
    end else if (posted) begin
      entry_result = `IRM_RES_POST;
    end else begin
      entry_result = `IRM_RES_REMAP;
    end
  end

  reg [ RES_W-1:0] result;
  reg [CODE_W-1:0] code;

  always @(*) begin
    result = entry_result;
    code   = entry_code;
    if (s3_lookup && !s3_hit_reg) begin
      result = c3_wait ? `IRM_RES_MISS : `IRM_RES_PARK;
      code   = {CODE_W{1'b0}};
    end else if (s3_replay && s3_back_reg) begin
      result = `IRM_RES_MISS;
      code   = {CODE_W{1'b0}};
    end else if (s3_replay && eng_error) begin
      result = `IRM_RES_FAULT;
      code   = eng_range ? `IRM_CODE_HANDLE_RANGE : `IRM_CODE_TABLE_READ;
    end else if (s3_pass) begin
      result = `IRM_RES_REMAP;
      code   = {CODE_W{1'b0}};
    end else if (!s3_lookup && !s3_replay) begin
      result = `IRM_RES_FAULT;
      code   = s3_code_reg;
    end
  end

  // compatibility pass-through
  wire [2:0] compat_kind = s3_data_reg[`IRM_COMPAT_KIND_HI:`IRM_COMPAT_KIND_LO];
  wire [KIND_W-1:0] pass_kind = (compat_kind == `IRM_COMPAT_KIND_NMI) ? `IRM_KIND_NMI :
      (compat_kind == `IRM_COMPAT_KIND_LOWEST) ? `IRM_KIND_LOWEST : `IRM_KIND_FIXED;
  wire [DEST_W-1:0] pass_dest = {
    {(DEST_W - COMPAT_DEST_W) {1'b0}}, s3_addr_reg[`IRM_MSI_COMPAT_DEST_HI:`IRM_MSI_COMPAT_DEST_LO]
  };

  // stage 4
  reg p4_valid_reg;
  reg dq_valid_reg;
  reg pb_valid_reg;
  reg pf_valid_reg;
  reg [RES_W-1:0] p4_result_reg;
  reg [SLOT_W-1:0] p4_slot_reg;
  reg p4_replay_reg;
  reg [CODE_W-1:0] p4_code_reg;
  reg [RID_W-1:0] p4_rid_reg;
  reg [HANDLE_W-1:0] p4_handle_reg;
  reg p4_epoch_reg;
  reg [DEST_W-1:0] p4_dest_reg;
  reg [VECTOR_W-1:0] p4_vector_reg;
  reg [KIND_W-1:0] p4_kind_reg;
  reg [PDA_W-1:0] p4_pda_reg;
  reg p4_urgent_reg;
  reg [ADDR_W-1:0] p4_addr_reg;
  reg [DATA_W-1:0] p4_data_reg;
  reg [1:0] busy_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p4_valid_reg <= 1'b0;
      dq_valid_reg <= 1'b0;
      pb_valid_reg <= 1'b0;
      pf_valid_reg <= 1'b0;
      busy_reg     <= 2'b00;
    end else begin
      p4_valid_reg <= s3_valid_reg;
      dq_valid_reg <= s3_valid_reg && (result == `IRM_RES_REMAP);
      pb_valid_reg <= s3_valid_reg && (result == `IRM_RES_POST);
      pf_valid_reg <= s3_valid_reg && (result == `IRM_RES_FAULT);
      busy_reg[0]  <= (c1_live && !p1_epoch) || (s2_valid_reg && !s2_epoch_reg) ||
          (s3_valid_reg && !s3_epoch_reg);
      busy_reg[1]  <= (c1_live && p1_epoch) || (s2_valid_reg && s2_epoch_reg) ||
          (s3_valid_reg && s3_epoch_reg);
    end
  end

  always @(posedge clk) begin
    p4_result_reg <= result;
    p4_slot_reg <= s3_slot_reg;
    p4_replay_reg <= s3_replay;
    p4_code_reg <= code;
    p4_rid_reg <= s3_rid_reg;
    p4_handle_reg <= s3_handle_reg;
    p4_epoch_reg <= s3_epoch_reg;
    p4_dest_reg <= s3_pass ? pass_dest : entry[`IRM_ENTRY_DEST_HI:`IRM_ENTRY_DEST_LO];
    p4_vector_reg <= s3_pass ? s3_data_reg[`IRM_COMPAT_VECTOR_HI:`IRM_COMPAT_VECTOR_LO] :
        entry[`IRM_ENTRY_VECTOR_HI:`IRM_ENTRY_VECTOR_LO];
    p4_kind_reg <= s3_pass ? pass_kind : entry[`IRM_ENTRY_KIND_HI:`IRM_ENTRY_KIND_LO];
    p4_pda_reg <= entry[`IRM_ENTRY_PDA_HI:`IRM_ENTRY_PDA_LO];
    p4_urgent_reg <= entry[`IRM_ENTRY_URGENT];
    p4_addr_reg <= s3_addr_reg;
    p4_data_reg <= s3_data_reg;
  end

  // fetch engines
  sk_irm_cache_fetch u_fetch (
      .clk            (clk),
      .rst_n          (rst_n),
      .c1_fill        (c1_fill),
      .c1_replay      (c1_replay),
      .c1_kill        (p1_kill),
      .c1_fetch       (p1_fetch),
      .c1_slot        (p1_slot),
      .c1_inv         (c1_inv),
      .c1_inv_handle  (p1_handle),
      .c1_inv_mask    (c1_inv_mask),
      .c1_stale       (c1_stale),
      .c1_handle      (eng_handle),
      .c1_set         (eng_set),
      .c1_bad         (eng_bad),
      .c2_fetch       (s2_fetch_reg),
      .c2_entry       (fill_entry),
      .c3_miss        (c3_miss),
      .c3_slot        (s3_slot_reg),
      .c3_handle      (s3_handle_reg),
      .c3_set         (s3_set_reg),
      .c3_fetch       (s3_fetch_reg),
      .c3_alloc_ok    (alloc_ok),
      .c3_wait        (c3_wait),
      .c3_entry       (eng_entry),
      .c3_error       (eng_error),
      .c3_range       (eng_range),
      .req_valid      (req_valid),
      .req_ready      (req_ready),
      .req_op         (req_op),
      .req_fetch      (req_fetch),
      .req_slot       (req_slot),
      .fetch_free     (fetch_free),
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

  // outputs
  assign p4_valid = p4_valid_reg;
  assign p4_result = p4_result_reg;
  assign p4_slot = p4_slot_reg;
  assign p4_replay = p4_replay_reg;
  assign p4_code = p4_code_reg;
  assign p4_rid = p4_rid_reg;
  assign p4_handle = p4_handle_reg;
  assign cache_busy = busy_reg;

  assign dq_valid = dq_valid_reg;
  assign dq_dest = p4_dest_reg;
  assign dq_vector = p4_vector_reg;
  assign dq_kind = p4_kind_reg;
  assign dq_epoch = p4_epoch_reg;

  // the pending words fill the first 32 bytes of the descriptor, so address bit 5
  // of the word is zero
  assign pb_valid = pb_valid_reg;
  assign pb_word = {p4_pda_reg, 1'b0, p4_vector_reg[VECTOR_W-1:BIT_W]};
  assign pb_bit = p4_vector_reg[BIT_W-1:0];
  assign pb_urgent = p4_urgent_reg;
  assign pb_epoch = p4_epoch_reg;
  assign pb_rid = p4_rid_reg;
  assign pb_handle = p4_handle_reg;

  assign pf_valid = pf_valid_reg;
  assign pf_code = p4_code_reg;
  assign pf_rid = p4_rid_reg;
  assign pf_handle = p4_handle_reg;
  assign pf_info = {p4_data_reg, p4_addr_reg};

endmodule
