`include "sk_irm_defs.vh"

module sk_irm_post_formal (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        dq_valid,
    input logic [     `IRM_DEST_W-1:0] dq_dest,
    input logic [   `IRM_VECTOR_W-1:0] dq_vector,
    input logic [     `IRM_KIND_W-1:0] dq_kind,
    input logic                        dq_epoch,
    input logic                        pb_valid,
    input logic [`IRM_WORD_ADDR_W-1:0] pb_word,
    input logic [                 5:0] pb_bit,
    input logic                        pb_urgent,
    input logic                        pb_epoch,
    input logic [      `IRM_RID_W-1:0] pb_rid,
    input logic [   `IRM_HANDLE_W-1:0] pb_handle,
    input logic                        own_valid,
    input logic [     `IRM_DEST_W-1:0] own_dest,
    input logic [   `IRM_VECTOR_W-1:0] own_vector,
    input logic [     `IRM_KIND_W-1:0] own_kind,
    input logic                        eng_aw_ready,
    input logic                        eng_r_valid,
    input logic [   `IRM_ENGINE_W-1:0] eng_r_engine,
    input logic [ `IRM_AXI_DATA_W-1:0] eng_r_data,
    input logic                        eng_r_error,
    input logic                        eng_b_valid,
    input logic [   `IRM_ENGINE_W-1:0] eng_b_engine,
    input logic                        eng_b_error,
    input logic                        m_int_ready
);

  localparam ENGINES = `IRM_ENGINES;
  localparam ENTRIES = `IRM_PBUFS;
  localparam WORD_W = `IRM_WORD_ADDR_W;
  localparam [3:0] IDLE = 4'd0;
  localparam [3:0] STORE_REQ = 4'd1;
  localparam [3:0] STORE_AW = 4'd2;
  localparam [3:0] LOAD_AW = 4'd5;
  localparam [3:0] FAULT = 4'd8;

  logic                        post_space;
  logic [                 1:0] post_busy;
  logic                        own_ready;
  logic                        df_valid;
  logic [      `IRM_RID_W-1:0] df_rid;
  logic [   `IRM_HANDLE_W-1:0] df_handle;
  logic [       `IRM_PA_W-1:0] df_addr;
  logic                        eng_aw_valid;
  logic [   `IRM_ENGINE_W-1:0] eng_aw_engine;
  logic [       `IRM_PA_W-1:0] eng_aw_addr;
  logic [     `IRM_ATOP_W-1:0] eng_aw_atop;
  logic [                63:0] eng_aw_operand;
  logic                        m_int_valid;
  logic [     `IRM_DEST_W-1:0] m_int_dest;
  logic [   `IRM_VECTOR_W-1:0] m_int_vector;
  logic [     `IRM_KIND_W-1:0] m_int_kind;

  sk_irm_post dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .dq_valid      (dq_valid),
      .dq_dest       (dq_dest),
      .dq_vector     (dq_vector),
      .dq_kind       (dq_kind),
      .dq_epoch      (dq_epoch),
      .pb_valid      (pb_valid),
      .pb_word       (pb_word),
      .pb_bit        (pb_bit),
      .pb_urgent     (pb_urgent),
      .pb_epoch      (pb_epoch),
      .pb_rid        (pb_rid),
      .pb_handle     (pb_handle),
      .post_space    (post_space),
      .post_busy     (post_busy),
      .own_valid     (own_valid),
      .own_ready     (own_ready),
      .own_dest      (own_dest),
      .own_vector    (own_vector),
      .own_kind      (own_kind),
      .df_valid      (df_valid),
      .df_rid        (df_rid),
      .df_handle     (df_handle),
      .df_addr       (df_addr),
      .eng_aw_valid  (eng_aw_valid),
      .eng_aw_ready  (eng_aw_ready),
      .eng_aw_engine (eng_aw_engine),
      .eng_aw_addr   (eng_aw_addr),
      .eng_aw_atop   (eng_aw_atop),
      .eng_aw_operand(eng_aw_operand),
      .eng_r_valid   (eng_r_valid),
      .eng_r_engine  (eng_r_engine),
      .eng_r_data    (eng_r_data),
      .eng_r_error   (eng_r_error),
      .eng_b_valid   (eng_b_valid),
      .eng_b_engine  (eng_b_engine),
      .eng_b_error   (eng_b_error),
      .m_int_valid   (m_int_valid),
      .m_int_ready   (m_int_ready),
      .m_int_dest    (m_int_dest),
      .m_int_vector  (m_int_vector),
      .m_int_kind    (m_int_kind)
  );

  logic initialized = 1'b0;
  always @(posedge clk) initialized <= 1'b1;
  always @(*) if (!initialized) assume (!rst_n);

  // engine and buffer state
  logic [        3:0] state[ENGINES];
  logic [ WORD_W-1:0] word [ENGINES];
  logic [       63:0] mask [ENGINES];
  logic [ENGINES-1:0] epoch;
  logic [ENGINES-1:0] busy;
  logic [ENGINES-1:0] open;
  for (genvar e = 0; e < ENGINES; e++) begin : g_state
    assign state[e] = dut.g_engine[e].u_engine.state_reg;
    assign word[e] = dut.g_engine[e].u_engine.word_reg;
    assign mask[e] = dut.g_engine[e].u_engine.mask_reg;
    assign epoch[e] = dut.g_engine[e].u_engine.epoch_reg;
    assign busy[e] = state[e] != IDLE;
    assign open[e] = state[e] == STORE_REQ || state[e] == STORE_AW;
  end

  wire [ENTRIES-1:0] entry_valid = dut.u_buffer.valid_reg;
  wire [ENTRIES-1:0] entry_epoch = dut.u_buffer.epoch_reg;

  // memory: a response only for an atomic in flight, by engine
  wire aw_taken = eng_aw_valid && eng_aw_ready;
  wire aw_load = eng_aw_atop == `IRM_ATOP_LOAD_SET;
  logic [ENGINES-1:0] b_due;
  logic [ENGINES-1:0] r_due;
  always @(posedge clk) begin
    if (!rst_n) begin
      b_due <= '0;
      r_due <= '0;
    end else begin
      for (int e = 0; e < ENGINES; e++) begin
        if (aw_taken && eng_aw_engine == e) b_due[e] <= 1'b1;
        else if (eng_b_valid && eng_b_engine == e) b_due[e] <= 1'b0;
        if (aw_taken && aw_load && eng_aw_engine == e) r_due[e] <= 1'b1;
        else if (eng_r_valid && eng_r_engine == e) r_due[e] <= 1'b0;
      end
    end
  end

  // the pipeline sends a posting only with room in the buffer, by credit.
  // Postings go to the four pending words of one descriptor, to keep the
  // solver's work small.
  localparam WORDS_W = 2;
  always @(*) begin
    if (initialized) assume (pb_word[WORD_W-1:WORDS_W] == '0);
    if (initialized && rst_n) begin
      assume (!eng_b_valid || b_due[eng_b_engine]);
      assume (!eng_r_valid || r_due[eng_r_engine]);
      assume (!pb_valid || dut.u_buffer.count_reg != ENTRIES);
    end
  end

  // where a posting goes
  wire [ENTRIES-1:0] buffer_match = dut.u_buffer.match;
  wire [ENGINES-1:0] engine_merge = dut.eng_merge;
  wire buffer_alloc = dut.u_buffer.alloc;
  wire [2:0] places = 3'(|engine_merge) + 3'(|buffer_match) + 3'(buffer_alloc);

  wire aw_store = eng_aw_valid && eng_aw_atop == `IRM_ATOP_STORE_SET;

  logic [4:0] engines_busy;
  always @(*) begin
    engines_busy = '0;
    for (int e = 0; e < ENGINES; e++) engines_busy = engines_busy + 5'(busy[e]);
  end

`ifndef SK_FORMAL_COVER
  for (genvar e = 0; e < ENGINES; e++) begin : g_words
    always @(*) begin
      if (initialized && rst_n && busy[e]) begin
        a_engine_word : assert (word[e][WORD_W-1:WORDS_W] == '0);
      end
    end
  end
  for (genvar k = 0; k < ENTRIES; k++) begin : g_entry_words
    always @(*) begin
      if (initialized && rst_n && entry_valid[k]) begin
        a_entry_word : assert (dut.u_buffer.word_reg[k][WORD_W-1:WORDS_W] == '0);
      end
    end
  end

  for (genvar e = 0; e < ENGINES; e++) begin : g_range
    always @(*) if (initialized && rst_n) a_state_range : assert (state[e] <= FAULT);
  end
`endif

  // the buffer's age pairs form an order, so that an engine takes exactly
  // one entry. The age task proves it, and the other tasks take it as given,
  // which keeps each of them within a few minutes.
`ifdef SK_FORMAL_AGE
`define SK_AGE_CHECK assert
`else
`define SK_AGE_CHECK assume
`endif
`ifndef SK_FORMAL_COVER
  wire [ENTRIES-1:0] take_vec = dut.u_buffer.take_vec;
  always @(*) begin
    if (initialized && rst_n) begin
      a_take_one : `SK_AGE_CHECK (!dut.u_buffer.take ||
                                  (take_vec != '0 && (take_vec & (take_vec - 1'b1)) == '0));
    end
  end

  for (genvar i = 0; i < ENTRIES; i++) begin : g_age
    for (genvar j = 0; j < ENTRIES; j++) begin : g_younger
      if (i != j) begin : g_pair
        logic ordered;
        always @(*) begin
          ordered = 1'b1;
          for (int k = 0; k < ENTRIES; k++) begin
            if (k != i && k != j && entry_valid[k] && dut.u_buffer.elder[j*ENTRIES+k] &&
                !dut.u_buffer.elder[i*ENTRIES+k]) begin
              ordered = 1'b0;
            end
          end
          if (initialized && rst_n && entry_valid[i] && entry_valid[j] &&
              dut.u_buffer.elder[i*ENTRIES+j]) begin
            a_age_order : `SK_AGE_CHECK (ordered);
          end
        end
      end
    end
  end
`endif

`ifdef SK_FORMAL_WORD
  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    for (genvar f = e + 1; f < ENGINES; f++) begin : g_other
      always @(*) begin
        if (initialized && rst_n) begin
          // one posting of a word in the engines at a time
          a_word_once : assert (!(busy[e] && busy[f] && word[e] == word[f]));
        end
      end
    end

    for (genvar k = 0; k < ENTRIES; k++) begin : g_entry
      always @(*) begin
        if (initialized && rst_n) begin
          // an entry waits for every engine that holds its word
          a_wait_holder : assert (!(entry_valid[k] && busy[e] &&
                                    word[e] == dut.u_buffer.word_reg[k]) ||
                                  dut.u_buffer.wait_reg[k][e]);
        end
      end
    end
  end

  for (genvar i = 0; i < ENTRIES; i++) begin : g_pair
    for (genvar j = i + 1; j < ENTRIES; j++) begin : g_other
      localparam PAIR = i * ENTRIES - i * (i + 1) / 2 + j - i - 1;
      always @(*) begin
        if (initialized && rst_n && entry_valid[i] && entry_valid[j]) begin
          a_same_pair : assert (dut.u_buffer.same_pairs[PAIR] ==
                                (dut.u_buffer.word_reg[i] == dut.u_buffer.word_reg[j]));
        end
      end
    end
  end
`endif

`ifdef SK_FORMAL_STORE
  always @(*) begin
    if (initialized && rst_n) begin
      // the address stage belongs to the one engine that asked for it
      a_aw_owner : assert (!eng_aw_valid ||
                           state[eng_aw_engine] == (aw_load ? LOAD_AW : STORE_AW));
      // the store carries every bit merged so far
      a_store_operand : assert (!aw_store || eng_aw_operand == mask[eng_aw_engine]);
    end
  end

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    always @(*) begin
      if (initialized && rst_n) begin
        // no merge once the store is out
        a_merge_open : assert (!engine_merge[e] ||
                               state[e] == STORE_REQ ||
                               (state[e] == STORE_AW && !(aw_taken && eng_aw_engine == e)));
        a_aw_state : assert (!(state[e] == STORE_AW || state[e] == LOAD_AW) ||
                             (eng_aw_valid && eng_aw_engine == e));
      end
    end
  end
`endif

`ifdef SK_FORMAL_PLACE
  always @(*) begin
    if (initialized && rst_n) begin
      // a posting merges into one posting or takes one entry
      a_one_place : assert (!pb_valid || places == 3'd1);
    end
  end

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    for (genvar f = e + 1; f < ENGINES; f++) begin : g_other
      always @(*) begin
        if (initialized && rst_n) begin
          a_open_once : assert (!(open[e] && open[f] && word[e] == word[f] &&
                                  epoch[e] == epoch[f]));
        end
      end
    end
  end
`endif

  // the place task takes these from the alone task
`ifdef SK_FORMAL_ALONE
`define SK_ALONE_CHECK assert
`else
`define SK_ALONE_CHECK assume
`endif
`ifdef SK_FORMAL_ALONE
`define SK_ALONE_USED
`endif
`ifdef SK_FORMAL_PLACE
`define SK_ALONE_USED
`endif
`ifdef SK_ALONE_USED
  for (genvar e = 0; e < ENGINES; e++) begin : g_open
    for (genvar k = 0; k < ENTRIES; k++) begin : g_entry
      always @(*) begin
        if (initialized && rst_n) begin
          // no entry could take a merge of an open posting
          a_open_alone : `SK_ALONE_CHECK (!(entry_valid[k] && open[e] &&
                                            word[e] == dut.u_buffer.word_reg[k] &&
                                            epoch[e] == entry_epoch[k]));
        end
      end
    end
  end

  for (genvar i = 0; i < ENTRIES; i++) begin : g_pair
    for (genvar j = i + 1; j < ENTRIES; j++) begin : g_other
      always @(*) begin
        if (initialized && rst_n && entry_valid[i] && entry_valid[j]) begin
          a_entry_once : `SK_ALONE_CHECK (!(dut.u_buffer.word_reg[i] ==
                                            dut.u_buffer.word_reg[j] &&
                                            entry_epoch[i] == entry_epoch[j]));
        end
      end
    end
  end
`endif

`ifdef SK_FORMAL_COVER
  // a word whose posting just ended is taken again by an engine
  logic freed_valid;
  logic [WORD_W-1:0] freed_word;
  always @(posedge clk) begin
    if (!rst_n) begin
      freed_valid <= 1'b0;
    end else begin
      for (int e = 0; e < ENGINES; e++) begin
        if (dut.eng_freeing[e]) begin
          freed_valid <= 1'b1;
          freed_word  <= word[e];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (initialized && rst_n) begin
      c_merge_engine : cover (|engine_merge && aw_store);
      c_wait_behind : cover (|(entry_valid & ~dut.u_buffer.eligible));
      c_two_engines : cover (engines_busy >= 5'd2);
      c_word_again : cover (dut.u_buffer.take && freed_valid &&
                            dut.u_buffer.take_word == freed_word);
    end
  end
`endif

endmodule
