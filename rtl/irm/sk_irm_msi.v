`include "sk_irm_defs.vh"

module sk_irm_msi (
    input wire clk,
    input wire rst_n,

    input wire s_msi_valid,
    output wire s_msi_ready,
    input wire [`IRM_RID_W-1:0] s_msi_rid,
    input wire [`IRM_MSI_ADDR_W-1:0] s_msi_addr,
    input wire [`IRM_MSI_DATA_W-1:0] s_msi_data,

    output wire p1_valid,
    output wire [`IRM_OP_W-1:0] p1_op,
    output wire [`IRM_SLOT_W-1:0] p1_slot,
    output wire [`IRM_FETCH_W-1:0] p1_fetch,
    output wire [`IRM_RID_W-1:0] p1_rid,
    output wire [`IRM_HANDLE_W-1:0] p1_handle,
    output wire [`IRM_SET_W-1:0] p1_set,
    output wire [`IRM_MSI_ADDR_W-1:0] p1_addr,
    output wire [`IRM_MSI_DATA_W-1:0] p1_data,
    output wire [`IRM_CODE_W-1:0] p1_code,
    output wire [4:0] p1_count,
    output wire p1_kill,
    output wire p1_epoch,

    input wire req_valid,
    output wire req_ready,
    input wire [`IRM_OP_W-1:0] req_op,
    input wire [`IRM_FETCH_W-1:0] req_fetch,
    input wire [`IRM_SLOT_W-1:0] req_slot,
    input wire fetch_free,
    output wire alloc_ok,

    input wire p4_valid,
    input wire [`IRM_RES_W-1:0] p4_result,
    input wire [`IRM_SLOT_W-1:0] p4_slot,
    input wire p4_replay,
    input wire [`IRM_CODE_W-1:0] p4_code,
    input wire [`IRM_RID_W-1:0] p4_rid,
    input wire [`IRM_HANDLE_W-1:0] p4_handle,

    input wire post_space,

    input wire cop_valid,
    output wire cop_ready,
    input wire [`IRM_OP_W-1:0] cop_op,
    input wire [`IRM_HANDLE_W-1:0] cop_handle,
    input wire [4:0] cop_count,

    input wire rel_valid,
    output wire rel_ready,
    input wire [`IRM_RID_W-1:0] rel_rid,

    output wire epoch,
    output wire [1:0] msi_busy,

    output wire xf_valid,
    output wire [`IRM_RID_W-1:0] xf_rid,
    output wire [`IRM_HANDLE_W-1:0] xf_handle,
    output wire ev_contain,

    input wire [`IRM_TABLE_SIZE_W-1:0] cfg_table_size,
    input wire cfg_compat_pass,
    input wire [`IRM_THRESHOLD_W-1:0] cfg_threshold,
    input wire [`IRM_WINDOW_W-1:0] cfg_window,
    input wire cfg_contain_write,
    input wire cfg_contain_drops_clear,

    output wire st_contain_full_set,
    output wire [31:0] st_contain_status,
    output wire [31:0] st_contain_drops
);

  localparam COUNT_W = 5;
  localparam HANDLE_W = `IRM_HANDLE_W;
  localparam SET_W = `IRM_SET_W;
  localparam SKEW_W = HANDLE_W - SET_W;

  // set columns of handle bits 6 to 15
  localparam [SET_W-1:0] SET_COLUMN_6 = 6'd13;
  localparam [SET_W-1:0] SET_COLUMN_7 = 6'd35;
  localparam [SET_W-1:0] SET_COLUMN_8 = 6'd59;
  localparam [SET_W-1:0] SET_COLUMN_9 = 6'd56;
  localparam [SET_W-1:0] SET_COLUMN_10 = 6'd36;
  localparam [SET_W-1:0] SET_COLUMN_11 = 6'd15;
  localparam [SET_W-1:0] SET_COLUMN_12 = 6'd26;
  localparam [SET_W-1:0] SET_COLUMN_13 = 6'd33;
  localparam [SET_W-1:0] SET_COLUMN_14 = 6'd23;
  localparam [SET_W-1:0] SET_COLUMN_15 = 6'd61;
  localparam [SKEW_W*SET_W-1:0] SET_COLUMNS = {
    SET_COLUMN_15,
    SET_COLUMN_14,
    SET_COLUMN_13,
    SET_COLUMN_12,
    SET_COLUMN_11,
    SET_COLUMN_10,
    SET_COLUMN_9,
    SET_COLUMN_8,
    SET_COLUMN_7,
    SET_COLUMN_6
  };

  // a re-lookup waits until the one before it has left cycle 4, so that it
  // sees fetch_free after that one took an engine
  localparam RELOOK_GAP = 4;
  localparam RELOOK_C3 = 2;

  reg ready_reg;
  reg [RELOOK_GAP-1:0] relook_age_reg;
  reg epoch_reg;

  // stage 1
  reg valid_reg;
  reg [`IRM_OP_W-1:0] op_reg;
  reg [`IRM_OP_W-1:0] op_next;
  reg [`IRM_SLOT_W-1:0] slot_reg;
  reg [`IRM_FETCH_W-1:0] fetch_reg;
  reg [`IRM_RID_W-1:0] rid_reg;
  reg [`IRM_HANDLE_W-1:0] handle_reg;
  reg [SET_W-1:0] set_reg;
  reg [`IRM_MSI_ADDR_W-1:0] addr_reg;
  reg [`IRM_MSI_DATA_W-1:0] data_reg;
  reg [`IRM_CODE_W-1:0] code_reg;
  reg [COUNT_W-1:0] count_reg;

  wire [`IRM_OP_W-1:0] decode_op;
  wire [`IRM_CODE_W-1:0] decode_code;
  wire [`IRM_HANDLE_W-1:0] decode_handle;

  wire [`IRM_SLOT_W-1:0] take_slot;
  wire take_space;
  wire relook_any;
  wire relook_more;
  wire [`IRM_SLOT_W-1:0] relook_slot;
  wire [`IRM_SLOT_W-1:0] read_slot;
  wire [`IRM_RID_W-1:0] read_rid;
  wire [`IRM_HANDLE_W-1:0] read_handle;
  wire [`IRM_MSI_ADDR_W-1:0] read_addr;
  wire [`IRM_MSI_DATA_W-1:0] read_data;
  wire contain_hit;

  // cycle 0 decode of the port
  sk_irm_msi_decode u_decode (
      .addr           (s_msi_addr[`IRM_MSI_HANDLE_HI:0]),
      .data           (s_msi_data[`IRM_HANDLE_W-1:0]),
      .cfg_table_size (cfg_table_size),
      .cfg_compat_pass(cfg_compat_pass),
      .op             (decode_op),
      .code           (decode_code),
      .handle         (decode_handle)
  );

  // entry arbiter, the port owns every cycle in which ready is high
  wire msi_go = s_msi_valid && ready_reg;
  wire inner_turn = !ready_reg;
  wire req_room = req_op == `IRM_OP_FILL || post_space;
  wire relook_ok = fetch_free && post_space && relook_age_reg == {RELOOK_GAP{1'b0}};
  wire cop_go = inner_turn && cop_valid;
  wire req_go = inner_turn && !cop_valid && req_valid && req_room;
  wire relook_go = inner_turn && !cop_valid && !req_valid && relook_any && relook_ok;
  wire replay_go = req_go && req_op == `IRM_OP_REPLAY;

  // ready is promised a cycle ahead, so it falls for an internal request
  // that is still waiting at the end of this cycle
  wire [RELOOK_GAP-1:0] relook_age_next = {relook_age_reg[RELOOK_GAP-2:0], relook_go};
  wire relook_ok_next = fetch_free && post_space && relook_age_next == {RELOOK_GAP{1'b0}};
  wire cop_wait = cop_valid && !cop_go;
  wire req_wait = req_valid && !req_go;
  wire relook_wait = relook_more && relook_ok_next;
  wire ready_next = take_space && post_space && !cop_wait && !req_wait && !relook_wait;

  always @(*) begin
    op_next = op_reg;
    if (cop_go) begin
      op_next = cop_op;
    end else if (req_go) begin
      op_next = req_op;
    end else if (relook_go) begin
      op_next = `IRM_OP_LOOKUP;
    end else if (msi_go) begin
      op_next = decode_op;
    end
  end

  assign read_slot = replay_go ? req_slot : relook_slot;

  // cache set index. Handle bits 5:0 pass straight through and each higher
  // bit XORs in its own column, so aligned blocks of handles with small vector
  // numbers spread over the sets. It is formed here so that the cycle-1 tag
  // read starts from a register.
  function [SET_W-1:0] set_of;
    input [HANDLE_W-1:0] handle;
    integer bit_index;
    begin
      set_of = handle[SET_W-1:0];
      for (bit_index = 0; bit_index < SKEW_W; bit_index = bit_index + 1) begin
        if (handle[SET_W+bit_index]) begin
          set_of = set_of ^ SET_COLUMNS[bit_index*SET_W+:SET_W];
        end
      end
    end
  endfunction

  // a new miss may take a free engine only while no slot is parked and no
  // re-lookup is in the pipeline, so freed engines go to parked slots in their
  // round-robin order and a parked slot never loses to newer misses
  wire p4_park = p4_valid && p4_result == `IRM_RES_PARK;
  wire park_hold = relook_any || (|relook_age_reg) || p4_park;

  assign alloc_ok = relook_age_reg[RELOOK_C3] || !park_hold;

  // stage-1 registers
  wire flip = valid_reg && op_reg == `IRM_OP_FLIP;

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg      <= 1'b0;
      relook_age_reg <= {RELOOK_GAP{1'b0}};
      epoch_reg      <= 1'b0;
      valid_reg      <= 1'b0;
      op_reg         <= `IRM_OP_LOOKUP;
    end else begin
      ready_reg      <= ready_next;
      relook_age_reg <= relook_age_next;
      epoch_reg      <= epoch_reg ^ flip;
      valid_reg      <= msi_go || cop_go || req_go || relook_go;
      op_reg         <= op_next;
    end
  end

  always @(posedge clk) begin
    if (msi_go) begin
      slot_reg   <= take_slot;
      rid_reg    <= s_msi_rid;
      handle_reg <= decode_handle;
      set_reg    <= set_of(decode_handle);
      addr_reg   <= s_msi_addr;
      data_reg   <= s_msi_data;
      code_reg   <= decode_code;
    end else if (replay_go || relook_go) begin
      slot_reg   <= read_slot;
      rid_reg    <= read_rid;
      handle_reg <= read_handle;
      set_reg    <= set_of(read_handle);
      addr_reg   <= read_addr;
      data_reg   <= read_data;
    end else if (cop_go) begin
      handle_reg <= cop_handle;
      count_reg  <= cop_count;
    end
    if (req_go) begin
      fetch_reg <= req_fetch;
    end
  end

  // cycle 1 containment drop and epoch
  wire interrupt_op = op_reg == `IRM_OP_LOOKUP || op_reg == `IRM_OP_PASS ||
      op_reg == `IRM_OP_FAULT || op_reg == `IRM_OP_REPLAY;
  wire entry_op = op_reg == `IRM_OP_LOOKUP || op_reg == `IRM_OP_PASS || op_reg == `IRM_OP_REPLAY;
  wire kill = valid_reg && interrupt_op && contain_hit;
  wire busy = valid_reg && entry_op && !contain_hit;

  sk_irm_msi_slots u_slots (
      .clk         (clk),
      .rst_n       (rst_n),
      .take_valid  (msi_go),
      .take_rid    (s_msi_rid),
      .take_handle (decode_handle),
      .take_addr   (s_msi_addr),
      .take_data   (s_msi_data),
      .take_slot   (take_slot),
      .take_space  (take_space),
      .replay_valid(replay_go),
      .replay_slot (req_slot),
      .relook_valid(relook_go),
      .relook_any  (relook_any),
      .relook_more (relook_more),
      .relook_slot (relook_slot),
      .read_slot   (read_slot),
      .read_rid    (read_rid),
      .read_handle (read_handle),
      .read_addr   (read_addr),
      .read_data   (read_data),
      .kill_valid  (kill),
      .kill_slot   (slot_reg),
      .p4_valid    (p4_valid),
      .p4_result   (p4_result),
      .p4_slot     (p4_slot)
  );

  sk_irm_msi_contain u_contain (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .check_rid              (rid_reg),
      .check_hit              (contain_hit),
      .drop                   (kill),
      .p4_valid               (p4_valid),
      .p4_result              (p4_result),
      .p4_replay              (p4_replay),
      .p4_code                (p4_code),
      .p4_rid                 (p4_rid),
      .p4_handle              (p4_handle),
      .rel_valid              (rel_valid),
      .rel_rid                (rel_rid),
      .cfg_threshold          (cfg_threshold),
      .cfg_window             (cfg_window),
      .cfg_contain_write      (cfg_contain_write),
      .cfg_contain_drops_clear(cfg_contain_drops_clear),
      .xf_valid               (xf_valid),
      .xf_rid                 (xf_rid),
      .xf_handle              (xf_handle),
      .ev_contain             (ev_contain),
      .st_contain_full_set    (st_contain_full_set),
      .st_contain_status      (st_contain_status),
      .st_contain_drops       (st_contain_drops)
  );

  assign s_msi_ready = ready_reg;
  assign cop_ready = cop_go;
  assign req_ready = req_go;
  assign rel_ready = 1'b1;

  assign p1_valid = valid_reg;
  assign p1_op = op_reg;
  assign p1_slot = slot_reg;
  assign p1_fetch = fetch_reg;
  assign p1_rid = rid_reg;
  assign p1_handle = handle_reg;
  assign p1_set = set_reg;
  assign p1_addr = addr_reg;
  assign p1_data = data_reg;
  assign p1_code = code_reg;
  assign p1_count = count_reg;
  assign p1_kill = kill;
  assign p1_epoch = epoch_reg;

  assign epoch = epoch_reg;
  assign msi_busy = {busy && epoch_reg, busy && !epoch_reg};

endmodule
