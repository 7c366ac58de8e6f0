`include "sk_irm_defs.vh"

module sk_irm_msi_slots (
    input wire clk,
    input wire rst_n,

    input wire take_valid,
    input wire [`IRM_RID_W-1:0] take_rid,
    input wire [`IRM_HANDLE_W-1:0] take_handle,
    input wire [`IRM_MSI_ADDR_W-1:0] take_addr,
    input wire [`IRM_MSI_DATA_W-1:0] take_data,
    output wire [`IRM_SLOT_W-1:0] take_slot,
    output wire take_space,

    input wire replay_valid,
    input wire [`IRM_SLOT_W-1:0] replay_slot,

    input wire relook_valid,
    output wire relook_any,
    output wire relook_more,
    output wire [`IRM_SLOT_W-1:0] relook_slot,

    input wire [`IRM_SLOT_W-1:0] read_slot,
    output wire [`IRM_RID_W-1:0] read_rid,
    output wire [`IRM_HANDLE_W-1:0] read_handle,
    output wire [`IRM_MSI_ADDR_W-1:0] read_addr,
    output wire [`IRM_MSI_DATA_W-1:0] read_data,

    input wire kill_valid,
    input wire [`IRM_SLOT_W-1:0] kill_slot,

    input wire p4_valid,
    input wire [`IRM_RES_W-1:0] p4_result,
    input wire [`IRM_SLOT_W-1:0] p4_slot
);

  localparam N = `IRM_SLOTS;
  localparam [N-1:0] ONE = 1;

  // slot states, a slot in none of the three is in the pipeline
  reg [N-1:0] free_reg;
  reg [N-1:0] wait_reg;
  reg [N-1:0] parked_reg;
  reg [`IRM_SLOT_W-1:0] take_slot_reg;

  // interrupt of each slot
  reg [`IRM_RID_W-1:0] rid_reg[0:N-1];
  reg [`IRM_HANDLE_W-1:0] handle_reg[0:N-1];
  reg [`IRM_MSI_ADDR_W-1:0] addr_reg[0:N-1];
  reg [`IRM_MSI_DATA_W-1:0] data_reg[0:N-1];

  wire [N-1:0] relook_grant;

  // events of this cycle
  wire p4_end = p4_valid && (p4_result == `IRM_RES_REMAP || p4_result == `IRM_RES_POST ||
      p4_result == `IRM_RES_FAULT);
  wire p4_miss = p4_valid && p4_result == `IRM_RES_MISS;
  wire p4_park = p4_valid && p4_result == `IRM_RES_PARK;

  wire [N-1:0] current = ONE << take_slot_reg;
  wire [N-1:0] take_onehot = current & {N{take_valid}};
  wire [N-1:0] replay_onehot = (ONE << replay_slot) & {N{replay_valid}};
  wire [N-1:0] relook_onehot = relook_grant & {N{relook_valid}};
  wire [N-1:0] kill_onehot = (ONE << kill_slot) & {N{kill_valid}};
  wire [N-1:0] p4_onehot = ONE << p4_slot;
  wire [N-1:0] end_onehot = p4_onehot & {N{p4_end}};
  wire [N-1:0] miss_onehot = p4_onehot & {N{p4_miss}};
  wire [N-1:0] park_onehot = p4_onehot & {N{p4_park}};

  wire [N-1:0] free_next = (free_reg & ~take_onehot) | kill_onehot | end_onehot;
  wire [N-1:0] wait_next = (wait_reg & ~replay_onehot) | miss_onehot;
  wire [N-1:0] parked_next = (parked_reg & ~relook_onehot) | park_onehot;

  // next free slot, picked from this cycle's free slots so that the port
  // reaches only the last multiplexer. A slot freed in this cycle waits a cycle.
  wire [N-1:0] free_other = free_reg & ~current;
  wire [N-1:0] first_any = free_reg & ~(free_reg - ONE);
  wire [N-1:0] first_other = free_other & ~(free_other - ONE);
  wire [`IRM_SLOT_W-1:0] first_any_slot;
  wire [`IRM_SLOT_W-1:0] first_other_slot;
  wire [`IRM_SLOT_W-1:0] take_slot_next = take_valid ? first_other_slot : first_any_slot;

  sk_onehot_index #(
      .N(N),
      .W(`IRM_SLOT_W)
  ) u_any_index (
      .onehot(first_any),
      .index (first_any_slot)
  );

  sk_onehot_index #(
      .N(N),
      .W(`IRM_SLOT_W)
  ) u_other_index (
      .onehot(first_other),
      .index (first_other_slot)
  );

  assign take_space = take_valid ? |free_other : |free_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      free_reg      <= {N{1'b1}};
      wait_reg      <= {N{1'b0}};
      parked_reg    <= {N{1'b0}};
      take_slot_reg <= {`IRM_SLOT_W{1'b0}};
    end else begin
      free_reg      <= free_next;
      wait_reg      <= wait_next;
      parked_reg    <= parked_next;
      take_slot_reg <= take_slot_next;
    end
  end

  always @(posedge clk) begin
    if (take_valid) begin
      rid_reg[take_slot_reg]    <= take_rid;
      handle_reg[take_slot_reg] <= take_handle;
      addr_reg[take_slot_reg]   <= take_addr;
      data_reg[take_slot_reg]   <= take_data;
    end
  end

  // parked slots are looked up again round robin
  sk_rr_arb #(
      .N(N)
  ) u_relook_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (parked_reg),
      .advance(relook_valid),
      .grant  (relook_grant)
  );

  assign relook_any  = |parked_reg;
  assign relook_more = |parked_next;

  sk_onehot_index #(
      .N(N),
      .W(`IRM_SLOT_W)
  ) u_relook_index (
      .onehot(relook_grant),
      .index (relook_slot)
  );

  assign take_slot   = take_slot_reg;
  assign read_rid    = rid_reg[read_slot];
  assign read_handle = handle_reg[read_slot];
  assign read_addr   = addr_reg[read_slot];
  assign read_data   = data_reg[read_slot];

endmodule
