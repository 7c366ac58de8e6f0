`include "sk_defs.vh"

module sk_req_result (
    input  wire [      `SK_ST_W-1:0] status,
    input  wire [  `SK_REASON_W-1:0] reason,
    input  wire                      r,
    input  wire                      w,
    input  wire                      ats,
    input  wire                      write,
    input  wire                      dev_r,
    input  wire                      dev_w,
    output reg                       rewait,
    output reg                       abort,
    output reg                       read_ok,
    output reg                       write_ok,
    output reg                       ev_valid,
    output reg  [`SK_EVT_TYPE_W-1:0] ev_type,
    output reg  [  `SK_REASON_W-1:0] ev_reason
);

  wire perm_r = r && dev_r;
  wire perm_w = w && dev_w;
  wire pass = write ? perm_w : perm_r;

  always @(*) begin
    rewait    = 1'b0;
    abort     = 1'b1;
    read_ok   = 1'b0;
    write_ok  = 1'b0;
    ev_valid  = 1'b0;
    ev_type   = `SK_EVT_IO_PAGE_FAULT;
    ev_reason = reason;
    case (status)
      `SK_ST_OK: begin
        // ats answers carry the permissions and never fail the access check
        if (ats || pass) begin
          abort    = 1'b0;
          read_ok  = perm_r;
          write_ok = perm_w;
        end else begin
          ev_valid  = 1'b1;
          ev_reason = `SK_PF_ACCESS;
        end
      end
      `SK_ST_PAGE_FAULT: begin
        abort    = !ats;
        ev_valid = 1'b1;
      end
      `SK_ST_PT_HW_ERROR: begin
        ev_valid = 1'b1;
        ev_type  = `SK_EVT_PAGE_TABLE_HW_ERROR;
      end
      `SK_ST_INVALID_DTE: begin
        ev_valid = 1'b1;
        ev_type  = `SK_EVT_INVALID_DEVICE_ENTRY;
      end
      `SK_ST_DT_HW_ERROR: begin
        ev_valid = 1'b1;
        ev_type  = `SK_EVT_DEV_TABLE_HW_ERROR;
      end
      `SK_ST_REWAIT: begin
        rewait = 1'b1;
        abort  = 1'b0;
      end
      default: begin
        abort = 1'b1;
      end
    endcase
  end

endmodule
