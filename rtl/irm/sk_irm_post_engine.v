`include "sk_irm_defs.vh"

module sk_irm_post_engine #(
    parameter WORD_BITS = 64
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        take,
    input  wire [`IRM_WORD_ADDR_W-1:0] take_word,
    input  wire [       WORD_BITS-1:0] take_mask,
    input  wire                        take_urgent,
    input  wire                        take_epoch,
    input  wire [      `IRM_RID_W-1:0] take_rid,
    input  wire [   `IRM_HANDLE_W-1:0] take_handle,
    input  wire                        pb_valid,
    input  wire [`IRM_WORD_ADDR_W-1:0] pb_word,
    input  wire [       WORD_BITS-1:0] pb_mask,
    input  wire                        pb_urgent,
    input  wire                        pb_epoch,
    input  wire                        issue_grant,
    input  wire                        issue_done,
    input  wire                        b_hit,
    input  wire                        b_error,
    input  wire                        r_hit,
    input  wire                        r_error,
    input  wire                        r_on,
    input  wire                        r_sn,
    input  wire [   `IRM_VECTOR_W-1:0] r_vector,
    input  wire [     `IRM_DEST_W-1:0] r_dest,
    input  wire                        notify_grant,
    input  wire                        fault_grant,
    output wire                        idle,
    output wire                        holds_word,
    output wire                        merge,
    output wire                        freeing,
    output wire                        live,
    output wire                        ending,
    output wire                        epoch,
    output wire [`IRM_WORD_ADDR_W-1:0] word,
    output wire                        issue_req,
    output wire                        issue_load,
    output wire [       WORD_BITS-1:0] issue_operand,
    output wire                        notify_req,
    output wire [     `IRM_DEST_W-1:0] notify_dest,
    output wire [   `IRM_VECTOR_W-1:0] notify_vector,
    output wire                        fault_req,
    output wire                        fault_load,
    output wire [      `IRM_RID_W-1:0] rid,
    output wire [   `IRM_HANDLE_W-1:0] handle
);

  localparam STATE_W = 4;
  localparam [STATE_W-1:0] IDLE = 4'd0;
  localparam [STATE_W-1:0] STORE_REQ = 4'd1;
  localparam [STATE_W-1:0] STORE_AW = 4'd2;
  localparam [STATE_W-1:0] STORE_WAIT = 4'd3;
  localparam [STATE_W-1:0] LOAD_REQ = 4'd4;
  localparam [STATE_W-1:0] LOAD_AW = 4'd5;
  localparam [STATE_W-1:0] LOAD_WAIT = 4'd6;
  localparam [STATE_W-1:0] NOTIFY = 4'd7;
  localparam [STATE_W-1:0] FAULT = 4'd8;

  localparam [WORD_BITS-1:0] SET_ON = {{(WORD_BITS - 1) {1'b0}}, 1'b1};

  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  reg [`IRM_WORD_ADDR_W-1:0] word_reg;
  reg [WORD_BITS-1:0] mask_reg;
  reg urgent_reg;
  reg epoch_reg;
  reg [`IRM_RID_W-1:0] rid_reg;
  reg [`IRM_HANDLE_W-1:0] handle_reg;
  reg load_reg;
  reg read_done_reg;
  reg write_done_reg;
  reg error_reg;
  reg notify_reg;
  reg [`IRM_DEST_W-1:0] dest_reg;
  reg [`IRM_VECTOR_W-1:0] vector_reg;

  // merges until the store address handshake
  wire open = (state_reg == STORE_REQ) || ((state_reg == STORE_AW) && !issue_done);
  wire word_equal = (word_reg == pb_word);
  assign merge = pb_valid && open && word_equal && (epoch_reg == pb_epoch);

  wire [WORD_BITS-1:0] mask_next = merge ? (mask_reg | pb_mask) : mask_reg;
  wire urgent_next = urgent_reg || (merge && pb_urgent);

  // control word atomic
  wire notify_read = (!r_on && !r_sn) || (urgent_reg && r_sn);
  wire notify_now = r_hit ? notify_read : notify_reg;
  wire read_now = read_done_reg || r_hit;
  wire write_now = write_done_reg || b_hit;
  wire load_error = error_reg || (r_hit && r_error) || (b_hit && b_error);
  wire load_end = (state_reg == LOAD_WAIT) && read_now && write_now;
  wire store_fail = (state_reg == STORE_WAIT) && b_hit && b_error;

  always @* begin
    state_next = state_reg;
    case (state_reg)
      IDLE: begin
        if (take) begin
          state_next = STORE_REQ;
        end
      end
      STORE_REQ: begin
        if (issue_grant) begin
          state_next = STORE_AW;
        end
      end
      STORE_AW: begin
        if (issue_done) begin
          state_next = STORE_WAIT;
        end
      end
      STORE_WAIT: begin
        if (b_hit) begin
          state_next = b_error ? FAULT : LOAD_REQ;
        end
      end
      LOAD_REQ: begin
        if (issue_grant) begin
          state_next = LOAD_AW;
        end
      end
      LOAD_AW: begin
        if (issue_done) begin
          state_next = LOAD_WAIT;
        end
      end
      LOAD_WAIT: begin
        if (read_now && write_now) begin
          state_next = load_error ? FAULT : notify_now ? NOTIFY : IDLE;
        end
      end
      NOTIFY: begin
        if (notify_grant) begin
          state_next = IDLE;
        end
      end
      FAULT: begin
        if (fault_grant) begin
          state_next = IDLE;
        end
      end
      default: begin
        state_next = IDLE;
      end
    endcase
  end

  // control
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= IDLE;
      urgent_reg     <= 1'b0;
      epoch_reg      <= 1'b0;
      load_reg       <= 1'b0;
      read_done_reg  <= 1'b0;
      write_done_reg <= 1'b0;
      error_reg      <= 1'b0;
      notify_reg     <= 1'b0;
    end else begin
      state_reg <= state_next;
      if (take) begin
        urgent_reg     <= take_urgent;
        epoch_reg      <= take_epoch;
        load_reg       <= 1'b0;
        read_done_reg  <= 1'b0;
        write_done_reg <= 1'b0;
        error_reg      <= 1'b0;
        notify_reg     <= 1'b0;
      end else begin
        urgent_reg <= urgent_next;
        if ((state_reg == STORE_WAIT) && b_hit && !b_error) begin
          load_reg <= 1'b1;
        end
        if (state_reg == LOAD_WAIT) begin
          if (r_hit) begin
            read_done_reg <= 1'b1;
            notify_reg    <= notify_read;
          end
          if (b_hit) begin
            write_done_reg <= 1'b1;
          end
          error_reg <= load_error;
        end
      end
    end
  end

  // posting and old control word
  always @(posedge clk) begin
    if (take) begin
      word_reg   <= take_word;
      mask_reg   <= take_mask;
      rid_reg    <= take_rid;
      handle_reg <= take_handle;
    end else if (merge) begin
      mask_reg <= mask_next;
    end
    if ((state_reg == LOAD_WAIT) && r_hit) begin
      dest_reg   <= r_dest;
      vector_reg <= r_vector;
    end
  end

  assign idle = (state_reg == IDLE);
  assign freeing = !idle && (state_next == IDLE);
  assign holds_word = !idle && !freeing && word_equal;
  assign live = (state_reg != IDLE) && (state_reg != NOTIFY) && (state_reg != FAULT);
  assign ending = store_fail || load_end;
  assign epoch = epoch_reg;
  assign word = word_reg;

  assign issue_req = (state_reg == STORE_REQ) || (state_reg == LOAD_REQ);
  assign issue_load = (state_reg == LOAD_REQ);
  assign issue_operand = issue_load ? SET_ON : mask_next;

  assign notify_req = (state_reg == NOTIFY);
  assign notify_dest = dest_reg;
  assign notify_vector = vector_reg;

  assign fault_req = (state_reg == FAULT);
  assign fault_load = load_reg;
  assign rid = rid_reg;
  assign handle = handle_reg;

endmodule
