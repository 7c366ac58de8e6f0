`include "sk_irm_defs.vh"

module sk_irm_cache_check (
    input  wire [`IRM_ENTRY_W-1:0] entry,
    output wire                    present,
    output wire                    reserved
);

  localparam [`IRM_ENTRY_W-1:0] RSVD_REMAP = `IRM_ENTRY_RSVD_REMAP;
  localparam [`IRM_ENTRY_W-1:0] RSVD_POST = `IRM_ENTRY_RSVD_POST;

  wire posted = entry[`IRM_ENTRY_MODE] == `IRM_MODE_POST;
  wire [`IRM_ENTRY_W-1:0] rsvd_mask = posted ? RSVD_POST : RSVD_REMAP;
  wire [1:0] sq = entry[`IRM_ENTRY_SQ_HI:`IRM_ENTRY_SQ_LO];
  wire [`IRM_KIND_W-1:0] kind = entry[`IRM_ENTRY_KIND_HI:`IRM_ENTRY_KIND_LO];

  assign present = entry[`IRM_ENTRY_P];
  assign reserved = (|(entry & rsvd_mask)) || (sq == `IRM_SQ_RSVD) ||
      (!posted && (kind == `IRM_KIND_RSVD));

endmodule
