`include "sk_defs.vh"

module tb_cmd_ats_formal;

  localparam int CYCLES = 40000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int timeout = 24;
  always #1 clk = ~clk;

  logic                   req_valid;
  logic                   req_ready;
  logic [  `SK_RID_W-1:0] req_rid;
  logic [   `SK_VA_W-1:0] req_addr;
  logic                   busy;
  logic                   m_atsi_valid;
  logic                   m_atsi_ready;
  logic [  `SK_RID_W-1:0] m_atsi_rid;
  logic                   m_atsi_pasid_valid;
  logic [`SK_PASID_W-1:0] m_atsi_pasid;
  logic [   `SK_VA_W-1:0] m_atsi_addr;
  logic [ `SK_SIZE_W-1:0] m_atsi_size;
  logic [ `SK_ITAG_W-1:0] m_atsi_itag;
  logic                   s_atsc_valid;
  logic                   s_atsc_ready;
  logic [  `SK_RID_W-1:0] s_atsc_rid;
  logic [ `SK_ITAG_W-1:0] s_atsc_itag;
  logic                   ev_valid;
  logic                   ev_ready;
  logic [  `SK_RID_W-1:0] ev_rid;
  logic                   ev_pasid_valid;
  logic [`SK_PASID_W-1:0] ev_pasid;
  logic [   `SK_VA_W-1:0] ev_addr;

  sk_cmd_ats dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_ats_timeout   (timeout),
      .req_valid         (req_valid),
      .req_ready         (req_ready),
      .req_rid           (req_rid),
      .req_pasid_valid   (1'b0),
      .req_pasid         ('0),
      .req_addr          (req_addr),
      .req_size          (`SK_PAGE_4K),
      .busy              (busy),
      .m_atsi_valid      (m_atsi_valid),
      .m_atsi_ready      (m_atsi_ready),
      .m_atsi_rid        (m_atsi_rid),
      .m_atsi_pasid_valid(m_atsi_pasid_valid),
      .m_atsi_pasid      (m_atsi_pasid),
      .m_atsi_addr       (m_atsi_addr),
      .m_atsi_size       (m_atsi_size),
      .m_atsi_itag       (m_atsi_itag),
      .s_atsc_valid      (s_atsc_valid),
      .s_atsc_ready      (s_atsc_ready),
      .s_atsc_rid        (s_atsc_rid),
      .s_atsc_itag       (s_atsc_itag),
      .ev_valid          (ev_valid),
      .ev_ready          (ev_ready),
      .ev_rid            (ev_rid),
      .ev_pasid_valid    (ev_pasid_valid),
      .ev_pasid          (ev_pasid),
      .ev_addr           (ev_addr)
  );

  // invalidations presented to the device, answered late, early or never
  typedef struct {
    logic [`SK_RID_W-1:0]  rid;
    logic [`SK_ITAG_W-1:0] itag;
    int                    due;
  } pending_t;

  pending_t pending[$];
  int cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    req_valid <= rst_n && $urandom_range(1) == 0;
    req_rid <= $urandom_range(3);
    req_addr <= {$urandom, $urandom} & ~64'hFFF;
    m_atsi_ready <= $urandom_range(3) != 0;
    ev_ready <= $urandom_range(2) != 0;

    // most devices answer at once so that itags wrap past quarantined ones
    if (m_atsi_valid && m_atsi_ready && $urandom_range(7) != 0) begin
      if ($urandom_range(3) != 0) pending.push_back('{m_atsi_rid, m_atsi_itag, cycle + 2});
      else pending.push_back('{m_atsi_rid, m_atsi_itag, cycle + $urandom_range(6 * timeout)});
    end

    s_atsc_valid <= 1'b0;
    if (!rst_n) begin
      pending.delete();
    end else if (s_atsc_valid && !s_atsc_ready) begin
      s_atsc_valid <= 1'b1;
    end else if ($urandom_range(15) == 0) begin
      s_atsc_valid <= 1'b1;
      s_atsc_rid   <= $urandom_range(3);
      s_atsc_itag  <= $urandom;
    end else begin
      foreach (pending[k]) begin
        if (pending[k].due <= cycle) begin
          s_atsc_valid <= 1'b1;
          s_atsc_rid   <= pending[k].rid;
          s_atsc_itag  <= pending[k].itag;
          pending.delete(k);
          break;
        end
      end
    end
  end

  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES / 2) @(posedge clk);
    // a short timeout, quarantined for 4T + 1 cycles, after the second reset
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    timeout = 3;
    rst_n <= 1'b1;
    repeat (CYCLES / 2) @(posedge clk);
    $display("TEST PASSED cmd_ats_formal");
    $finish;
  end

endmodule
