`include "sk_defs.vh"

module sk_req_event (
    input wire clk,
    input wire rst_n,

    input wire ev_any,

    input wire [`SK_EVT_TYPE_W-1:0] sel_type,
    input wire [  `SK_REASON_W-1:0] sel_reason,
    input wire [     `SK_RID_W-1:0] sel_rid,
    input wire                      sel_pasid_valid,
    input wire [   `SK_PASID_W-1:0] sel_pasid,
    input wire                      sel_write,
    input wire [      `SK_VA_W-1:0] sel_addr,

    output wire                      ev_valid,
    output wire [`SK_EVT_TYPE_W-1:0] ev_type,
    output wire [  `SK_REASON_W-1:0] ev_reason,
    output wire [     `SK_RID_W-1:0] ev_rid,
    output wire                      ev_pasid_valid,
    output wire [   `SK_PASID_W-1:0] ev_pasid,
    output wire                      ev_write,
    output wire [      `SK_VA_W-1:0] ev_addr
);

  reg valid_reg;
  reg [`SK_EVT_TYPE_W-1:0] type_reg;
  reg [`SK_REASON_W-1:0] reason_reg;
  reg [`SK_RID_W-1:0] rid_reg;
  reg pasid_valid_reg;
  reg [`SK_PASID_W-1:0] pasid_reg;
  reg write_reg;
  reg [`SK_VA_W-1:0] addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
    end else begin
      valid_reg <= ev_any;
    end
  end

  always @(posedge clk) begin
    type_reg        <= sel_type;
    reason_reg      <= sel_reason;
    rid_reg         <= sel_rid;
    pasid_valid_reg <= sel_pasid_valid;
    pasid_reg       <= sel_pasid_valid ? sel_pasid : {`SK_PASID_W{1'b0}};
    write_reg       <= sel_write;
    addr_reg        <= sel_addr;
  end

  assign ev_valid = valid_reg && rst_n;
  assign ev_type = type_reg;
  assign ev_reason = reason_reg;
  assign ev_rid = rid_reg;
  assign ev_pasid_valid = pasid_valid_reg;
  assign ev_pasid = pasid_reg;
  assign ev_write = write_reg;
  assign ev_addr = addr_reg;

endmodule
