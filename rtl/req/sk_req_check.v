`include "sk_defs.vh"

module sk_req_check (
    input  wire [   `SK_KIND_W-1:0] kind,
    input  wire                     pasid_valid,
    input  wire [  `SK_PASID_W-1:0] pasid,
    input  wire [  `SK_PAGE_4K-1:0] offset,
    input  wire [    `SK_LEN_W-1:0] len,
    input  wire                     ats,
    input  wire [   `SK_MODE_W-1:0] mode,
    input  wire [`SK_PT_SIZE_W-1:0] pt_size,
    output reg                      fail,
    output reg  [ `SK_REASON_W-1:0] reason
);

  localparam [`SK_LEN_W:0] PAGE_BYTES = 1 << `SK_PAGE_4K;

  wire [`SK_LEN_W:0] end_offset = {{(`SK_LEN_W + 1 - `SK_PAGE_4K) {1'b0}}, offset} + {1'b0, len};
  wire bad_length = (len == {`SK_LEN_W{1'b0}}) || (end_offset > PAGE_BYTES);
  wire no_stage1 = (mode == `SK_MODE_BLOCKED) || (mode == `SK_MODE_PASS) || (mode == `SK_MODE_S2);
  wire pasid_high = (pasid >> pt_size) != {`SK_PASID_W{1'b0}};

  always @(*) begin
    fail   = 1'b1;
    reason = `SK_IDR_KIND;
    if (kind == `SK_KIND_RSVD) begin
      reason = `SK_IDR_KIND;
    end else if (kind == `SK_KIND_TRANSLATED && !ats) begin
      reason = `SK_IDR_TRANSLATED_NO_ATS;
    end else if (kind == `SK_KIND_ATS && !ats) begin
      reason = `SK_IDR_ATS_NO_ATS;
    end else if (bad_length) begin
      reason = `SK_IDR_LENGTH;
    end else if (pasid_valid && no_stage1) begin
      reason = `SK_IDR_PASID_NO_S1;
    end else if (pasid_valid && pasid_high) begin
      reason = `SK_IDR_PASID_RANGE;
    end else begin
      fail = 1'b0;
    end
  end

endmodule
