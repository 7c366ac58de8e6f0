`include "sk_irm_defs.vh"

module sk_irm_msi_decode (
    input wire [`IRM_MSI_HANDLE_HI:0] addr,
    input wire [`IRM_HANDLE_W-1:0] data,
    input wire [`IRM_TABLE_SIZE_W-1:0] cfg_table_size,
    input wire cfg_compat_pass,
    output reg [`IRM_OP_W-1:0] op,
    output reg [`IRM_CODE_W-1:0] code,
    output reg [`IRM_HANDLE_W-1:0] handle
);

  localparam SUM_W = `IRM_HANDLE_W + 1;
  localparam KIND_W = `IRM_COMPAT_KIND_HI - `IRM_COMPAT_KIND_LO + 1;
  localparam [`IRM_CODE_W-1:0] CODE_NONE = 0;

  // effective handle, one bit wider so that the subhandle add never wraps
  wire [`IRM_HANDLE_W-1:0] base = addr[`IRM_MSI_HANDLE_HI:`IRM_MSI_HANDLE_LO];
  wire [`IRM_HANDLE_W-1:0] subhandle = addr[`IRM_MSI_SHV] ? data : {`IRM_HANDLE_W{1'b0}};
  wire [SUM_W-1:0] sum = {1'b0, base} + {1'b0, subhandle};

  // the table holds 2^(size+1) entries, so the halved sum must stay below 2^size
  wire [`IRM_HANDLE_W-1:0] beyond = {`IRM_HANDLE_W{1'b1}} << cfg_table_size;
  wire range_bad = |(sum[SUM_W-1:1] & beyond);

  wire align_bad = |addr[`IRM_MSI_ALIGN_HI:`IRM_MSI_ALIGN_LO];
  wire remap = addr[`IRM_MSI_REMAP];
  wire [KIND_W-1:0] kind = data[`IRM_COMPAT_KIND_HI:`IRM_COMPAT_KIND_LO];
  wire kind_ok = kind == `IRM_COMPAT_KIND_FIXED || kind == `IRM_COMPAT_KIND_LOWEST ||
      kind == `IRM_COMPAT_KIND_NMI;

  // checks in the order of the format
  always @(*) begin
    op     = `IRM_OP_FAULT;
    code   = `IRM_CODE_INVALID_MSI;
    handle = {`IRM_HANDLE_W{1'b0}};
    if (align_bad) begin
      code = `IRM_CODE_INVALID_MSI;
    end else if (!remap) begin
      if (!cfg_compat_pass) begin
        code = `IRM_CODE_COMPAT_BLOCKED;
      end else if (kind_ok) begin
        op   = `IRM_OP_PASS;
        code = CODE_NONE;
      end
    end else begin
      handle = sum[`IRM_HANDLE_W-1:0];
      if (range_bad) begin
        code = `IRM_CODE_HANDLE_RANGE;
      end else begin
        op   = `IRM_OP_LOOKUP;
        code = CODE_NONE;
      end
    end
  end

endmodule
