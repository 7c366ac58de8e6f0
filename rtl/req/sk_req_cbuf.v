`include "sk_defs.vh"

module sk_req_cbuf (
    input wire clk,
    input wire rst_n,

    input wire                  cm_ack_valid,
    input wire                  cm_ack_accept,
    input wire [`SK_CBUF_W-1:0] cm_ack_buf,
    input wire                  cm_valid,
    input wire [ `SK_RID_W-1:0] cm_rid,
    input wire                  cm_sent_last,
    input wire [ `SK_RID_W-1:0] cm_rid_last,

    input wire [`SK_CBUFS-1:0] slot_users,
    input wire [`SK_CBUFS-1:0] pipe_users,

    output wire                  crel_valid,
    output wire [`SK_CBUF_W-1:0] crel_buf
);

  reg [`SK_CBUFS-1:0] held_reg;
  reg [`SK_RID_W-1:0] rid_reg[0:`SK_CBUFS-1];

  // a buffer is held while a miss of its rid could still merge into it,
  // which is the case for a miss in cycle 5 or one being acknowledged
  wire [`SK_CBUFS-1:0] free_now;
  wire [`SK_CBUFS-1:0] accept_set;
  genvar b;
  generate
    for (b = 0; b < `SK_CBUFS; b = b + 1) begin : g_buf
      wire accept_now = cm_ack_valid && cm_ack_accept && cm_ack_buf == b;
      assign accept_set[b] = accept_now;
      wire merge_pending = (cm_valid && cm_rid == rid_reg[b]) ||
          (cm_sent_last && cm_rid_last == rid_reg[b]);
      assign free_now[b] = held_reg[b] && !slot_users[b] && !pipe_users[b] && !merge_pending;

      always @(posedge clk) begin
        if (accept_now) begin
          rid_reg[b] <= cm_rid_last;
        end
      end
    end
  endgenerate

  wire [`SK_CBUFS-1:0] release_first = free_now & ~(free_now - 1'b1);
  reg [`SK_CBUF_W-1:0] release_buf;
  integer k;
  always @(*) begin
    release_buf = {`SK_CBUF_W{1'b0}};
    for (k = 0; k < `SK_CBUFS; k = k + 1) begin
      if (release_first[k]) begin
        release_buf = release_buf | k[`SK_CBUF_W-1:0];
      end
    end
  end


  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg <= {`SK_CBUFS{1'b0}};
    end else begin
      held_reg <= (held_reg & ~release_first) | accept_set;
    end
  end

  assign crel_valid = |free_now;
  assign crel_buf   = release_buf;

endmodule
