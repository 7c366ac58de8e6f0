`include "sk_defs.vh"

module sk_evt_queue #(
    parameter ENTRY_SHIFT = 4
) (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire                                  ev0_valid,
    input  wire [            `SK_EVT_TYPE_W-1:0] ev0_type,
    input  wire [              `SK_REASON_W-1:0] ev0_reason,
    input  wire [                 `SK_RID_W-1:0] ev0_rid,
    input  wire                                  ev0_pasid_valid,
    input  wire [               `SK_PASID_W-1:0] ev0_pasid,
    input  wire                                  ev0_write,
    input  wire [                  `SK_VA_W-1:0] ev0_addr,
    input  wire                                  ev1_valid,
    input  wire [            `SK_EVT_TYPE_W-1:0] ev1_type,
    input  wire [              `SK_REASON_W-1:0] ev1_reason,
    input  wire [                 `SK_RID_W-1:0] ev1_rid,
    input  wire                                  ev1_pasid_valid,
    input  wire [               `SK_PASID_W-1:0] ev1_pasid,
    input  wire                                  ev1_write,
    input  wire [                  `SK_VA_W-1:0] ev1_addr,
    input  wire                                  halt_irq,
    input  wire                                  cfg_evt_en,
    input  wire [                 `SK_PPN_W-1:0] cfg_evt_base,
    input  wire [            `SK_RING_LOG_W-1:0] cfg_evt_log,
    input  wire [`SK_RING_OFF_W-ENTRY_SHIFT-1:0] head_entry,
    input  wire                                  tail_load,
    input  wire [`SK_RING_OFF_W-ENTRY_SHIFT-1:0] tail_value,
    input  wire                                  cfg_ovf_clr,
    input  wire                                  cfg_err_clr,
    input  wire                                  cfg_drop_clr,
    output wire                                  aw_valid,
    input  wire                                  aw_ready,
    output wire [            `SK_AXI_ADDR_W-1:0] aw_addr,
    output wire [            `SK_AXI_DATA_W-1:0] aw_data,
    input  wire                                  mb_valid,
    input  wire [              `SK_AXI_ID_W-1:0] mb_id,
    input  wire                                  mb_error,
    output wire                                  written,
    output wire                                  dropped,
    output wire                                  halt_set,
    output wire                                  halt_clear,
    output wire [`SK_RING_OFF_W-ENTRY_SHIFT-1:0] tail,
    output wire                                  st_evt_overflow,
    output wire                                  st_evt_error,
    output wire [                          31:0] st_drop_count
);

  localparam ENT_W = `SK_RING_OFF_W - ENTRY_SHIFT;
  localparam PAGE_ENT_W = `SK_PAGE_4K - ENTRY_SHIFT;
  localparam PAGE_OFF_W = ENT_W - PAGE_ENT_W;
  localparam BASE_HI_W = `SK_PPN_W - PAGE_OFF_W;
  localparam OFFSET_W = `SK_VA_W - `SK_VPN_W;
  localparam KEY_W = `SK_EVT_TYPE_W + `SK_RID_W + 1 + `SK_PASID_W + `SK_VPN_W;
  localparam DEPTH = 8;
  localparam PTR_W = 3;
  localparam CNT_W = PTR_W + 1;
  localparam FLIGHT_MAX = 4;
  localparam FLIGHT_W = 3;
  localparam COUNT_MAX = {`SK_EVT_COUNT_W{1'b1}};

  // input stage
  reg                        in0_valid_reg;
  reg  [          KEY_W-1:0] in0_key_reg;
  reg  [   `SK_REASON_W-1:0] in0_reason_reg;
  reg                        in0_write_reg;
  reg  [       OFFSET_W-1:0] in0_offset_reg;
  reg                        in1_valid_reg;
  reg  [          KEY_W-1:0] in1_key_reg;
  reg  [   `SK_REASON_W-1:0] in1_reason_reg;
  reg                        in1_write_reg;
  reg  [       OFFSET_W-1:0] in1_offset_reg;
  reg                        halt_reg;

  // queue
  reg  [          KEY_W-1:0] key_reg                                             [0:DEPTH-1];
  reg  [   `SK_REASON_W-1:0] reason_reg                                          [0:DEPTH-1];
  reg                        write_reg                                           [0:DEPTH-1];
  reg  [       OFFSET_W-1:0] offset_reg                                          [0:DEPTH-1];
  reg  [`SK_EVT_COUNT_W-1:0] count_field_reg                                     [0:DEPTH-1];
  reg  [          KEY_W-1:0] last_key_reg;
  reg  [          PTR_W-1:0] wr_ptr_reg;
  reg  [          PTR_W-1:0] rd_ptr_reg;
  reg  [          PTR_W-1:0] issue_ptr_reg;
  reg  [          CNT_W-1:0] count_reg;
  reg  [          CNT_W-1:0] issued_reg;
  reg  [       FLIGHT_W-1:0] flight_reg;
  reg  [          CNT_W-1:0] barrier_reg;

  // ring
  reg  [          ENT_W-1:0] tail_reg;
  reg  [          ENT_W-1:0] write_tail_reg;
  reg                        error_reg;
  reg                        rewind_reg;
  reg                        overflow_reg;
  reg  [                1:0] drop_reg;
  reg  [               31:0] drop_count_reg;

  wire [          ENT_W-1:0] ent_mask = ~({ENT_W{1'b1}} << cfg_evt_log);
  wire [          ENT_W-1:0] tail_inc = (tail_reg + 1'b1) & ent_mask;
  wire [          ENT_W-1:0] write_tail_inc = (write_tail_reg + 1'b1) & ent_mask;
  reg                        ring_full_reg;
  reg                        write_full_reg;
  wire                       ring_full = ring_full_reg;
  wire                       write_full = write_full_reg;

  // capture
  always @(posedge clk) begin
    if (!rst_n) begin
      in0_valid_reg <= 1'b0;
      in1_valid_reg <= 1'b0;
      halt_reg      <= 1'b0;
    end else begin
      in0_valid_reg <= ev0_valid;
      in1_valid_reg <= ev1_valid;
      halt_reg      <= halt_irq;
    end
  end

  always @(posedge clk) begin
    in0_key_reg <= {ev0_type, ev0_rid, ev0_pasid_valid, ev0_pasid, ev0_addr[`SK_VA_W-1:OFFSET_W]};
    in0_reason_reg <= ev0_reason;
    in0_write_reg <= ev0_write;
    in0_offset_reg <= ev0_addr[OFFSET_W-1:0];
    in1_key_reg <= {ev1_type, ev1_rid, ev1_pasid_valid, ev1_pasid, ev1_addr[`SK_VA_W-1:OFFSET_W]};
    in1_reason_reg <= ev1_reason;
    in1_write_reg <= ev1_write;
    in1_offset_reg <= ev1_addr[OFFSET_W-1:0];
  end

  // merge or push, source 0 first
  wire [CNT_W-1:0] unissued = count_reg - issued_reg;
  wire issue = aw_valid && aw_ready;
  wire last_open = (unissued != {CNT_W{1'b0}}) && !(issue && (unissued == {{(CNT_W - 1) {1'b0}}, 1'b1}));
  wire v0 = in0_valid_reg && cfg_evt_en;
  wire v1 = in1_valid_reg && cfg_evt_en;
  wire m0 = v0 && last_open && (in0_key_reg == last_key_reg);
  wire p0 = v0 && !m0 && !ring_full && (count_reg != DEPTH[CNT_W-1:0]);
  wire d0 = v0 && !m0 && !p0;
  wire m1 = v1 && ((p0 || m0) ? (in1_key_reg == in0_key_reg) : (last_open && (in1_key_reg == last_key_reg)));
  wire [CNT_W-1:0] count_p0 = count_reg + {{(CNT_W - 1) {1'b0}}, p0};
  wire p1 = v1 && !m1 && !ring_full && (count_p0 != DEPTH[CNT_W-1:0]);
  wire d1 = v1 && !m1 && !p1;

  wire [PTR_W-1:0] last_ptr = wr_ptr_reg - 1'b1;
  wire [PTR_W-1:0] p1_ptr = wr_ptr_reg + {{(PTR_W - 1) {1'b0}}, p0};
  wire [1:0] last_add = {1'b0, m0} + {1'b0, m1 && !p0};
  wire [`SK_EVT_COUNT_W:0] last_sum = {1'b0, count_field_reg[last_ptr]} + {{(`SK_EVT_COUNT_W - 1) {1'b0}}, last_add};
  wire [`SK_EVT_COUNT_W-1:0] last_count = last_sum[`SK_EVT_COUNT_W] ? COUNT_MAX : last_sum[`SK_EVT_COUNT_W-1:0];
  wire [`SK_EVT_COUNT_W-1:0] p0_count = m1 ? `SK_EVT_COUNT_W'd2 : `SK_EVT_COUNT_W'd1;

  // write responses
  wire resp = mb_valid && (mb_id == `SK_AXI_ID_EVT_WR);
  wire pop = resp && !mb_error && !rewind_reg;
  wire fail = resp && mb_error && !rewind_reg;
  wire [FLIGHT_W-1:0] flight_next = flight_reg + {{(FLIGHT_W - 1) {1'b0}}, issue} - {{(FLIGHT_W - 1) {1'b0}}, resp};
  wire rewind = rewind_reg && (flight_next == {FLIGHT_W{1'b0}});
  wire [CNT_W-1:0] count_next = count_p0 + {{(CNT_W - 1) {1'b0}}, p1} - {{(CNT_W - 1) {1'b0}}, pop};

  // entry fields
  always @(posedge clk) begin
    if (p0) begin
      key_reg[wr_ptr_reg]         <= in0_key_reg;
      reason_reg[wr_ptr_reg]      <= in0_reason_reg;
      write_reg[wr_ptr_reg]       <= in0_write_reg;
      offset_reg[wr_ptr_reg]      <= in0_offset_reg;
      count_field_reg[wr_ptr_reg] <= p0_count;
    end
    if (p1) begin
      key_reg[p1_ptr]         <= in1_key_reg;
      reason_reg[p1_ptr]      <= in1_reason_reg;
      write_reg[p1_ptr]       <= in1_write_reg;
      offset_reg[p1_ptr]      <= in1_offset_reg;
      count_field_reg[p1_ptr] <= `SK_EVT_COUNT_W'd1;
    end
    if (last_add != 2'd0) begin
      count_field_reg[last_ptr] <= last_count;
    end
  end

  // queue control
  always @(posedge clk) begin
    if (!rst_n) begin
      last_key_reg  <= {KEY_W{1'b0}};
      wr_ptr_reg    <= {PTR_W{1'b0}};
      rd_ptr_reg    <= {PTR_W{1'b0}};
      issue_ptr_reg <= {PTR_W{1'b0}};
      count_reg     <= {CNT_W{1'b0}};
      issued_reg    <= {CNT_W{1'b0}};
      flight_reg    <= {FLIGHT_W{1'b0}};
      barrier_reg   <= {CNT_W{1'b0}};
    end else begin
      if (p1) begin
        last_key_reg <= in1_key_reg;
      end else if (p0) begin
        last_key_reg <= in0_key_reg;
      end
      wr_ptr_reg <= wr_ptr_reg + {{(PTR_W - 1) {1'b0}}, p0} + {{(PTR_W - 1) {1'b0}}, p1};
      count_reg  <= count_next;
      flight_reg <= flight_next;
      if (pop) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      if (rewind) begin
        issue_ptr_reg <= rd_ptr_reg;
        issued_reg    <= {CNT_W{1'b0}};
      end else begin
        if (issue) begin
          issue_ptr_reg <= issue_ptr_reg + 1'b1;
        end
        issued_reg <= issued_reg + {{(CNT_W - 1) {1'b0}}, issue} - {{(CNT_W - 1) {1'b0}}, pop};
      end

      // entries that must be written before the halted interrupt goes out
      if (halt_reg) begin
        barrier_reg <= count_next;
      end else if (pop && (barrier_reg != {CNT_W{1'b0}})) begin
        barrier_reg <= barrier_reg - 1'b1;
      end
    end
  end

  // fullness from the pointers of the next cycle and the head of this one, so
  // that a head moved in this cycle counts a cycle late
  wire tail_load_now = tail_load && !cfg_evt_en;
  wire [ENT_W-1:0] tail_next = tail_load_now ? tail_value : pop ? tail_inc : tail_reg;
  wire [ENT_W-1:0] write_tail_next = tail_load_now ? tail_value : rewind ? tail_reg :
      issue ? write_tail_inc : write_tail_reg;

  wire [ENT_W-1:0] tail_two = (tail_reg + {{(ENT_W - 2) {1'b0}}, 2'd2}) & ent_mask;
  wire [ENT_W-1:0] write_tail_two = (write_tail_reg + {{(ENT_W - 2) {1'b0}}, 2'd2}) & ent_mask;
  wire [ENT_W-1:0] load_inc = (tail_value + 1'b1) & ent_mask;
  wire full_stay = (tail_inc == head_entry);
  wire full_pop = (tail_two == head_entry);
  wire full_load = (load_inc == head_entry);
  wire write_full_stay = (write_tail_inc == head_entry);
  wire write_full_issue = (write_tail_two == head_entry);

  always @(posedge clk) begin
    if (!rst_n) begin
      ring_full_reg  <= 1'b0;
      write_full_reg <= 1'b0;
    end else begin
      ring_full_reg <= tail_load_now ? full_load : pop ? full_pop : full_stay;
      write_full_reg <= tail_load_now ? full_load : rewind ? full_stay :
          issue ? write_full_issue : write_full_stay;
    end
  end

  // ring pointers and error
  always @(posedge clk) begin
    if (!rst_n) begin
      tail_reg       <= {ENT_W{1'b0}};
      write_tail_reg <= {ENT_W{1'b0}};
      error_reg      <= 1'b0;
      rewind_reg     <= 1'b0;
    end else begin
      tail_reg       <= tail_next;
      write_tail_reg <= write_tail_next;

      // after an error response nothing more is written until software
      // clears the error, and writes in flight are written again
      if (fail) begin
        error_reg  <= 1'b1;
        rewind_reg <= 1'b1;
      end else begin
        if (cfg_err_clr) begin
          error_reg <= 1'b0;
        end
        if (rewind) begin
          rewind_reg <= 1'b0;
        end
      end
    end
  end

  // drops
  wire [32:0] drop_sum = {1'b0, (cfg_drop_clr ? 32'd0 : drop_count_reg)} + {31'd0, drop_reg[1]} + {31'd0, drop_reg[0]};
  always @(posedge clk) begin
    if (!rst_n) begin
      drop_reg       <= 2'b00;
      drop_count_reg <= 32'd0;
      overflow_reg   <= 1'b0;
    end else begin
      drop_reg       <= {d1, d0};
      drop_count_reg <= drop_sum[32] ? 32'hFFFF_FFFF : drop_sum[31:0];
      if (|drop_reg) begin
        overflow_reg <= 1'b1;
      end else if (cfg_ovf_clr) begin
        overflow_reg <= 1'b0;
      end
    end
  end

  // ring page: the carry out of the low page bits picks the base or the base
  // plus one, which is kept in a register because the base only changes while
  // the ring is disabled
  reg [BASE_HI_W-1:0] base_inc_reg;
  always @(posedge clk) begin
    base_inc_reg <= cfg_evt_base[`SK_PPN_W-1:PAGE_OFF_W] + 1'b1;
  end

  wire [PAGE_OFF_W:0] page_low = {1'b0, cfg_evt_base[PAGE_OFF_W-1:0]} + {1'b0, write_tail_reg[ENT_W-1:PAGE_ENT_W]};
  wire [BASE_HI_W-1:0] page_high = page_low[PAGE_OFF_W] ? base_inc_reg : cfg_evt_base[`SK_PPN_W-1:PAGE_OFF_W];
  wire [`SK_PPN_W-1:0] page = {page_high, page_low[PAGE_OFF_W-1:0]};
  wire [KEY_W-1:0] issue_key = key_reg[issue_ptr_reg];
  reg [`SK_EVT_W-1:0] record;
  always @* begin
    record = {`SK_EVT_W{1'b0}};
    {record[`SK_EVT_TYPE_HI:`SK_EVT_TYPE_LO], record[`SK_EVT_RID_HI:`SK_EVT_RID_LO],
     record[`SK_EVT_PASID_V], record[`SK_EVT_PASID_HI:`SK_EVT_PASID_LO],
     record[`SK_EVT_ADDR_HI:`SK_EVT_ADDR_LO+OFFSET_W]} = issue_key;
    record[`SK_EVT_ADDR_LO+OFFSET_W-1:`SK_EVT_ADDR_LO] = offset_reg[issue_ptr_reg];
    record[`SK_EVT_REASON_HI:`SK_EVT_REASON_LO] = reason_reg[issue_ptr_reg];
    record[`SK_EVT_WRITE] = write_reg[issue_ptr_reg];
    record[`SK_EVT_COUNT_HI:`SK_EVT_COUNT_LO] = count_field_reg[issue_ptr_reg];
  end

  assign aw_valid = cfg_evt_en && !error_reg && !rewind_reg && (unissued != {CNT_W{1'b0}}) &&
      (flight_reg != FLIGHT_MAX[FLIGHT_W-1:0]) && !write_full;
  assign aw_addr = {page, write_tail_reg[PAGE_ENT_W-1:0], {ENTRY_SHIFT{1'b0}}};
  assign aw_data = record;

  assign written = pop;
  assign dropped = |drop_reg;
  assign halt_set = halt_reg;
  assign halt_clear = (barrier_reg == {CNT_W{1'b0}}) || error_reg || !cfg_evt_en || ring_full;
  assign tail = tail_reg;
  assign st_evt_overflow = overflow_reg;
  assign st_evt_error = error_reg;
  assign st_drop_count = drop_count_reg;

endmodule
