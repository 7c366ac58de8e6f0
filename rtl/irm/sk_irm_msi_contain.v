`include "sk_irm_defs.vh"

module sk_irm_msi_contain (
    input wire clk,
    input wire rst_n,

    input wire [`IRM_RID_W-1:0] check_rid,
    output wire check_hit,
    input wire drop,

    input wire p4_valid,
    input wire [`IRM_RES_W-1:0] p4_result,
    input wire p4_replay,
    input wire [`IRM_CODE_W-1:0] p4_code,
    input wire [`IRM_RID_W-1:0] p4_rid,
    input wire [`IRM_HANDLE_W-1:0] p4_handle,

    input wire rel_valid,
    input wire [`IRM_RID_W-1:0] rel_rid,

    input wire [`IRM_THRESHOLD_W-1:0] cfg_threshold,
    input wire [`IRM_WINDOW_W-1:0] cfg_window,
    input wire cfg_contain_write,
    input wire cfg_contain_drops_clear,

    output wire xf_valid,
    output wire [`IRM_RID_W-1:0] xf_rid,
    output wire [`IRM_HANDLE_W-1:0] xf_handle,
    output wire ev_contain,
    output wire st_contain_full_set,
    output wire [31:0] st_contain_status,
    output wire [31:0] st_contain_drops
);

  localparam N = `IRM_CONTAINS;
  localparam COUNT_W = `IRM_THRESHOLD_W;
  localparam TOTAL_W = `IRM_CONTAIN_W + 1;
  localparam DROPS_W = 32;
  localparam [N-1:0] ONE = 1;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [`IRM_WINDOW_W-1:0] WINDOW_ONE = 1;
  localparam [TOTAL_W-1:0] TOTAL_ONE = 1;
  localparam [DROPS_W-1:0] DROPS_ONE = 1;

  // contain status fields
  localparam STATUS_VALID = 16;
  localparam STATUS_TOTAL_LO = 24;
  localparam STATUS_TOTAL_HI = STATUS_TOTAL_LO + TOTAL_W - 1;

  // table, an entry is counting while valid and stays once contained
  reg [N-1:0] valid_reg;
  reg [N-1:0] contained_reg;
  reg [`IRM_RID_W-1:0] rid_reg[0:N-1];
  reg [COUNT_W-1:0] count_reg[0:N-1];

  reg [`IRM_WINDOW_W-1:0] window_reg;
  reg [TOTAL_W-1:0] total_reg;
  reg last_valid_reg;
  reg [`IRM_RID_W-1:0] last_rid_reg;
  reg [DROPS_W-1:0] drops_reg;

  // results, releases and the threshold, registered on entry
  reg [COUNT_W-1:0] threshold_reg;
  reg fault_valid_reg;
  reg [`IRM_RID_W-1:0] fault_rid_reg;
  reg [`IRM_HANDLE_W-1:0] fault_handle_reg;
  reg rel_valid_reg;
  reg [`IRM_RID_W-1:0] rel_rid_reg;

  reg xf_valid_reg;
  reg [`IRM_RID_W-1:0] xf_rid_reg;
  reg [`IRM_HANDLE_W-1:0] xf_handle_reg;
  reg full_set_reg;

  wire [N-1:0] check_match;
  wire [N-1:0] fault_match;
  wire [N-1:0] rel_match;
  wire [N-1:0] reach;
  wire [COUNT_W-1:0] count_plus[0:N-1];

  // a replay that faulted on the entry or its read counts against its requester
  wire counted_code = p4_code == `IRM_CODE_NOT_PRESENT || p4_code == `IRM_CODE_RESERVED ||
      p4_code == `IRM_CODE_SOURCE || p4_code == `IRM_CODE_TABLE_READ;
  wire counted = p4_valid && p4_replay && p4_result == `IRM_RES_FAULT && counted_code;

  always @(posedge clk) begin
    if (!rst_n) begin
      threshold_reg   <= `IRM_CONTAIN_THRESHOLD_RESET;
      fault_valid_reg <= 1'b0;
      rel_valid_reg   <= 1'b0;
    end else begin
      threshold_reg   <= cfg_threshold;
      fault_valid_reg <= counted;
      rel_valid_reg   <= rel_valid;
    end
  end

  always @(posedge clk) begin
    if (counted) begin
      fault_rid_reg    <= p4_rid;
      fault_handle_reg <= p4_handle;
    end
    if (rel_valid) begin
      rel_rid_reg <= rel_rid;
    end
  end

  // parallel compares of the cycle-1 rid, the fault and the release
  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_entry
      assign check_match[g] = contained_reg[g] && rid_reg[g] == check_rid;
      assign fault_match[g] = valid_reg[g] && rid_reg[g] == fault_rid_reg;
      assign rel_match[g] = rel_valid_reg && valid_reg[g] && rid_reg[g] == rel_rid_reg;
      assign count_plus[g] = count_reg[g] + COUNT_ONE;
      assign reach[g] = count_plus[g] >= threshold_reg;
    end
  endgenerate

  assign check_hit = |check_match;

  wire count_event = fault_valid_reg && threshold_reg != {COUNT_W{1'b0}};
  wire threshold_one = threshold_reg == COUNT_ONE;

  // a known requester counts in its entry, a new one takes the lowest free entry
  wire known = |fault_match;
  wire [N-1:0] free = ~valid_reg;
  wire [N-1:0] first_free = free & ~(free - ONE);
  wire [N-1:0] bump = fault_match & ~contained_reg & {N{count_event}};
  wire [N-1:0] take = first_free & {N{count_event && !known}};
  wire [N-1:0] reached = (bump & reach) | (take & {N{threshold_one}});
  wire full = count_event && !known && (&valid_reg);

  // window end, or a new window from a write of the control register, frees
  // every entry that is not contained. A count of the same cycle still belongs
  // to the window that ends. The threshold is taken a cycle late, so a change
  // of it frees them too, whichever cycle the write pulse comes in.
  wire [`IRM_WINDOW_W-1:0] window_plus = window_reg + WINDOW_ONE;
  wire window_end = cfg_window != {`IRM_WINDOW_W{1'b0}} && window_plus == cfg_window;
  wire window_restart = window_end || cfg_contain_write;
  wire sweep = window_restart || cfg_threshold != threshold_reg;

  // a release wins over a count of the same requester
  wire [N-1:0] contained_next = (contained_reg | reached) & ~rel_match;
  wire [N-1:0] valid_next = sweep ? contained_next : (valid_reg | take) & ~rel_match;
  wire contain_now = |(reached & ~rel_match);
  wire release_contained = |(rel_match & contained_reg);

  reg [TOTAL_W-1:0] total_next;
  always @(*) begin
    total_next = total_reg;
    if (contain_now && !release_contained) begin
      total_next = total_reg + TOTAL_ONE;
    end else if (release_contained && !contain_now) begin
      total_next = total_reg - TOTAL_ONE;
    end
  end

  // drop counter saturates, and a clear keeps a drop of the same cycle
  reg [DROPS_W-1:0] drops_next;
  always @(*) begin
    drops_next = drops_reg;
    if (cfg_contain_drops_clear) begin
      drops_next = drop ? DROPS_ONE : {DROPS_W{1'b0}};
    end else if (drop && drops_reg != {DROPS_W{1'b1}}) begin
      drops_next = drops_reg + DROPS_ONE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg      <= {N{1'b0}};
      contained_reg  <= {N{1'b0}};
      window_reg     <= {`IRM_WINDOW_W{1'b0}};
      total_reg      <= {TOTAL_W{1'b0}};
      last_valid_reg <= 1'b0;
      last_rid_reg   <= {`IRM_RID_W{1'b0}};
      drops_reg      <= {DROPS_W{1'b0}};
      xf_valid_reg   <= 1'b0;
      full_set_reg   <= 1'b0;
    end else begin
      valid_reg      <= valid_next;
      contained_reg  <= contained_next;
      window_reg     <= window_restart ? {`IRM_WINDOW_W{1'b0}} : window_plus;
      total_reg      <= total_next;
      last_valid_reg <= last_valid_reg || contain_now;
      if (contain_now) begin
        last_rid_reg <= fault_rid_reg;
      end
      drops_reg    <= drops_next;
      xf_valid_reg <= contain_now;
      full_set_reg <= full;
    end
  end

  // entry data, qualified by valid
  integer i;
  always @(posedge clk) begin
    for (i = 0; i < N; i = i + 1) begin
      if (take[i]) begin
        rid_reg[i]   <= fault_rid_reg;
        count_reg[i] <= COUNT_ONE;
      end else if (bump[i]) begin
        count_reg[i] <= count_plus[i];
      end
    end
  end

  always @(posedge clk) begin
    if (contain_now) begin
      xf_rid_reg    <= fault_rid_reg;
      xf_handle_reg <= fault_handle_reg;
    end
  end

  assign xf_valid = xf_valid_reg;
  assign xf_rid = xf_rid_reg;
  assign xf_handle = xf_handle_reg;
  assign ev_contain = xf_valid_reg;
  assign st_contain_full_set = full_set_reg;
  assign st_contain_drops = drops_reg;

  assign st_contain_status[`IRM_RID_W-1:0] = last_rid_reg;
  assign st_contain_status[STATUS_VALID] = last_valid_reg;
  assign st_contain_status[STATUS_TOTAL_LO-1:STATUS_VALID+1] = {(STATUS_TOTAL_LO - STATUS_VALID - 1) {1'b0}};
  assign st_contain_status[STATUS_TOTAL_HI:STATUS_TOTAL_LO] = total_reg;
  assign st_contain_status[31:STATUS_TOTAL_HI+1] = {(31 - STATUS_TOTAL_HI) {1'b0}};

endmodule
