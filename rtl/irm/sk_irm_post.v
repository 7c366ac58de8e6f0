`include "sk_irm_defs.vh"

module sk_irm_post (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        dq_valid,
    input  wire [     `IRM_DEST_W-1:0] dq_dest,
    input  wire [   `IRM_VECTOR_W-1:0] dq_vector,
    input  wire [     `IRM_KIND_W-1:0] dq_kind,
    input  wire                        dq_epoch,
    input  wire                        pb_valid,
    input  wire [`IRM_WORD_ADDR_W-1:0] pb_word,
    input  wire [                 5:0] pb_bit,
    input  wire                        pb_urgent,
    input  wire                        pb_epoch,
    input  wire [      `IRM_RID_W-1:0] pb_rid,
    input  wire [   `IRM_HANDLE_W-1:0] pb_handle,
    output wire                        post_space,
    output wire [                 1:0] post_busy,
    input  wire                        own_valid,
    output wire                        own_ready,
    input  wire [     `IRM_DEST_W-1:0] own_dest,
    input  wire [   `IRM_VECTOR_W-1:0] own_vector,
    input  wire [     `IRM_KIND_W-1:0] own_kind,
    output wire                        df_valid,
    output wire [      `IRM_RID_W-1:0] df_rid,
    output wire [   `IRM_HANDLE_W-1:0] df_handle,
    output wire [       `IRM_PA_W-1:0] df_addr,
    output wire                        eng_aw_valid,
    input  wire                        eng_aw_ready,
    output wire [   `IRM_ENGINE_W-1:0] eng_aw_engine,
    output wire [       `IRM_PA_W-1:0] eng_aw_addr,
    output wire [     `IRM_ATOP_W-1:0] eng_aw_atop,
    output wire [                63:0] eng_aw_operand,
    input  wire                        eng_r_valid,
    input  wire [   `IRM_ENGINE_W-1:0] eng_r_engine,
    // only ON, SN, NV and NDST of the control word, in the low lanes, are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ `IRM_AXI_DATA_W-1:0] eng_r_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                        eng_r_error,
    input  wire                        eng_b_valid,
    input  wire [   `IRM_ENGINE_W-1:0] eng_b_engine,
    input  wire                        eng_b_error,
    output wire                        m_int_valid,
    input  wire                        m_int_ready,
    output wire [     `IRM_DEST_W-1:0] m_int_dest,
    output wire [   `IRM_VECTOR_W-1:0] m_int_vector,
    output wire [     `IRM_KIND_W-1:0] m_int_kind
);

  localparam ENGINES = `IRM_ENGINES;
  localparam WORD_BITS = 64;
  localparam WORD_W = `IRM_WORD_ADDR_W;
  localparam DESC_W = `IRM_PDA_W;
  localparam DQ_W = `IRM_DEST_W + `IRM_VECTOR_W + `IRM_KIND_W + 1;
  localparam NOTIFY_W = `IRM_DEST_W + `IRM_VECTOR_W;
  localparam NOTIFY_DEPTH = 4;
  localparam NOTIFY_ADDR_W = 2;
  localparam DQ_COUNT_W = `IRM_DQ_W + 1;
  localparam BUF_COUNT_W = `IRM_PBUF_W + 1;
  localparam PORTS = 3;
  localparam PORT_DQ = 0;
  localparam PORT_NOTIFY = 1;
  localparam PORT_OWN = 2;

  // room for every result the lookup pipeline may still deliver
  localparam SPACE = 6;
  localparam [DQ_COUNT_W-1:0] DQ_ROOM_MAX = `IRM_DQS - SPACE;
  localparam [BUF_COUNT_W-1:0] BUF_ROOM_MAX = `IRM_PBUFS - SPACE;

  wire [WORD_BITS-1:0] pb_mask = {{(WORD_BITS - 1) {1'b0}}, 1'b1} << pb_bit;

  // engine outputs
  wire [ENGINES-1:0] eng_idle;
  wire [ENGINES-1:0] eng_holds_word;
  wire [ENGINES-1:0] eng_merge;
  wire [ENGINES-1:0] eng_freeing;
  wire [ENGINES-1:0] eng_live;
  wire [ENGINES-1:0] eng_ending;
  wire [ENGINES-1:0] eng_epoch;
  wire [ENGINES*WORD_W-1:0] eng_word;
  wire [ENGINES-1:0] issue_req;
  wire [ENGINES-1:0] issue_load;
  wire [ENGINES*WORD_BITS-1:0] issue_operand;
  wire [ENGINES-1:0] notify_req;
  wire [ENGINES*`IRM_DEST_W-1:0] notify_dest;
  wire [ENGINES*`IRM_VECTOR_W-1:0] notify_vector;
  wire [ENGINES-1:0] fault_req;
  wire [ENGINES-1:0] fault_load;
  wire [ENGINES*`IRM_RID_W-1:0] eng_rid;
  wire [ENGINES*`IRM_HANDLE_W-1:0] eng_handle;

  // posting buffer
  wire [ENGINES-1:0] take_engine;
  wire [WORD_W-1:0] take_word;
  wire [WORD_BITS-1:0] take_mask;
  wire take_urgent;
  wire take_epoch;
  wire [`IRM_RID_W-1:0] take_rid;
  wire [`IRM_HANDLE_W-1:0] take_handle;
  wire [1:0] buf_busy;
  wire [BUF_COUNT_W-1:0] buf_count_next;

  sk_irm_post_buffer #(
      .WORD_BITS(WORD_BITS)
  ) u_buffer (
      .clk           (clk),
      .rst_n         (rst_n),
      .pb_valid      (pb_valid),
      .pb_word       (pb_word),
      .pb_mask       (pb_mask),
      .pb_urgent     (pb_urgent),
      .pb_epoch      (pb_epoch),
      .pb_rid        (pb_rid),
      .pb_handle     (pb_handle),
      .eng_merge     (|eng_merge),
      .eng_idle      (eng_idle),
      .eng_freeing   (eng_freeing),
      .eng_holds_word(eng_holds_word),
      .take_engine   (take_engine),
      .take_word     (take_word),
      .take_mask     (take_mask),
      .take_urgent   (take_urgent),
      .take_epoch    (take_epoch),
      .take_rid      (take_rid),
      .take_handle   (take_handle),
      .busy          (buf_busy),
      .count_next    (buf_count_next)
  );

  // atomic address stage
  reg aw_valid_reg;
  reg [`IRM_ENGINE_W-1:0] aw_engine_reg;
  reg [`IRM_PA_W-1:0] aw_addr_reg;
  reg [`IRM_ATOP_W-1:0] aw_atop_reg;
  reg [WORD_BITS-1:0] aw_operand_reg;

  wire [ENGINES-1:0] aw_engine_vec = {{(ENGINES - 1) {1'b0}}, aw_valid_reg} << aw_engine_reg;
  wire aw_done = aw_valid_reg && eng_aw_ready;
  wire aw_free = !aw_valid_reg || eng_aw_ready;
  wire aw_accept = aw_free && (|issue_req);
  wire [ENGINES-1:0] issue_pick;
  wire [ENGINES-1:0] issue_grant = issue_pick & {ENGINES{aw_accept}};
  wire [ENGINES-1:0] issue_done = aw_engine_vec & {ENGINES{aw_done}};
  wire aw_merge = |(eng_merge & aw_engine_vec);

  sk_rr_arb #(
      .N(ENGINES)
  ) u_issue_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (issue_req),
      .advance(aw_accept),
      .grant  (issue_pick)
  );

  // responses
  wire [ENGINES-1:0] b_hit = {{(ENGINES - 1) {1'b0}}, eng_b_valid} << eng_b_engine;
  wire [ENGINES-1:0] r_hit = {{(ENGINES - 1) {1'b0}}, eng_r_valid} << eng_r_engine;
  wire r_on = eng_r_data[`IRM_DESC_ON];
  wire r_sn = eng_r_data[`IRM_DESC_SN];
  wire [`IRM_VECTOR_W-1:0] r_vector = eng_r_data[`IRM_DESC_NV_HI:`IRM_DESC_NV_LO];
  wire [`IRM_DEST_W-1:0] r_dest = eng_r_data[`IRM_DESC_NDST_HI:`IRM_DESC_NDST_LO];

  // notification and fault grants
  wire [ENGINES-1:0] notify_pick;
  wire notify_ready;
  wire notify_push = (|notify_req) && notify_ready;
  wire [ENGINES-1:0] notify_grant = notify_pick & {ENGINES{notify_ready}};
  wire [ENGINES-1:0] fault_grant;

  sk_rr_arb #(
      .N(ENGINES)
  ) u_notify_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (notify_req),
      .advance(notify_push),
      .grant  (notify_pick)
  );

  sk_rr_arb #(
      .N(ENGINES)
  ) u_fault_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (fault_req),
      .advance(|fault_req),
      .grant  (fault_grant)
  );

  // posting engines
  genvar g;
  generate
    for (g = 0; g < ENGINES; g = g + 1) begin : g_engine
      sk_irm_post_engine #(
          .WORD_BITS(WORD_BITS)
      ) u_engine (
          .clk          (clk),
          .rst_n        (rst_n),
          .take         (take_engine[g]),
          .take_word    (take_word),
          .take_mask    (take_mask),
          .take_urgent  (take_urgent),
          .take_epoch   (take_epoch),
          .take_rid     (take_rid),
          .take_handle  (take_handle),
          .pb_valid     (pb_valid),
          .pb_word      (pb_word),
          .pb_mask      (pb_mask),
          .pb_urgent    (pb_urgent),
          .pb_epoch     (pb_epoch),
          .issue_grant  (issue_grant[g]),
          .issue_done   (issue_done[g]),
          .b_hit        (b_hit[g]),
          .b_error      (eng_b_error),
          .r_hit        (r_hit[g]),
          .r_error      (eng_r_error),
          .r_on         (r_on),
          .r_sn         (r_sn),
          .r_vector     (r_vector),
          .r_dest       (r_dest),
          .notify_grant (notify_grant[g]),
          .fault_grant  (fault_grant[g]),
          .idle         (eng_idle[g]),
          .holds_word   (eng_holds_word[g]),
          .merge        (eng_merge[g]),
          .freeing      (eng_freeing[g]),
          .live         (eng_live[g]),
          .ending       (eng_ending[g]),
          .epoch        (eng_epoch[g]),
          .word         (eng_word[g*WORD_W+:WORD_W]),
          .issue_req    (issue_req[g]),
          .issue_load   (issue_load[g]),
          .issue_operand(issue_operand[g*WORD_BITS+:WORD_BITS]),
          .notify_req   (notify_req[g]),
          .notify_dest  (notify_dest[g*`IRM_DEST_W+:`IRM_DEST_W]),
          .notify_vector(notify_vector[g*`IRM_VECTOR_W+:`IRM_VECTOR_W]),
          .fault_req    (fault_req[g]),
          .fault_load   (fault_load[g]),
          .rid          (eng_rid[g*`IRM_RID_W+:`IRM_RID_W]),
          .handle       (eng_handle[g*`IRM_HANDLE_W+:`IRM_HANDLE_W])
      );
    end
  endgenerate

  // engine selects
  reg [`IRM_ENGINE_W-1:0] issue_index;
  reg [WORD_W-1:0] issue_word;
  reg issue_load_sel;
  reg [WORD_BITS-1:0] issue_operand_sel;
  reg [NOTIFY_W-1:0] notify_sel;
  reg [WORD_W-1:0] fault_word;
  reg fault_load_sel;
  reg [`IRM_RID_W-1:0] fault_rid;
  reg [`IRM_HANDLE_W-1:0] fault_handle;
  integer n;
  always @* begin
    issue_index = {`IRM_ENGINE_W{1'b0}};
    issue_word = {WORD_W{1'b0}};
    issue_load_sel = 1'b0;
    issue_operand_sel = {WORD_BITS{1'b0}};
    notify_sel = {NOTIFY_W{1'b0}};
    fault_word = {WORD_W{1'b0}};
    fault_load_sel = 1'b0;
    fault_rid = {`IRM_RID_W{1'b0}};
    fault_handle = {`IRM_HANDLE_W{1'b0}};
    for (n = 0; n < ENGINES; n = n + 1) begin
      issue_index = issue_index | ({`IRM_ENGINE_W{issue_pick[n]}} & n[`IRM_ENGINE_W-1:0]);
      issue_word = issue_word | ({WORD_W{issue_pick[n]}} & eng_word[n*WORD_W+:WORD_W]);
      issue_load_sel = issue_load_sel | (issue_pick[n] & issue_load[n]);
      issue_operand_sel = issue_operand_sel |
          ({WORD_BITS{issue_pick[n]}} & issue_operand[n*WORD_BITS+:WORD_BITS]);
      notify_sel = notify_sel | ({NOTIFY_W{notify_pick[n]}} &
          {notify_dest[n*`IRM_DEST_W+:`IRM_DEST_W], notify_vector[n*`IRM_VECTOR_W+:`IRM_VECTOR_W]});
      fault_word = fault_word | ({WORD_W{fault_grant[n]}} & eng_word[n*WORD_W+:WORD_W]);
      fault_load_sel = fault_load_sel | (fault_grant[n] & fault_load[n]);
      fault_rid = fault_rid | ({`IRM_RID_W{fault_grant[n]}} & eng_rid[n*`IRM_RID_W+:`IRM_RID_W]);
      fault_handle = fault_handle |
          ({`IRM_HANDLE_W{fault_grant[n]}} & eng_handle[n*`IRM_HANDLE_W+:`IRM_HANDLE_W]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_valid_reg <= 1'b0;
    end else if (aw_free) begin
      aw_valid_reg <= |issue_req;
    end
  end

  // the pending word, or the control word at offset 32 of its descriptor
  wire [`IRM_PA_W-1:0] pending_addr = {issue_word, 3'b000};
  wire [`IRM_PA_W-1:0] control_addr = {issue_word[WORD_W-1:WORD_W-DESC_W], `IRM_DESC_CTRL_OFFSET};

  // a merge into the waiting store goes into its operand as well
  always @(posedge clk) begin
    if (aw_accept) begin
      aw_engine_reg  <= issue_index;
      aw_addr_reg    <= issue_load_sel ? control_addr : pending_addr;
      aw_atop_reg    <= issue_load_sel ? `IRM_ATOP_LOAD_SET : `IRM_ATOP_STORE_SET;
      aw_operand_reg <= issue_operand_sel;
    end else if (aw_merge) begin
      aw_operand_reg <= aw_operand_reg | pb_mask;
    end
  end

  assign eng_aw_valid = aw_valid_reg;
  assign eng_aw_engine = aw_engine_reg;
  assign eng_aw_addr = aw_addr_reg;
  assign eng_aw_atop = aw_atop_reg;
  assign eng_aw_operand = aw_operand_reg;

  // descriptor access faults, one a cycle
  reg df_valid_reg;
  reg [`IRM_RID_W-1:0] df_rid_reg;
  reg [`IRM_HANDLE_W-1:0] df_handle_reg;
  reg [`IRM_PA_W-1:0] df_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      df_valid_reg <= 1'b0;
    end else begin
      df_valid_reg <= |fault_req;
    end
  end

  always @(posedge clk) begin
    if (|fault_req) begin
      df_rid_reg <= fault_rid;
      df_handle_reg <= fault_handle;
      df_addr_reg   <= fault_load_sel ? {fault_word[WORD_W-1:WORD_W-DESC_W], `IRM_DESC_CTRL_OFFSET} :
          {fault_word, 3'b000};
    end
  end

  assign df_valid = df_valid_reg;
  assign df_rid = df_rid_reg;
  assign df_handle = df_handle_reg;
  assign df_addr = df_addr_reg;

  // notification queue
  wire notify_head_valid;
  wire notify_pop;
  wire [NOTIFY_W-1:0] notify_head;

  // read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NOTIFY_ADDR_W:0] notify_count;
  /* verilator lint_on UNUSEDSIGNAL */

  sk_fifo #(
      .WIDTH (NOTIFY_W),
      .DEPTH (NOTIFY_DEPTH),
      .ADDR_W(NOTIFY_ADDR_W)
  ) u_notify_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(|notify_req),
      .s_ready(notify_ready),
      .s_data (notify_sel),
      .m_valid(notify_head_valid),
      .m_ready(notify_pop),
      .m_data (notify_head),
      .count  (notify_count)
  );

  // delivery queue
  wire dq_head_valid;
  wire dq_pop;
  wire [DQ_W-1:0] dq_head;
  wire [DQ_COUNT_W-1:0] dq_count;

  // room is promised by post_space, and the bound checker asserts it
  /* verilator lint_off UNUSEDSIGNAL */
  wire dq_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  sk_fifo #(
      .WIDTH (DQ_W),
      .DEPTH (`IRM_DQS),
      .ADDR_W(`IRM_DQ_W)
  ) u_delivery_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(dq_valid),
      .s_ready(dq_ready),
      .s_data ({dq_epoch, dq_kind, dq_vector, dq_dest}),
      .m_valid(dq_head_valid),
      .m_ready(dq_pop),
      .m_data (dq_head),
      .count  (dq_count)
  );

  wire dq_head_epoch = dq_head[DQ_W-1];

  // interrupt port, the choice held until its transfer
  reg port_lock_reg;
  reg [PORTS-1:0] port_lock_grant_reg;

  wire [PORTS-1:0] port_req;
  assign port_req[PORT_DQ] = dq_head_valid;
  assign port_req[PORT_NOTIFY] = notify_head_valid;
  assign port_req[PORT_OWN] = own_valid;

  wire [PORTS-1:0] port_arb_req = port_lock_reg ? port_lock_grant_reg : port_req;
  wire [PORTS-1:0] port_grant;
  wire port_done = m_int_valid && m_int_ready;

  sk_rr_arb #(
      .N(PORTS)
  ) u_port_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (port_arb_req),
      .advance(port_done),
      .grant  (port_grant)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      port_lock_reg       <= 1'b0;
      port_lock_grant_reg <= {PORTS{1'b0}};
    end else begin
      port_lock_reg       <= m_int_valid && !m_int_ready;
      port_lock_grant_reg <= port_grant;
    end
  end

  assign m_int_valid = |port_arb_req;
  assign m_int_dest = ({`IRM_DEST_W{port_grant[PORT_DQ]}} & dq_head[`IRM_DEST_W-1:0]) |
      ({`IRM_DEST_W{port_grant[PORT_NOTIFY]}} & notify_head[NOTIFY_W-1:`IRM_VECTOR_W]) |
      ({`IRM_DEST_W{port_grant[PORT_OWN]}} & own_dest);
  assign m_int_vector =
      ({`IRM_VECTOR_W{port_grant[PORT_DQ]}} & dq_head[`IRM_DEST_W+:`IRM_VECTOR_W]) |
      ({`IRM_VECTOR_W{port_grant[PORT_NOTIFY]}} & notify_head[`IRM_VECTOR_W-1:0]) |
      ({`IRM_VECTOR_W{port_grant[PORT_OWN]}} & own_vector);
  assign m_int_kind =
      ({`IRM_KIND_W{port_grant[PORT_DQ]}} & dq_head[`IRM_DEST_W+`IRM_VECTOR_W+:`IRM_KIND_W]) |
      ({`IRM_KIND_W{port_grant[PORT_NOTIFY]}} & `IRM_KIND_FIXED) |
      ({`IRM_KIND_W{port_grant[PORT_OWN]}} & own_kind);

  assign dq_pop = port_grant[PORT_DQ] && m_int_ready;
  assign notify_pop = port_grant[PORT_NOTIFY] && m_int_ready;
  assign own_ready = port_grant[PORT_OWN] && m_int_ready;

  // delivery queue messages per epoch
  reg [DQ_COUNT_W-1:0] dq_epoch0_count_reg;
  reg [DQ_COUNT_W-1:0] dq_epoch1_count_reg;
  wire dq_pop_done = dq_head_valid && dq_pop;
  wire [DQ_COUNT_W-1:0] dq_push0 = {{(DQ_COUNT_W - 1) {1'b0}}, dq_valid && !dq_epoch};
  wire [DQ_COUNT_W-1:0] dq_push1 = {{(DQ_COUNT_W - 1) {1'b0}}, dq_valid && dq_epoch};
  wire [DQ_COUNT_W-1:0] dq_pop0 = {{(DQ_COUNT_W - 1) {1'b0}}, dq_pop_done && !dq_head_epoch};
  wire [DQ_COUNT_W-1:0] dq_pop1 = {{(DQ_COUNT_W - 1) {1'b0}}, dq_pop_done && dq_head_epoch};
  wire [DQ_COUNT_W-1:0] dq_epoch0_count_next = dq_epoch0_count_reg + dq_push0 - dq_pop0;
  wire [DQ_COUNT_W-1:0] dq_epoch1_count_next = dq_epoch1_count_reg + dq_push1 - dq_pop1;

  wire [DQ_COUNT_W-1:0] dq_count_next = dq_count + {{(DQ_COUNT_W - 1) {1'b0}}, dq_valid} -
      {{(DQ_COUNT_W - 1) {1'b0}}, dq_pop_done};

  // busy from the state of the next cycle: a posting taken by an engine is
  // still in the buffer, and one that ends here is gone
  wire [ENGINES-1:0] eng_stays = eng_live & ~eng_ending;
  wire [1:0] busy_next;
  assign busy_next[0] = (dq_epoch0_count_next != {DQ_COUNT_W{1'b0}}) || buf_busy[0] ||
      (pb_valid && !pb_epoch) || (|(eng_stays & ~eng_epoch));
  assign busy_next[1] = (dq_epoch1_count_next != {DQ_COUNT_W{1'b0}}) || buf_busy[1] ||
      (pb_valid && pb_epoch) || (|(eng_stays & eng_epoch));

  reg [1:0] post_busy_reg;
  reg post_space_reg;

  // post_space is high out of reset because reset empties every queue
  always @(posedge clk) begin
    if (!rst_n) begin
      dq_epoch0_count_reg <= {DQ_COUNT_W{1'b0}};
      dq_epoch1_count_reg <= {DQ_COUNT_W{1'b0}};
      post_busy_reg       <= 2'b00;
      post_space_reg      <= 1'b1;
    end else begin
      dq_epoch0_count_reg <= dq_epoch0_count_next;
      dq_epoch1_count_reg <= dq_epoch1_count_next;
      post_busy_reg       <= busy_next;
      post_space_reg      <= (dq_count_next <= DQ_ROOM_MAX) && (buf_count_next <= BUF_ROOM_MAX);
    end
  end

  assign post_busy  = post_busy_reg;
  assign post_space = post_space_reg;

endmodule
