`include "sk_irm_defs.vh"

module sk_irm_log #(
    parameter PAGE_SHIFT = 12
) (
    input  wire                                       clk,
    input  wire                                       rst_n,
    input  wire                                       pf_valid,
    input  wire [                    `IRM_CODE_W-1:0] pf_code,
    input  wire [                     `IRM_RID_W-1:0] pf_rid,
    input  wire [                  `IRM_HANDLE_W-1:0] pf_handle,
    input  wire [`IRM_REC_INFO_HI-`IRM_REC_INFO_LO:0] pf_info,
    input  wire                                       df_valid,
    input  wire [                     `IRM_RID_W-1:0] df_rid,
    input  wire [                  `IRM_HANDLE_W-1:0] df_handle,
    input  wire [                      `IRM_PA_W-1:0] df_addr,
    input  wire                                       xf_valid,
    input  wire [                     `IRM_RID_W-1:0] xf_rid,
    input  wire [                  `IRM_HANDLE_W-1:0] xf_handle,
    input  wire                                       cf_valid,
    input  wire [                    `IRM_CODE_W-1:0] cf_code,
    input  wire [              `IRM_RING_INDEX_W-1:0] cf_index,
    input  wire                                       ev_cwait,
    input  wire                                       ev_halted,
    input  wire                                       ev_contain,
    input  wire                                       cfg_log_en,
    input  wire [           `IRM_PA_W-PAGE_SHIFT-1:0] cfg_log_base,
    input  wire [               `IRM_RING_SIZE_W-1:0] cfg_log_size,
    input  wire [              `IRM_RING_INDEX_W-1:0] cfg_log_head,
    input  wire                                       cfg_log_tail_write,
    input  wire [              `IRM_RING_INDEX_W-1:0] cfg_log_tail_data,
    input  wire                                       cfg_log_drops_clear,
    input  wire                                       cfg_msg_en,
    input  wire [                    `IRM_DEST_W-1:0] cfg_msg_dest,
    input  wire [                  `IRM_VECTOR_W-1:0] cfg_msg_vector,
    input  wire [                    `IRM_KIND_W-1:0] cfg_msg_kind,
    input  wire [                     `IRM_IRQ_W-1:0] cfg_irq_enable,
    input  wire [                     `IRM_IRQ_W-1:0] cfg_irq_clear,
    output wire [              `IRM_RING_INDEX_W-1:0] st_log_tail,
    output wire [                `IRM_APB_DATA_W-1:0] st_log_drops,
    output wire                                       st_log_overflow_set,
    output wire                                       st_log_error_set,
    output wire [                     `IRM_IRQ_W-1:0] st_irq_status,
    output wire                                       log_aw_valid,
    input  wire                                       log_aw_ready,
    output wire [                `IRM_AXI_ADDR_W-1:0] log_aw_addr,
    output wire [                     `IRM_REC_W-1:0] log_aw_data,
    input  wire                                       log_b_valid,
    input  wire                                       log_b_error,
    output wire                                       own_valid,
    input  wire                                       own_ready,
    output wire [                    `IRM_DEST_W-1:0] own_dest,
    output wire [                  `IRM_VECTOR_W-1:0] own_vector,
    output wire [                    `IRM_KIND_W-1:0] own_kind,
    output wire                                       irq
);

  localparam ENTRY_SHIFT = 4;
  localparam INDEX_W = `IRM_RING_INDEX_W;
  localparam BASE_W = `IRM_PA_W - PAGE_SHIFT;
  localparam PAGE_INDEX_W = PAGE_SHIFT - ENTRY_SHIFT;
  localparam HIGH_INDEX_W = INDEX_W - PAGE_INDEX_W;
  localparam [`IRM_RING_SIZE_W-1:0] SIZE_MAX = {`IRM_RING_SIZE_W{1'b1}};

  localparam INFO_W = `IRM_REC_INFO_HI - `IRM_REC_INFO_LO + 1;
  localparam REPEAT_W = `IRM_REC_REPEAT_HI - `IRM_REC_REPEAT_LO + 1;
  localparam KEY_W = `IRM_CODE_W + `IRM_RID_W + `IRM_HANDLE_W;
  localparam DEPTH = `IRM_FQS;
  localparam PTR_W = `IRM_FQ_W;
  localparam CNT_W = PTR_W + 1;
  localparam [CNT_W-1:0] FULL = DEPTH[CNT_W-1:0];
  localparam [CNT_W-1:0] ONE = {{(CNT_W - 1) {1'b0}}, 1'b1};

  // A record that is dropped counts every fault merged into it, up to 256,
  // besides three arrivals and one entry in the same cycle.
  localparam DROP_SUM_W = REPEAT_W + 2;
  localparam DROPS_W = `IRM_APB_DATA_W;

  localparam WRITE_W = 2;
  localparam [WRITE_W-1:0] W_IDLE = 2'd0;
  localparam [WRITE_W-1:0] W_ADDR = 2'd1;
  localparam [WRITE_W-1:0] W_RESP = 2'd2;

  // held faults
  reg df_hold_reg;
  reg [`IRM_RID_W-1:0] df_rid_reg;
  reg [`IRM_HANDLE_W-1:0] df_handle_reg;
  reg [`IRM_PA_W-1:0] df_addr_reg;
  reg xf_hold_reg;
  reg [`IRM_RID_W-1:0] xf_rid_reg;
  reg [`IRM_HANDLE_W-1:0] xf_handle_reg;
  reg cf_hold_reg;
  reg [`IRM_CODE_W-1:0] cf_code_reg;
  reg [INDEX_W-1:0] cf_index_reg;

  // record queue
  reg [KEY_W-1:0] key_reg[0:DEPTH-1];
  reg [INFO_W-1:0] info_reg[0:DEPTH-1];
  reg [REPEAT_W-1:0] repeat_reg[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [CNT_W-1:0] count_reg;
  reg [KEY_W-1:0] newest_key_reg;
  reg [REPEAT_W-1:0] newest_repeat_reg;

  // writer
  reg [WRITE_W-1:0] write_state_reg;
  reg [`IRM_AXI_ADDR_W-1:0] aw_addr_reg;
  reg [`IRM_REC_W-1:0] aw_data_reg;
  reg [INDEX_W-1:0] tail_reg;
  reg moved_reg;

  // drops and pulses
  reg [DROP_SUM_W-1:0] drops_reg;
  reg [DROPS_W-1:0] drop_count_reg;
  reg overflow_reg;
  reg error_reg;
  reg written_reg;

  // entry order: pipeline, posting, containment, command
  wire enter_df = !pf_valid && df_hold_reg;
  wire enter_xf = !pf_valid && !df_hold_reg && xf_hold_reg;
  wire enter_cf = !pf_valid && !df_hold_reg && !xf_hold_reg && cf_hold_reg;
  wire enter = pf_valid || df_hold_reg || xf_hold_reg || cf_hold_reg;

  reg [KEY_W-1:0] enter_key;
  reg [INFO_W-1:0] enter_info;
  always @* begin
    if (pf_valid) begin
      enter_key  = {pf_code, pf_rid, pf_handle};
      enter_info = pf_info;
    end else if (df_hold_reg) begin
      enter_key  = {`IRM_CODE_DESC_ACCESS, df_rid_reg, df_handle_reg};
      enter_info = {{(INFO_W - `IRM_PA_W) {1'b0}}, df_addr_reg};
    end else if (xf_hold_reg) begin
      enter_key  = {`IRM_CODE_CONTAINED, xf_rid_reg, xf_handle_reg};
      enter_info = {INFO_W{1'b0}};
    end else begin
      enter_key  = {cf_code_reg, {`IRM_RID_W{1'b0}}, {`IRM_HANDLE_W{1'b0}}};
      enter_info = {{(INFO_W - INDEX_W) {1'b0}}, cf_index_reg};
    end
  end

  // arrivals: a fault that finds its source's register still full is lost
  wire df_take = df_valid && cfg_log_en && (!df_hold_reg || enter_df);
  wire xf_take = xf_valid && cfg_log_en && (!xf_hold_reg || enter_xf);
  wire cf_take = cf_valid && cfg_log_en && (!cf_hold_reg || enter_cf);
  wire df_lost = df_valid && cfg_log_en && !df_take;
  wire xf_lost = xf_valid && cfg_log_en && !xf_take;
  wire cf_lost = cf_valid && cfg_log_en && !cf_take;

  always @(posedge clk) begin
    if (!rst_n) begin
      df_hold_reg <= 1'b0;
      xf_hold_reg <= 1'b0;
      cf_hold_reg <= 1'b0;
    end else begin
      df_hold_reg <= df_take || (df_hold_reg && !enter_df);
      xf_hold_reg <= xf_take || (xf_hold_reg && !enter_xf);
      cf_hold_reg <= cf_take || (cf_hold_reg && !enter_cf);
    end
  end

  always @(posedge clk) begin
    if (df_take) begin
      df_rid_reg    <= df_rid;
      df_handle_reg <= df_handle;
      df_addr_reg   <= df_addr;
    end
    if (xf_take) begin
      xf_rid_reg    <= xf_rid;
      xf_handle_reg <= xf_handle;
    end
    if (cf_take) begin
      cf_code_reg  <= cf_code;
      cf_index_reg <= cf_index;
    end
  end

  // merge, push or drop
  wire queued = (count_reg != {CNT_W{1'b0}});
  wire take = (write_state_reg == W_IDLE) && queued;
  wire newest_open = queued && !(take && (count_reg == ONE));
  wire merge = enter && cfg_log_en && newest_open && (enter_key == newest_key_reg) &&
      (newest_repeat_reg != `IRM_REPEAT_MAX);
  wire room = (count_reg != FULL) || take;
  wire push = enter && cfg_log_en && !merge && room;
  wire enter_lost = enter && cfg_log_en && !merge && !room;
  wire enter_off = enter && !cfg_log_en;
  wire [PTR_W-1:0] newest_ptr = wr_ptr_reg - 1'b1;

  always @(posedge clk) begin
    if (push) begin
      key_reg[wr_ptr_reg]    <= enter_key;
      info_reg[wr_ptr_reg]   <= enter_info;
      repeat_reg[wr_ptr_reg] <= {REPEAT_W{1'b0}};
    end
    if (merge) begin
      repeat_reg[newest_ptr] <= newest_repeat_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg        <= {PTR_W{1'b0}};
      rd_ptr_reg        <= {PTR_W{1'b0}};
      count_reg         <= {CNT_W{1'b0}};
      newest_key_reg    <= {KEY_W{1'b0}};
      newest_repeat_reg <= {REPEAT_W{1'b0}};
    end else begin
      if (push) begin
        wr_ptr_reg        <= wr_ptr_reg + 1'b1;
        newest_key_reg    <= enter_key;
        newest_repeat_reg <= {REPEAT_W{1'b0}};
      end else if (merge) begin
        newest_repeat_reg <= newest_repeat_reg + 1'b1;
      end
      if (take) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      if (push && !take) begin
        count_reg <= count_reg + 1'b1;
      end else if (take && !push) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  // ring
  wire [INDEX_W-1:0] ring_mask = {INDEX_W{1'b1}} >> (SIZE_MAX - cfg_log_size);
  wire [INDEX_W-1:0] tail_index = tail_reg & ring_mask;
  wire [INDEX_W-1:0] tail_inc = (tail_reg + 1'b1) & ring_mask;
  wire ring_full = (tail_inc == (cfg_log_head & ring_mask));
  wire [BASE_W-1:0] page = cfg_log_base +
      {{(BASE_W - HIGH_INDEX_W) {1'b0}}, tail_index[INDEX_W-1:PAGE_INDEX_W]};

  // the oldest record leaves the queue when the writer takes it, and is
  // dropped there if the log is off or the ring is full
  wire issue = take && cfg_log_en && !ring_full;
  wire take_off = take && !cfg_log_en;
  wire take_full = take && cfg_log_en && ring_full;
  wire resp = (write_state_reg == W_RESP) && log_b_valid;
  wire resp_ok = resp && !log_b_error;
  wire resp_error = resp && log_b_error;

  reg [`IRM_REC_W-1:0] record;
  always @* begin
    record = {`IRM_REC_W{1'b0}};
    {record[`IRM_REC_CODE_HI:`IRM_REC_CODE_LO], record[`IRM_REC_RID_HI:`IRM_REC_RID_LO],
     record[`IRM_REC_HANDLE_HI:`IRM_REC_HANDLE_LO]} = key_reg[rd_ptr_reg];
    record[`IRM_REC_REPEAT_HI:`IRM_REC_REPEAT_LO] = repeat_reg[rd_ptr_reg];
    record[`IRM_REC_INFO_HI:`IRM_REC_INFO_LO] = info_reg[rd_ptr_reg];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_state_reg <= W_IDLE;
    end else begin
      case (write_state_reg)
        W_IDLE: begin
          if (issue) begin
            write_state_reg <= W_ADDR;
          end
        end
        W_ADDR: begin
          if (log_aw_ready) begin
            write_state_reg <= W_RESP;
          end
        end
        W_RESP: begin
          if (log_b_valid) begin
            write_state_reg <= W_IDLE;
          end
        end
        default: write_state_reg <= W_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      aw_addr_reg <= {page, tail_index[PAGE_INDEX_W-1:0], {ENTRY_SHIFT{1'b0}}};
      aw_data_reg <= record;
    end
  end

  // A tail loaded while a write is out keeps its value when that write's
  // response comes back, so the response moves nothing.
  always @(posedge clk) begin
    if (!rst_n) begin
      tail_reg  <= {INDEX_W{1'b0}};
      moved_reg <= 1'b0;
    end else begin
      if (cfg_log_tail_write) begin
        tail_reg <= cfg_log_tail_data & ring_mask;
      end else if (resp_ok && !moved_reg) begin
        tail_reg <= tail_inc;
      end
      if (write_state_reg == W_IDLE) begin
        moved_reg <= 1'b0;
      end else if (cfg_log_tail_write) begin
        moved_reg <= 1'b1;
      end
    end
  end

  // drops
  wire df_drop = df_valid && !df_take;
  wire xf_drop = xf_valid && !xf_take;
  wire cf_drop = cf_valid && !cf_take;
  wire enter_drop = enter_lost || enter_off;
  wire write_drop = take_off || take_full || resp_error;
  wire [REPEAT_W-1:0] drop_repeat = resp_error ?
      aw_data_reg[`IRM_REC_REPEAT_HI:`IRM_REC_REPEAT_LO] : repeat_reg[rd_ptr_reg];
  wire [DROP_SUM_W-1:0] record_drops = write_drop ? {2'b00, drop_repeat} + 1'b1 :
      {DROP_SUM_W{1'b0}};
  wire [DROP_SUM_W-1:0] drops = record_drops + {{(DROP_SUM_W - 1) {1'b0}}, df_drop} +
      {{(DROP_SUM_W - 1) {1'b0}}, xf_drop} + {{(DROP_SUM_W - 1) {1'b0}}, cf_drop} +
      {{(DROP_SUM_W - 1) {1'b0}}, enter_drop};
  wire overflow = df_lost || xf_lost || cf_lost || enter_lost || take_full;
  wire [DROPS_W:0] drop_sum = {1'b0, drop_count_reg} +
      {{(DROPS_W + 1 - DROP_SUM_W) {1'b0}}, drops_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      drops_reg      <= {DROP_SUM_W{1'b0}};
      drop_count_reg <= {DROPS_W{1'b0}};
      overflow_reg   <= 1'b0;
      error_reg      <= 1'b0;
      written_reg    <= 1'b0;
    end else begin
      drops_reg    <= drops;
      overflow_reg <= overflow;
      error_reg    <= resp_error;
      written_reg  <= resp_ok;
      if (cfg_log_drops_clear) begin
        drop_count_reg <= {DROPS_W{1'b0}};
      end else if (drop_sum[DROPS_W]) begin
        drop_count_reg <= {DROPS_W{1'b1}};
      end else begin
        drop_count_reg <= drop_sum[DROPS_W-1:0];
      end
    end
  end

  sk_irm_log_irq u_irq (
      .clk           (clk),
      .rst_n         (rst_n),
      .written       (written_reg),
      .overflow      (overflow_reg),
      .ev_cwait      (ev_cwait),
      .ev_halted     (ev_halted),
      .ev_contain    (ev_contain),
      .cfg_msg_en    (cfg_msg_en),
      .cfg_msg_dest  (cfg_msg_dest),
      .cfg_msg_vector(cfg_msg_vector),
      .cfg_msg_kind  (cfg_msg_kind),
      .cfg_irq_enable(cfg_irq_enable),
      .cfg_irq_clear (cfg_irq_clear),
      .own_valid     (own_valid),
      .own_ready     (own_ready),
      .own_dest      (own_dest),
      .own_vector    (own_vector),
      .own_kind      (own_kind),
      .st_irq_status (st_irq_status),
      .irq           (irq)
  );

  assign st_log_tail = tail_reg;
  assign st_log_drops = drop_count_reg;
  assign st_log_overflow_set = overflow_reg;
  assign st_log_error_set = error_reg;

  assign log_aw_valid = (write_state_reg == W_ADDR);
  assign log_aw_addr = aw_addr_reg;
  assign log_aw_data = aw_data_reg;

endmodule
