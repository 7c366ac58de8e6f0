`include "sk_defs.vh"

module tb_csr;

  timeunit 1ns; timeprecision 1ps;

  localparam int Sources = 5;
  localparam int SrcPtw = 0;
  localparam int SrcCtx = 1;
  localparam int SrcCmdRd = 2;
  localparam int SrcCmdWr = 3;
  localparam int SrcEvt = 4;
  localparam int ReadSources = 3;
  localparam int Ids = 16;

  // values from the register description
  localparam logic [31:0] IdValue = 32'h534B_494F;
  localparam logic [31:0] VersionValue = 32'h0001_0000;
  localparam logic [31:0] AtsTimeoutReset = 32'h0001_0000;
  localparam logic [7:0] ContainThreshReset = 8'd16;
  localparam logic [4:0] RingLogReset = 5'd4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;
  localparam int ErrorLimit = 10;
  int checks = 0;

  always #1.25 clk = ~clk;

  // apb
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;

  // axi
  logic [3:0] awid;
  logic [51:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awvalid;
  logic awready = 1'b0;
  logic [127:0] wdata;
  logic [15:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready = 1'b0;
  logic [3:0] bid = '0;
  logic [1:0] bresp = '0;
  logic bvalid = 1'b0;
  logic bready;
  logic [3:0] arid;
  logic [51:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arvalid;
  logic arready = 1'b0;
  logic [3:0] rid = '0;
  logic [127:0] rdata = '0;
  logic [1:0] rresp = '0;
  logic rlast = 1'b0;
  logic rvalid = 1'b0;
  logic rready;

  // sources
  logic src_valid[Sources];
  logic src_ready[Sources];
  logic [3:0] src_id[Sources];
  logic [51:0] src_addr[Sources];
  logic [1:0] src_len[Sources];
  logic [127:0] src_data[Sources];
  logic [15:0] src_strb[Sources];

  logic mr_valid;
  logic [3:0] mr_id;
  logic [127:0] mr_data;
  logic [1:0] mr_resp;
  logic mr_last;
  logic mb_valid;
  logic [3:0] mb_id;
  logic [1:0] mb_resp;

  // register side
  logic cfg_te;
  logic [39:0] cfg_dt_base;
  logic [16:0] cfg_dt_size;
  logic [7:0] cfg_contain_thresh;
  logic st_contain_valid = 1'b0;
  logic [15:0] st_contain_rid = '0;
  logic cfg_cmd_en;
  logic [39:0] cfg_cmd_base;
  logic [4:0] cfg_cmd_log;
  logic [18:0] cfg_cmd_tail;
  logic cfg_cmd_head_wr;
  logic [18:0] cfg_cmd_head;
  logic cfg_halt_clr;
  logic [31:0] cfg_ats_timeout;
  logic [18:0] st_cmd_head = '0;
  logic st_cmd_halted = 1'b0;
  logic st_cmd_busy = 1'b0;
  logic [31:0] st_cw_count = '0;
  logic cfg_evt_en;
  logic [39:0] cfg_evt_base;
  logic [4:0] cfg_evt_log;
  logic [18:0] cfg_evt_head;
  logic cfg_evt_tail_wr;
  logic [18:0] cfg_evt_tail;
  logic cfg_msi_en;
  logic [51:0] cfg_msi_addr;
  logic [31:0] cfg_msi_data;
  logic [3:0] cfg_irq_en;
  logic [3:0] cfg_irq_clr;
  logic cfg_ovf_clr;
  logic cfg_err_clr;
  logic cfg_drop_clr;
  logic [18:0] st_evt_tail = '0;
  logic [3:0] st_irq_status = '0;
  logic st_evt_overflow = 1'b0;
  logic st_evt_error = 1'b0;
  logic [31:0] st_drop_count = '0;

  sk_csr u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_apb_psel        (psel),
      .s_apb_penable     (penable),
      .s_apb_pwrite      (pwrite),
      .s_apb_paddr       (paddr),
      .s_apb_pwdata      (pwdata),
      .s_apb_pstrb       (pstrb),
      .s_apb_pprot       (pprot),
      .s_apb_pready      (pready),
      .s_apb_prdata      (prdata),
      .s_apb_pslverr     (pslverr),
      .m_axi_awid        (awid),
      .m_axi_awaddr      (awaddr),
      .m_axi_awlen       (awlen),
      .m_axi_awsize      (awsize),
      .m_axi_awburst     (awburst),
      .m_axi_awvalid     (awvalid),
      .m_axi_awready     (awready),
      .m_axi_wdata       (wdata),
      .m_axi_wstrb       (wstrb),
      .m_axi_wlast       (wlast),
      .m_axi_wvalid      (wvalid),
      .m_axi_wready      (wready),
      .m_axi_bid         (bid),
      .m_axi_bresp       (bresp),
      .m_axi_bvalid      (bvalid),
      .m_axi_bready      (bready),
      .m_axi_arid        (arid),
      .m_axi_araddr      (araddr),
      .m_axi_arlen       (arlen),
      .m_axi_arsize      (arsize),
      .m_axi_arburst     (arburst),
      .m_axi_arvalid     (arvalid),
      .m_axi_arready     (arready),
      .m_axi_rid         (rid),
      .m_axi_rdata       (rdata),
      .m_axi_rresp       (rresp),
      .m_axi_rlast       (rlast),
      .m_axi_rvalid      (rvalid),
      .m_axi_rready      (rready),
      .ptw_ar_valid      (src_valid[SrcPtw]),
      .ptw_ar_ready      (src_ready[SrcPtw]),
      .ptw_ar_id         (src_id[SrcPtw]),
      .ptw_ar_addr       (src_addr[SrcPtw]),
      .ptw_ar_len        (src_len[SrcPtw]),
      .ctx_ar_valid      (src_valid[SrcCtx]),
      .ctx_ar_ready      (src_ready[SrcCtx]),
      .ctx_ar_id         (src_id[SrcCtx]),
      .ctx_ar_addr       (src_addr[SrcCtx]),
      .ctx_ar_len        (src_len[SrcCtx]),
      .cmd_ar_valid      (src_valid[SrcCmdRd]),
      .cmd_ar_ready      (src_ready[SrcCmdRd]),
      .cmd_ar_id         (src_id[SrcCmdRd]),
      .cmd_ar_addr       (src_addr[SrcCmdRd]),
      .cmd_ar_len        (src_len[SrcCmdRd]),
      .cmd_aw_valid      (src_valid[SrcCmdWr]),
      .cmd_aw_ready      (src_ready[SrcCmdWr]),
      .cmd_aw_id         (src_id[SrcCmdWr]),
      .cmd_aw_addr       (src_addr[SrcCmdWr]),
      .cmd_aw_data       (src_data[SrcCmdWr]),
      .cmd_aw_strb       (src_strb[SrcCmdWr]),
      .evt_aw_valid      (src_valid[SrcEvt]),
      .evt_aw_ready      (src_ready[SrcEvt]),
      .evt_aw_id         (src_id[SrcEvt]),
      .evt_aw_addr       (src_addr[SrcEvt]),
      .evt_aw_data       (src_data[SrcEvt]),
      .evt_aw_strb       (src_strb[SrcEvt]),
      .mr_valid          (mr_valid),
      .mr_id             (mr_id),
      .mr_data           (mr_data),
      .mr_resp           (mr_resp),
      .mr_last           (mr_last),
      .mb_valid          (mb_valid),
      .mb_id             (mb_id),
      .mb_resp           (mb_resp),
      .cfg_te            (cfg_te),
      .cfg_dt_base       (cfg_dt_base),
      .cfg_dt_size       (cfg_dt_size),
      .cfg_contain_thresh(cfg_contain_thresh),
      .st_contain_valid  (st_contain_valid),
      .st_contain_rid    (st_contain_rid),
      .cfg_cmd_en        (cfg_cmd_en),
      .cfg_cmd_base      (cfg_cmd_base),
      .cfg_cmd_log       (cfg_cmd_log),
      .cfg_cmd_tail      (cfg_cmd_tail),
      .cfg_cmd_head_wr   (cfg_cmd_head_wr),
      .cfg_cmd_head      (cfg_cmd_head),
      .cfg_halt_clr      (cfg_halt_clr),
      .cfg_ats_timeout   (cfg_ats_timeout),
      .st_cmd_head       (st_cmd_head),
      .st_cmd_halted     (st_cmd_halted),
      .st_cmd_busy       (st_cmd_busy),
      .st_cw_count       (st_cw_count),
      .cfg_evt_en        (cfg_evt_en),
      .cfg_evt_base      (cfg_evt_base),
      .cfg_evt_log       (cfg_evt_log),
      .cfg_evt_head      (cfg_evt_head),
      .cfg_evt_tail_wr   (cfg_evt_tail_wr),
      .cfg_evt_tail      (cfg_evt_tail),
      .cfg_msi_en        (cfg_msi_en),
      .cfg_msi_addr      (cfg_msi_addr),
      .cfg_msi_data      (cfg_msi_data),
      .cfg_irq_en        (cfg_irq_en),
      .cfg_irq_clr       (cfg_irq_clr),
      .cfg_ovf_clr       (cfg_ovf_clr),
      .cfg_err_clr       (cfg_err_clr),
      .cfg_drop_clr      (cfg_drop_clr),
      .st_evt_tail       (st_evt_tail),
      .st_irq_status     (st_irq_status),
      .st_evt_overflow   (st_evt_overflow),
      .st_evt_error      (st_evt_error),
      .st_drop_count     (st_drop_count)
  );

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string msg);
    errors++;
    $error("t=%0t cycle %0d: %s", $time, cycle, msg);
    if (errors >= ErrorLimit) $fatal(1, "tb_csr: stopped after %0d errors", errors);
  endtask

  task automatic expect_eq(input string what, input logic [127:0] got, input logic [127:0] want);
    checks++;
    if (got !== want) begin
      fail($sformatf("%s: got %h, expected %h", what, got, want));
    end
  endtask

  // register model

  logic [ 3:0] m_ctrl;
  logic [ 3:0] m_irq_en;
  logic [39:0] m_dt_base;
  logic [19:0] m_dt_lo_written;
  logic [16:0] m_dt_size;
  logic [39:0] m_cmd_base;
  logic [ 4:0] m_cmd_log;
  logic [14:0] m_cmd_tail;
  logic [39:0] m_evt_base;
  logic [ 4:0] m_evt_log;
  logic [14:0] m_evt_head;
  logic [31:0] m_ats_timeout;
  logic [ 7:0] m_thresh;
  logic [49:0] m_msi_addr;
  logic [31:0] m_msi_data;

  // a read whose setup phase is two or more cycles after a dropped response sees
  // AXI_UNEXPECTED, and a response during the setup or access phase of the clearing
  // write leaves it set
  localparam int StrayDelay = 2;
  bit m_unexp;
  longint stray_at;
  longint setup_at;

  function automatic bit unexp_loose();
    return cycle - stray_at < StrayDelay;
  endfunction

  // expected pulses: kinds 0 halt, 1 overflow, 2 error, 3 drop, 4-7 irq causes,
  // 8 command head write, 9 event tail write
  localparam int PulseKinds = 10;
  localparam int PulseCmdHead = 8;
  localparam int PulseEvtTail = 9;
  localparam int PulseWindow = 3;

  typedef struct {
    longint deadline;
    logic [18:0] value;
  } pulse_t;

  pulse_t pulse_q[PulseKinds][$];
  int pulse_seen[PulseKinds];

  function automatic logic [4:0] clamp_log(input logic [4:0] v);
    if (v < 5'd4) return 5'd4;
    if (v > 5'd15) return 5'd15;
    return v;
  endfunction

  function automatic logic [31:0] byte_mask(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  task automatic model_reset();
    m_ctrl = '0;
    m_irq_en = '0;
    m_dt_base = '0;
    m_dt_lo_written = '0;
    m_dt_size = '0;
    m_cmd_base = '0;
    m_cmd_log = RingLogReset;
    m_cmd_tail = '0;
    m_evt_base = '0;
    m_evt_log = RingLogReset;
    m_evt_head = '0;
    m_ats_timeout = AtsTimeoutReset;
    m_thresh = ContainThreshReset;
    m_msi_addr = '0;
    m_msi_data = '0;
    m_unexp = 1'b0;
    stray_at = -1000;
    for (int k = 0; k < PulseKinds; k++) begin
      pulse_q[k].delete();
    end
  endtask

  // returns {error, data}
  function automatic logic [32:0] model_read(input logic [11:0] a);
    logic [31:0] d;
    d = '0;
    case (a)
      `SK_REG_ID: d = IdValue;
      `SK_REG_VERSION: d = VersionValue;
      `SK_REG_CTRL: d[3:0] = m_ctrl;
      `SK_REG_STATUS: d[4:0] = {m_unexp, st_cmd_busy, st_evt_error, st_evt_overflow, st_cmd_halted};
      `SK_REG_IRQ_STATUS: d[3:0] = st_irq_status;
      `SK_REG_IRQ_ENABLE: d[3:0] = m_irq_en;
      `SK_REG_DT_BASE_LO: d[31:12] = m_dt_lo_written;
      `SK_REG_DT_BASE_HI: d[19:0] = m_dt_base[39:20];
      `SK_REG_DT_SIZE: d[16:0] = m_dt_size;
      `SK_REG_CMD_BASE_LO: d[31:12] = m_cmd_base[19:0];
      `SK_REG_CMD_BASE_HI: d[19:0] = m_cmd_base[39:20];
      `SK_REG_CMD_SIZE: d[4:0] = m_cmd_log;
      `SK_REG_CMD_HEAD: d[18:4] = st_cmd_head[18:4];
      `SK_REG_CMD_TAIL: d[18:4] = m_cmd_tail;
      `SK_REG_EVT_BASE_LO: d[31:12] = m_evt_base[19:0];
      `SK_REG_EVT_BASE_HI: d[19:0] = m_evt_base[39:20];
      `SK_REG_EVT_SIZE: d[4:0] = m_evt_log;
      `SK_REG_EVT_HEAD: d[18:4] = m_evt_head;
      `SK_REG_EVT_TAIL: d[18:4] = st_evt_tail[18:4];
      `SK_REG_DROP_COUNT: d = st_drop_count;
      `SK_REG_CW_STATUS: d = st_cw_count;
      `SK_REG_ATS_TIMEOUT: d = m_ats_timeout;
      `SK_REG_CONTAIN_THRESH: d[7:0] = m_thresh;
      `SK_REG_CONTAIN_LAST: d = {st_contain_valid, 15'd0, st_contain_rid};
      `SK_REG_MSI_ADDR_LO: d[31:2] = m_msi_addr[29:0];
      `SK_REG_MSI_ADDR_HI: d[19:0] = m_msi_addr[49:30];
      `SK_REG_MSI_DATA: d = m_msi_data;
      default: return {1'b1, 32'd0};
    endcase
    return {1'b0, d};
  endfunction

  task automatic expect_pulse(input int kind, input logic [18:0] value);
    pulse_t p;
    p.deadline = cycle + PulseWindow;
    p.value = value;
    pulse_q[kind].push_back(p);
  endtask

  task automatic model_write(input logic [11:0] a, input logic [31:0] wd, input logic [3:0] strb);
    logic [32:0] rd;
    logic [31:0] mask;
    logic [31:0] v;
    logic [31:0] ones;
    rd = model_read(a);
    if (rd[32]) return;
    mask = byte_mask(strb);
    v = (rd[31:0] & ~mask) | (wd & mask);
    ones = wd & mask;
    case (a)
      `SK_REG_CTRL: m_ctrl = v[3:0];
      `SK_REG_STATUS: begin
        if (ones[0]) expect_pulse(0, '0);
        if (ones[1]) expect_pulse(1, '0);
        if (ones[2]) expect_pulse(2, '0);
        if (ones[`SK_STATUS_AXI_UNEXPECTED] && stray_at < setup_at) m_unexp = 1'b0;
      end
      `SK_REG_IRQ_STATUS: begin
        for (int k = 0; k < 4; k++) begin
          if (ones[k]) expect_pulse(4 + k, '0);
        end
      end
      `SK_REG_IRQ_ENABLE: m_irq_en = v[3:0];
      // the low half takes effect with the next high half
      `SK_REG_DT_BASE_LO: m_dt_lo_written = v[31:12];
      `SK_REG_DT_BASE_HI: m_dt_base = {v[19:0], m_dt_lo_written};
      `SK_REG_DT_SIZE: m_dt_size = (v[16:0] > 17'h10000) ? 17'h10000 : v[16:0];
      `SK_REG_CMD_BASE_LO: if (!m_ctrl[1]) m_cmd_base[19:0] = v[31:12];
      `SK_REG_CMD_BASE_HI: if (!m_ctrl[1]) m_cmd_base[39:20] = v[19:0];
      `SK_REG_CMD_SIZE: if (!m_ctrl[1]) m_cmd_log = clamp_log(v[4:0]);
      `SK_REG_CMD_HEAD: if (!m_ctrl[1]) expect_pulse(PulseCmdHead, {v[18:4], 4'd0});
      `SK_REG_CMD_TAIL: m_cmd_tail = v[18:4];
      `SK_REG_EVT_BASE_LO: if (!m_ctrl[2]) m_evt_base[19:0] = v[31:12];
      `SK_REG_EVT_BASE_HI: if (!m_ctrl[2]) m_evt_base[39:20] = v[19:0];
      `SK_REG_EVT_SIZE: if (!m_ctrl[2]) m_evt_log = clamp_log(v[4:0]);
      `SK_REG_EVT_HEAD: m_evt_head = v[18:4];
      `SK_REG_EVT_TAIL: if (!m_ctrl[2]) expect_pulse(PulseEvtTail, {v[18:4], 4'd0});
      `SK_REG_DROP_COUNT: expect_pulse(3, '0);
      `SK_REG_ATS_TIMEOUT: m_ats_timeout = v;
      `SK_REG_CONTAIN_THRESH: m_thresh = v[7:0];
      `SK_REG_MSI_ADDR_LO: m_msi_addr[29:0] = v[31:2];
      `SK_REG_MSI_ADDR_HI: m_msi_addr[49:30] = v[19:0];
      `SK_REG_MSI_DATA: m_msi_data = v;
      default: ;
    endcase
  endtask

  task automatic check_config();
    expect_eq("cfg_te", cfg_te, m_ctrl[0]);
    expect_eq("cfg_cmd_en", cfg_cmd_en, m_ctrl[1]);
    expect_eq("cfg_evt_en", cfg_evt_en, m_ctrl[2]);
    expect_eq("cfg_msi_en", cfg_msi_en, m_ctrl[3]);
    expect_eq("cfg_irq_en", cfg_irq_en, m_irq_en);
    expect_eq("cfg_dt_base", cfg_dt_base, m_dt_base);
    expect_eq("cfg_dt_size", cfg_dt_size, m_dt_size);
    expect_eq("cfg_cmd_base", cfg_cmd_base, m_cmd_base);
    expect_eq("cfg_cmd_log", cfg_cmd_log, m_cmd_log);
    expect_eq("cfg_cmd_tail", cfg_cmd_tail, {m_cmd_tail, 4'd0});
    expect_eq("cfg_evt_base", cfg_evt_base, m_evt_base);
    expect_eq("cfg_evt_log", cfg_evt_log, m_evt_log);
    expect_eq("cfg_evt_head", cfg_evt_head, {m_evt_head, 4'd0});
    expect_eq("cfg_ats_timeout", cfg_ats_timeout, m_ats_timeout);
    expect_eq("cfg_contain_thresh", cfg_contain_thresh, m_thresh);
    expect_eq("cfg_msi_addr", cfg_msi_addr, {m_msi_addr, 2'd0});
    expect_eq("cfg_msi_data", cfg_msi_data, m_msi_data);
  endtask

  // pulse monitor: every pulse must be expected, and every expected pulse must come
  // within the window
  always @(posedge clk) begin
    logic [PulseKinds-1:0] seen;
    logic [18:0] value[PulseKinds];
    if (!rst_n) begin
      for (int k = 0; k < PulseKinds; k++) begin
        pulse_q[k].delete();
      end
    end else begin
      seen = {
        cfg_evt_tail_wr,
        cfg_cmd_head_wr,
        cfg_irq_clr,
        cfg_drop_clr,
        cfg_err_clr,
        cfg_ovf_clr,
        cfg_halt_clr
      };
      for (int k = 0; k < PulseKinds; k++) begin
        value[k] = '0;
      end
      value[PulseCmdHead] = cfg_cmd_head;
      value[PulseEvtTail] = cfg_evt_tail;
      for (int k = 0; k < PulseKinds; k++) begin
        if (seen[k]) begin
          pulse_seen[k]++;
          checks++;
          if (pulse_q[k].size() == 0) begin
            fail($sformatf("unexpected pulse of kind %0d", k));
          end else begin
            if (value[k] !== pulse_q[k][0].value) begin
              fail($sformatf(
                   "pulse kind %0d value %h, expected %h", k, value[k], pulse_q[k][0].value));
            end
            void'(pulse_q[k].pop_front());
          end
        end else if (pulse_q[k].size() != 0 && pulse_q[k][0].deadline < cycle) begin
          fail($sformatf("missing pulse of kind %0d", k));
          void'(pulse_q[k].pop_front());
        end
      end
    end
  end

  // apb driver

  task automatic randomize_status();
    st_cmd_head = 19'($urandom());
    st_cmd_halted = 1'($urandom());
    st_cmd_busy = 1'($urandom());
    st_cw_count = $urandom();
    st_evt_tail = 19'($urandom());
    st_irq_status = 4'($urandom());
    st_evt_overflow = 1'($urandom());
    st_evt_error = 1'($urandom());
    st_drop_count = $urandom();
    st_contain_valid = 1'($urandom());
    st_contain_rid = 16'($urandom());
  endtask

  // one transfer, setup in the current cycle when called at a negative edge
  task automatic apb_xfer(input logic write, input logic [11:0] a, input logic [31:0] wd,
                          input logic [3:0] strb);
    logic [32:0] want;
    check_config();
    setup_at = cycle;
    want = model_read(a);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = a;
    pwdata = wd;
    pstrb = write ? strb : 4'd0;
    pprot = 3'($urandom());
    @(negedge clk);
    penable = 1'b1;
    do @(posedge clk); while (!pready);
    expect_eq($sformatf("pslverr at %h", a), pslverr, want[32]);
    if (!write && !want[32]) begin
      if (a == `SK_REG_STATUS && unexp_loose()) begin
        want[`SK_STATUS_AXI_UNEXPECTED] = prdata[`SK_STATUS_AXI_UNEXPECTED];
      end
      expect_eq($sformatf("read of %h", a), prdata, want[31:0]);
    end
    if (write) begin
      model_write(a, wd, strb);
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] a, input logic [31:0] wd,
                           input logic [3:0] strb = 4'hF);
    apb_xfer(1'b1, a, wd, strb);
  endtask

  task automatic apb_read(input logic [11:0] a);
    apb_xfer(1'b0, a, '0, '0);
  endtask

  logic [11:0] mapped[$] = '{
      `SK_REG_ID,
      `SK_REG_VERSION,
      `SK_REG_CTRL,
      `SK_REG_STATUS,
      `SK_REG_IRQ_STATUS,
      `SK_REG_IRQ_ENABLE,
      `SK_REG_DT_BASE_LO,
      `SK_REG_DT_BASE_HI,
      `SK_REG_DT_SIZE,
      `SK_REG_CMD_BASE_LO,
      `SK_REG_CMD_BASE_HI,
      `SK_REG_CMD_SIZE,
      `SK_REG_CMD_HEAD,
      `SK_REG_CMD_TAIL,
      `SK_REG_EVT_BASE_LO,
      `SK_REG_EVT_BASE_HI,
      `SK_REG_EVT_SIZE,
      `SK_REG_EVT_HEAD,
      `SK_REG_EVT_TAIL,
      `SK_REG_DROP_COUNT,
      `SK_REG_CW_STATUS,
      `SK_REG_ATS_TIMEOUT,
      `SK_REG_CONTAIN_THRESH,
      `SK_REG_CONTAIN_LAST,
      `SK_REG_MSI_ADDR_LO,
      `SK_REG_MSI_ADDR_HI,
      `SK_REG_MSI_DATA
  };

  function automatic logic [31:0] random_word();
    case ($urandom_range(
        0, 4
    ))
      0: return 32'hFFFF_FFFF;
      1: return 32'h0;
      default: return $urandom();
    endcase
  endfunction

  function automatic logic [3:0] random_strb();
    return ($urandom_range(0, 3) == 0) ? 4'($urandom()) : 4'hF;
  endfunction

  // register tests

  task automatic test_reset_values();
    randomize_status();
    @(negedge clk);
    check_config();
    foreach (mapped[i]) apb_read(mapped[i]);
  endtask

  task automatic test_access_types();
    // every register with ones, zeros and single byte lanes
    foreach (mapped[i]) begin
      apb_write(mapped[i], 32'hFFFF_FFFF);
      apb_read(mapped[i]);
      apb_write(mapped[i], 32'h0);
      apb_read(mapped[i]);
      for (int b = 0; b < 4; b++) begin
        apb_write(mapped[i], $urandom(), 4'(1 << b));
        apb_read(mapped[i]);
      end
      apb_write(mapped[i], $urandom(), 4'h0);
      apb_read(mapped[i]);
    end

    // ring sizes and device table size clamp
    foreach (mapped[i]) begin
      if (mapped[i] == `SK_REG_CMD_SIZE || mapped[i] == `SK_REG_EVT_SIZE) begin
        for (int v = 0; v < 32; v++) begin
          apb_write(mapped[i], v);
          apb_read(mapped[i]);
        end
      end
    end
    foreach (mapped[i]) begin
      if (mapped[i] == `SK_REG_DT_SIZE) begin
        apb_write(mapped[i], 32'h0000_FFFF);
        apb_read(mapped[i]);
        apb_write(mapped[i], 32'h0001_0000);
        apb_read(mapped[i]);
        apb_write(mapped[i], 32'h0001_0001);
        apb_read(mapped[i]);
        apb_write(mapped[i], 32'h0001_FFFF);
        apb_read(mapped[i]);
      end
    end
  endtask

  task automatic test_ring_interlocks();
    logic [11:0] ring_regs[$] = '{
        `SK_REG_CMD_BASE_LO,
        `SK_REG_CMD_BASE_HI,
        `SK_REG_CMD_SIZE,
        `SK_REG_CMD_HEAD,
        `SK_REG_CMD_TAIL,
        `SK_REG_EVT_BASE_LO,
        `SK_REG_EVT_BASE_HI,
        `SK_REG_EVT_SIZE,
        `SK_REG_EVT_HEAD,
        `SK_REG_EVT_TAIL
    };
    for (int ctrl = 0; ctrl < 16; ctrl++) begin
      apb_write(`SK_REG_CTRL, ctrl);
      foreach (ring_regs[i]) begin
        randomize_status();
        apb_write(ring_regs[i], $urandom(), random_strb());
        apb_read(ring_regs[i]);
      end
    end
    apb_write(`SK_REG_CTRL, 0);
  endtask

  task automatic test_side_effects();
    for (int n = 0; n < 64; n++) begin
      randomize_status();
      apb_write(`SK_REG_STATUS, $urandom(), random_strb());
      apb_write(`SK_REG_IRQ_STATUS, $urandom(), random_strb());
      apb_write(`SK_REG_DROP_COUNT, $urandom(), 4'($urandom()));
      apb_read(`SK_REG_STATUS);
      apb_read(`SK_REG_IRQ_STATUS);
      apb_read(`SK_REG_DROP_COUNT);
    end
    // read-only registers ignore writes
    apb_write(`SK_REG_ID, 32'h0);
    apb_write(`SK_REG_VERSION, 32'h0);
    apb_write(`SK_REG_CW_STATUS, 32'h0);
    apb_write(`SK_REG_CONTAIN_LAST, 32'h0);
    apb_read(`SK_REG_ID);
    apb_read(`SK_REG_VERSION);
  endtask

  task automatic test_slverr();
    // every unmapped aligned offset, both directions, with all registers loaded first
    foreach (mapped[i]) apb_write(mapped[i], $urandom());
    for (int a = 0; a < 4096; a += 4) begin
      if (model_read(12'(a)) >> 32) begin
        apb_write(12'(a), $urandom());
        apb_read(12'(a));
      end
    end
    // misaligned offsets of every register
    foreach (mapped[i]) begin
      for (int lo = 1; lo < 4; lo++) begin
        apb_write(mapped[i] | 12'(lo), $urandom());
        apb_read(mapped[i] | 12'(lo));
      end
    end
    foreach (mapped[i]) apb_read(mapped[i]);
  endtask

  task automatic test_random_registers(input int count);
    logic [11:0] a;
    for (int n = 0; n < count; n++) begin
      if ($urandom_range(0, 3) == 0) randomize_status();
      if ($urandom_range(0, 9) == 0) begin
        a = 12'($urandom());
      end else begin
        a = mapped[$urandom_range(0, mapped.size()-1)];
      end
      if ($urandom_range(0, 1) == 0) begin
        apb_write(a, random_word(), random_strb());
      end else begin
        apb_read(a);
      end
      if ($urandom_range(0, 3) == 0) @(negedge clk);
    end
  endtask

  // memory-port sources

  int src_rate[Sources];
  int src_cap[Sources] = '{8, 4, 1, 1, 2};
  int src_out[Sources];
  int src_max_out[Sources];
  int src_grants[Sources];
  bit traffic_on = 1'b0;

  typedef struct {
    logic [3:0]   id;
    logic [51:0]  addr;
    logic [1:0]   len;
    logic [127:0] data;
    logic [15:0]  strb;
  } req_t;

  req_t issued_q[Sources][$];

  // a read id carries one burst at a time, from the request to its last beat
  bit rd_id_busy[Ids];

  function automatic int source_of_read(input logic [3:0] id);
    if (id < 8) return SrcPtw;
    if (id < 12) return SrcCtx;
    if (id == 12) return SrcCmdRd;
    return -1;
  endfunction

  function automatic int source_of_write(input logic [3:0] id);
    if (id == 13) return SrcCmdWr;
    if (id >= 14) return SrcEvt;
    return -1;
  endfunction

  function automatic int free_read_id(input int first, input int last);
    int ids[$];
    for (int i = first; i <= last; i++) if (!rd_id_busy[i]) ids.push_back(i);
    if (ids.size() == 0) return -1;
    return ids[$urandom_range(0, ids.size()-1)];
  endfunction

  task automatic request(input int s, input int id, input logic [1:0] len);
    src_id[s]    = 4'(id);
    src_addr[s]  = {$urandom(), 20'($urandom())} & ~52'hF;
    src_len[s]   = len;
    src_data[s]  = {$urandom(), $urandom(), $urandom(), $urandom()};
    src_strb[s]  = 16'($urandom());
    src_valid[s] = 1'b1;
    if (s < ReadSources) rd_id_busy[id] = 1'b1;
  endtask

  task automatic new_request(input int s);
    int id;
    case (s)
      SrcPtw:   id = free_read_id(0, 7);
      SrcCtx:   id = free_read_id(8, 11);
      SrcCmdRd: id = free_read_id(12, 12);
      SrcCmdWr: id = 13;
      default:  id = $urandom_range(14, 15);
    endcase
    if (id < 0) return;
    request(s, id, (s == SrcPtw) ? 2'd0 : 2'($urandom()));
  endtask

  initial begin
    for (int s = 0; s < Sources; s++) begin
      src_valid[s] = 1'b0;
      src_id[s] = '0;
      src_addr[s] = '0;
      src_len[s] = '0;
      src_data[s] = '0;
      src_strb[s] = '0;
      src_rate[s] = 0;
    end
  end

  // sources drive at the negative edge and drop valid only after a handshake
  int src_grants_seen[Sources];

  always @(negedge clk) begin
    for (int s = 0; s < Sources; s++) begin
      if (!rst_n || src_grants[s] != src_grants_seen[s]) src_valid[s] = 1'b0;
      src_grants_seen[s] = src_grants[s];
    end
    if (rst_n && traffic_on) begin
      for (int s = 0; s < Sources; s++) begin
        if (!src_valid[s] && $urandom_range(1, 100) <= src_rate[s]) new_request(s);
      end
    end
  end

  // memory model

  int ar_stall = 0;
  int aw_stall = 0;
  int w_stall = 0;
  int lat_min = 1;
  int lat_max = 8;
  int err_rate = 10;
  int resp_gap = 25;

  // responses whose id has nothing outstanding, queued by a test or drawn at random
  typedef struct {
    bit read;
    logic [3:0] id;
    bit last;
  } stray_t;

  int stray_pct = 0;
  stray_t stray_q[$];

  // read beats whose rlast is inverted, queued by a test as id and beat or drawn at random
  typedef struct {
    int id;
    int beat;
  } last_fault_t;

  int last_fault_pct = 0;
  last_fault_t last_fault_q[$];
  int last_missing = 0;
  int last_early = 0;
  bit r_stray = 1'b0;
  bit b_stray = 1'b0;
  int strays_read = 0;
  int strays_write = 0;

  typedef struct {
    int beats;
    int sent;
    longint ready_at;
  } rd_pend_t;

  typedef struct {
    logic [3:0] id;
    longint ready_at;
  } wr_pend_t;

  rd_pend_t rd_pend[Ids][$];
  wr_pend_t b_pend[$];
  logic [3:0] aw_id_q[$];
  req_t w_expect_q[$];

  typedef struct {
    logic [3:0] id;
    logic [127:0] data;
    logic [1:0] resp;
    logic last;
  } beat_t;

  beat_t mr_expect_q[$];
  beat_t mb_expect_q[$];

  function automatic logic [1:0] random_resp();
    if ($urandom_range(1, 100) > err_rate) return `SK_AXI_RESP_OKAY;
    return $urandom_range(0, 1) ? `SK_AXI_RESP_SLVERR : `SK_AXI_RESP_DECERR;
  endfunction

  function automatic bit read_idle(input int id);
    return rd_pend[id].size() == 0;
  endfunction

  function automatic bit write_idle(input int id);
    foreach (b_pend[i]) if (b_pend[i].id == id) return 0;
    foreach (w_expect_q[i]) if (w_expect_q[i].id == id) return 0;
    return 1;
  endfunction

  function automatic int idle_id(input bit read);
    int ids[$];
    for (int i = 0; i < Ids; i++) begin
      if (read ? read_idle(i) : write_idle(i)) ids.push_back(i);
    end
    if (ids.size() == 0) return -1;
    return ids[$urandom_range(0, ids.size()-1)];
  endfunction

  function automatic bit take_stray(input bit read, output logic [3:0] id, output bit last);
    int pick;
    foreach (stray_q[i]) begin
      if (stray_q[i].read == read) begin
        id   = stray_q[i].id;
        last = stray_q[i].last;
        stray_q.delete(i);
        return 1;
      end
    end
    if ($urandom_range(1, 100) > stray_pct) return 0;
    pick = idle_id(read);
    if (pick < 0) return 0;
    id   = 4'(pick);
    last = 1'($urandom());
    return 1;
  endfunction

  function automatic bit flip_last(input int id, input int beat);
    foreach (last_fault_q[i]) begin
      if (last_fault_q[i].id == id && last_fault_q[i].beat == beat) begin
        last_fault_q.delete(i);
        return 1;
      end
    end
    return $urandom_range(1, 100) <= last_fault_pct;
  endfunction

  // memory drives at the negative edge and holds valid until the handshake
  int r_taken = 0;
  int r_taken_seen = 0;
  int b_taken = 0;
  int b_taken_seen = 0;

  always @(negedge clk) begin
    int ready_ids[$];
    int pick;
    bit b_last_unused;
    if (r_taken != r_taken_seen) rvalid = 1'b0;
    if (b_taken != b_taken_seen) bvalid = 1'b0;
    r_taken_seen = r_taken;
    b_taken_seen = b_taken;
    if (!rst_n) begin
      arready = 1'b0;
      awready = 1'b0;
      wready  = 1'b0;
      rvalid  = 1'b0;
      bvalid  = 1'b0;
    end else begin
      arready = $urandom_range(1, 100) > ar_stall;
      awready = $urandom_range(1, 100) > aw_stall;
      wready  = $urandom_range(1, 100) > w_stall;

      if (!rvalid && take_stray(1'b1, rid, rlast)) begin
        rvalid  = 1'b1;
        r_stray = 1'b1;
        rdata   = {$urandom(), $urandom(), $urandom(), $urandom()};
        rresp   = random_resp();
      end else if (!rvalid) begin
        r_stray = 1'b0;
        ready_ids.delete();
        for (int i = 0; i < Ids; i++) begin
          if (rd_pend[i].size() != 0 && rd_pend[i][0].ready_at <= cycle) ready_ids.push_back(i);
        end
        if (ready_ids.size() != 0 && $urandom_range(1, 100) > resp_gap) begin
          pick = ready_ids[$urandom_range(0, ready_ids.size()-1)];
          rvalid = 1'b1;
          rid = 4'(pick);
          rdata = {$urandom(), $urandom(), $urandom(), $urandom()};
          rresp = random_resp();
          rlast = (rd_pend[pick][0].beats == 1);
          if (flip_last(pick, rd_pend[pick][0].sent)) rlast = !rlast;
        end
      end

      if (!bvalid && take_stray(1'b0, bid, b_last_unused)) begin
        bvalid  = 1'b1;
        b_stray = 1'b1;
        bresp   = random_resp();
      end else if (!bvalid) begin
        b_stray = 1'b0;
        pick = -1;
        foreach (b_pend[i]) begin
          if (pick < 0 && b_pend[i].ready_at <= cycle) begin
            // a younger response of the same id may not pass an older one
            pick = i;
            for (int j = 0; j < i; j++) begin
              if (b_pend[j].id == b_pend[i].id) pick = -1;
            end
          end
        end
        if (pick >= 0 && $urandom_range(1, 100) > resp_gap) begin
          bvalid = 1'b1;
          bid = b_pend[pick].id;
          bresp = random_resp();
        end
      end
    end
  end

  // port monitor and arbiter model

  // no request with credit waits long, whatever the memory does
  localparam int StarveLimit = 4000;

  longint waiting_since[Sources];
  int passed_over[Sources];

  function automatic bit eligible(input int s);
    return src_valid[s] && (src_out[s] < src_cap[s]);
  endfunction

  task automatic monitor_reset();
    for (int s = 0; s < Sources; s++) begin
      issued_q[s].delete();
      src_out[s] = 0;
      passed_over[s] = 0;
      waiting_since[s] = -1;
    end
    for (int i = 0; i < Ids; i++) begin
      rd_pend[i].delete();
      rd_id_busy[i] = 1'b0;
    end
    b_pend.delete();
    aw_id_q.delete();
    w_expect_q.delete();
    mr_expect_q.delete();
    mb_expect_q.delete();
  endtask

  task automatic take_grant(input int s);
    req_t r;
    r.id   = src_id[s];
    r.addr = src_addr[s];
    r.len  = src_len[s];
    r.data = src_data[s];
    r.strb = src_strb[s];
    issued_q[s].push_back(r);
    src_out[s]++;
    src_grants[s]++;
    if (src_out[s] > src_max_out[s]) src_max_out[s] = src_out[s];
  endtask

  logic rst_seen = 1'b0;

  always @(posedge clk) begin
    int granted;
    int read_granted;
    int write_granted;
    int s;
    req_t r;
    beat_t bt;
    rd_pend_t rp;
    wr_pend_t wp;
    bit last_due;

    if (!rst_n) begin
      monitor_reset();
      // valid and ready outputs are low from the second reset cycle on
      if (rst_seen) begin
        checks++;
        if (pready || awvalid || wvalid || arvalid || rready || bready || mr_valid || mb_valid ||
            src_ready[0] || src_ready[1] || src_ready[2] || src_ready[3] || src_ready[4]) begin
          fail("valid or ready output high during reset");
        end
      end
      rst_seen <= 1'b1;
    end else begin
      rst_seen <= 1'b0;

      // grants: one a cycle in each group, only to a source with credit
      read_granted = -1;
      for (s = 0; s < ReadSources; s++) begin
        if (src_valid[s] && src_ready[s]) begin
          if (read_granted >= 0) fail("two read sources granted in one cycle");
          read_granted = s;
        end
      end
      write_granted = -1;
      for (s = SrcCmdWr; s <= SrcEvt; s++) begin
        if (src_valid[s] && src_ready[s]) begin
          if (write_granted >= 0) fail("two write sources granted in one cycle");
          write_granted = s;
        end
      end

      // round robin: a source that waits with credit is passed over by at most
      // every other source of its group once
      for (s = 0; s < Sources; s++) begin
        granted = (s < ReadSources) ? read_granted : write_granted;
        if (granted == s || !eligible(s)) begin
          passed_over[s]   = 0;
          waiting_since[s] = -1;
        end else begin
          if (waiting_since[s] < 0) waiting_since[s] = cycle;
          if (granted >= 0) begin
            passed_over[s]++;
            checks++;
            if (passed_over[s] > ((s < ReadSources) ? ReadSources : Sources - ReadSources) - 1) begin
              fail($sformatf("source %0d passed over %0d times", s, passed_over[s]));
            end
          end
        end
      end

      foreach (src_valid[i]) begin
        if (i == read_granted || i == write_granted) begin
          checks++;
          if (!eligible(i)) fail($sformatf("source %0d granted without credit", i));
          take_grant(i);
        end
      end

      // read address port
      if (arvalid && arready) begin
        s = source_of_read(arid);
        checks++;
        if (s < 0 || issued_q[s].size() == 0) begin
          fail($sformatf("read address with id %0d matches no request", arid));
        end else begin
          r = issued_q[s].pop_front();
          expect_eq("arid", arid, r.id);
          expect_eq("araddr", araddr, r.addr);
          expect_eq("arlen", arlen, {6'd0, r.len});
          expect_eq("arsize", arsize, 3'd4);
          expect_eq("arburst", arburst, 2'b01);
          rp.beats = r.len + 1;
          rp.sent = 0;
          rp.ready_at = cycle + $urandom_range(lat_min, lat_max);
          rd_pend[arid].push_back(rp);
        end
      end

      // write address and data ports
      if (awvalid && awready) begin
        s = source_of_write(awid);
        checks++;
        if (s < 0 || issued_q[s].size() == 0) begin
          fail($sformatf("write address with id %0d matches no request", awid));
        end else begin
          r = issued_q[s].pop_front();
          expect_eq("awid", awid, r.id);
          expect_eq("awaddr", awaddr, r.addr);
          expect_eq("awlen", awlen, 8'd0);
          expect_eq("awsize", awsize, 3'd4);
          expect_eq("awburst", awburst, 2'b01);
          w_expect_q.push_back(r);
        end
      end
      if (wvalid && wready) begin
        checks++;
        if (w_expect_q.size() == 0) begin
          fail("write data before its address");
        end else begin
          r = w_expect_q.pop_front();
          expect_eq("wdata", wdata, r.data);
          expect_eq("wstrb", wstrb, r.strb);
          expect_eq("wlast", wlast, 1'b1);
          wp.id = r.id;
          wp.ready_at = cycle + $urandom_range(lat_min, lat_max);
          b_pend.push_back(wp);
        end
      end

      // memory responses, passed on to the sources
      if (rvalid && rready && r_stray) begin
        // dropped, and only the status bit records it
        strays_read++;
        stray_at = cycle;
        m_unexp  = 1'b1;
        r_taken++;
      end else if (rvalid && rready) begin
        // the burst ends at the beat its length gives or at an early rlast, and a
        // misplaced rlast turns the beat into an error
        last_due = (rd_pend[rid][0].beats == 1);
        bt.id = rid;
        bt.data = rdata;
        bt.resp = rresp;
        bt.last = rlast || last_due;
        if (rlast != last_due) begin
          bt.resp = (rresp == `SK_AXI_RESP_DECERR) ? `SK_AXI_RESP_DECERR : `SK_AXI_RESP_SLVERR;
          if (rlast) last_early++;
          else last_missing++;
          stray_at = cycle;
          m_unexp  = 1'b1;
        end
        mr_expect_q.push_back(bt);
        rd_pend[rid][0].beats--;
        rd_pend[rid][0].sent++;
        if (bt.last) void'(rd_pend[rid].pop_front());
        r_taken++;
      end
      if (bvalid && bready && b_stray) begin
        strays_write++;
        stray_at = cycle;
        m_unexp  = 1'b1;
        b_taken++;
      end else if (bvalid && bready) begin
        bt.id   = bid;
        bt.data = '0;
        bt.resp = bresp;
        bt.last = 1'b1;
        mb_expect_q.push_back(bt);
        for (int i = 0; i < b_pend.size(); i++) begin
          if (b_pend[i].id == bid) begin
            b_pend.delete(i);
            break;
          end
        end
        b_taken++;
      end

      if (mr_valid) begin
        checks++;
        if (mr_expect_q.size() == 0) begin
          fail("read beat broadcast with nothing pending");
        end else begin
          bt = mr_expect_q.pop_front();
          expect_eq("mr_id", mr_id, bt.id);
          expect_eq("mr_data", mr_data, bt.data);
          expect_eq("mr_resp", mr_resp, bt.resp);
          expect_eq("mr_last", mr_last, bt.last);
          if (mr_last) begin
            s = source_of_read(mr_id);
            if (s >= 0) src_out[s]--;
            rd_id_busy[mr_id] = 1'b0;
          end
        end
      end
      if (mb_valid) begin
        checks++;
        if (mb_expect_q.size() == 0) begin
          fail("write response broadcast with nothing pending");
        end else begin
          bt = mb_expect_q.pop_front();
          expect_eq("mb_id", mb_id, bt.id);
          expect_eq("mb_resp", mb_resp, bt.resp);
          s = source_of_write(mb_id);
          if (s >= 0) src_out[s]--;
        end
      end

      for (s = 0; s < Sources; s++) begin
        if (waiting_since[s] >= 0 && cycle - waiting_since[s] > StarveLimit) begin
          fail($sformatf("source %0d starved", s));
          waiting_since[s] = -1;
        end
      end
    end
  end

  task automatic inject_stray(input bit read, input int id, input bit last = 1'b1);
    stray_t st;
    st.read = read;
    st.id   = 4'(id);
    st.last = last;
    stray_q.push_back(st);
    while (stray_q.size() != 0) @(negedge clk);
  endtask

  // stray responses on a quiet port, on walker, context, command and write ids, with a
  // read beat on a write id and a write response on a read id
  task automatic test_stray_responses();
    stray_t cases[$] = '{
        '{1'b1, 4'd3, 1'b1},
        '{1'b1, 4'd9, 1'b0},
        '{1'b1, 4'd12, 1'b1},
        '{1'b1, 4'd14, 1'b1},
        '{1'b0, 4'd13, 1'b1},
        '{1'b0, 4'd15, 1'b1},
        '{1'b0, 4'd0, 1'b1}
    };
    int taken;
    apb_read(`SK_REG_STATUS);
    foreach (cases[i]) begin
      taken = strays_read + strays_write;
      inject_stray(cases[i].read, cases[i].id, cases[i].last);
      repeat (StrayDelay) @(negedge clk);
      expect_eq("stray response taken", strays_read + strays_write, taken + 1);
      expect_eq("status bit known after a stray", unexp_loose(), 1'b0);
      apb_read(`SK_REG_STATUS);
      // only a one with its byte strobe clears the bit
      apb_write(`SK_REG_STATUS, 32'h0000_0010, 4'hE);
      apb_read(`SK_REG_STATUS);
      apb_write(`SK_REG_STATUS, 32'h0000_000F);
      apb_read(`SK_REG_STATUS);
      apb_write(`SK_REG_STATUS, 32'h0000_0010, 4'h1);
      apb_read(`SK_REG_STATUS);
    end
    // strays from two cycles before the setup phase of a clearing write to its access phase
    for (int lead = 0; lead < 4; lead++) begin
      apb_write(`SK_REG_STATUS, 32'h0000_0010);
      stray_q.push_back('{1'b1, 4'd6, 1'b1});
      repeat (lead) @(negedge clk);
      apb_write(`SK_REG_STATUS, 32'h0000_0010);
      repeat (StrayDelay) @(negedge clk);
      apb_read(`SK_REG_STATUS);
    end

    // two in a row, then a clear of every bit
    inject_stray(1'b1, 5);
    inject_stray(1'b0, 14);
    repeat (StrayDelay) @(negedge clk);
    apb_read(`SK_REG_STATUS);
    apb_write(`SK_REG_STATUS, 32'hFFFF_FFFF);
    apb_read(`SK_REG_STATUS);
  endtask

  task automatic expect_unexpected(input string what);
    repeat (StrayDelay) @(negedge clk);
    checks++;
    if (!m_unexp) fail({what, ": the model holds no unexpected response"});
    apb_read(`SK_REG_STATUS);
    apb_write(`SK_REG_STATUS, 32'h0000_0010);
    apb_read(`SK_REG_STATUS);
  endtask

  // Wrong-direction responses while the id has a transfer outstanding the other way.
  // The stray is sent while the real response is still 40 cycles away, and the real
  // one must then complete the transfer and return its credit.
  task automatic test_wrong_direction();
    int taken;
    lat_min = 40;
    lat_max = 40;

    // read beat on the completion-wait store id
    request(SrcCmdWr, 13, 2'd0);
    while (b_pend.size() == 0) @(negedge clk);
    taken = strays_read;
    inject_stray(1'b1, 13, 1'b1);
    expect_eq("read beat on id 13 dropped", strays_read, taken + 1);
    expect_eq("store response still due", b_pend.size(), 1);
    expect_unexpected("read beat on id 13");
    drain();

    // write response on a walker id
    request(SrcPtw, 3, 2'd0);
    while (rd_pend[3].size() == 0) @(negedge clk);
    taken = strays_write;
    inject_stray(1'b0, 3);
    expect_eq("write response on id 3 dropped", strays_write, taken + 1);
    expect_eq("walker read still due", rd_pend[3].size(), 1);
    expect_unexpected("write response on id 3");
    drain();

    // both at once, on the command fetch and event ids
    request(SrcCmdRd, 12, 2'd3);
    request(SrcEvt, 14, 2'd0);
    while (rd_pend[12].size() == 0 || b_pend.size() == 0) @(negedge clk);
    stray_q.push_back('{1'b0, 4'd12, 1'b1});
    stray_q.push_back('{1'b1, 4'd14, 1'b1});
    while (stray_q.size() != 0) @(negedge clk);
    expect_unexpected("write response on id 12 and read beat on id 14");
    drain();

    lat_min = 1;
    lat_max = 8;
  endtask

  // Bursts whose rlast is missing or early. Each ends where its length or the early
  // rlast puts the end, as an error, and returns its credit.
  task automatic test_misplaced_last();
    int missing;
    int early;
    missing = last_missing;
    early = last_early;

    // missing on every walker at once, which held all eight walker credits before
    for (int id = 0; id < 8; id++) begin
      last_fault_q.push_back('{id, 0});
      request(SrcPtw, id, 2'd0);
      while (src_valid[SrcPtw]) @(negedge clk);
    end
    drain();
    expect_unexpected("walker beats without rlast");
    expect_eq("walker reads without rlast", last_missing, missing + 8);
    for (int id = 0; id < 8; id++) begin
      request(SrcPtw, id, 2'd0);
      while (src_valid[SrcPtw]) @(negedge clk);
    end
    drain();

    // missing on the second beat of a device entry, early on the first of a command read
    last_fault_q.push_back('{9, 1});
    request(SrcCtx, 9, 2'd1);
    drain();
    expect_unexpected("device entry without rlast");
    last_fault_q.push_back('{12, 0});
    request(SrcCmdRd, 12, 2'd3);
    drain();
    expect_unexpected("command read with an early rlast");
    last_fault_q.push_back('{12, 2});
    request(SrcCmdRd, 12, 2'd3);
    drain();
    expect_unexpected("command read with rlast on its third beat");
    expect_eq("bursts without rlast", last_missing, missing + 9);
    expect_eq("bursts with an early rlast", last_early, early + 2);
    expect_eq("faults left unused", last_fault_q.size(), 0);
  endtask

  // traffic phases

  task automatic set_rates(input int ptw, input int ctx, input int cmd_rd, input int cmd_wr,
                           input int evt);
    src_rate[SrcPtw]   = ptw;
    src_rate[SrcCtx]   = ctx;
    src_rate[SrcCmdRd] = cmd_rd;
    src_rate[SrcCmdWr] = cmd_wr;
    src_rate[SrcEvt]   = evt;
  endtask

  task automatic drain();
    int wait_cycles;
    bit busy;
    set_rates(0, 0, 0, 0, 0);
    wait_cycles = 0;
    do begin
      @(negedge clk);
      busy = 1'b0;
      for (int s = 0; s < Sources; s++) begin
        if (src_valid[s] || src_out[s] != 0 || issued_q[s].size() != 0) busy = 1'b1;
      end
      wait_cycles++;
    end while (busy && wait_cycles < 20000);
    checks++;
    if (busy) fail("traffic did not drain");
    if (mr_expect_q.size() != 0 || mb_expect_q.size() != 0 || w_expect_q.size() != 0) begin
      fail("responses left over after drain");
    end
  endtask

  task automatic run_traffic(input int cycles);
    traffic_on = 1'b1;
    repeat (cycles) @(negedge clk);
  endtask

  task automatic apply_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    repeat (cycles) @(negedge clk);
    model_reset();
    rst_n = 1'b1;
  endtask

  initial begin
    for (int s = 0; s < Sources; s++) begin
      src_out[s] = 0;
      src_max_out[s] = 0;
      src_grants[s] = 0;
      src_grants_seen[s] = 0;
      waiting_since[s] = -1;
      passed_over[s] = 0;
    end
    model_reset();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // an access in the first cycle after reset
    apb_read(`SK_REG_ID);
    test_reset_values();
    test_access_types();
    test_ring_interlocks();
    test_side_effects();
    test_slverr();
    test_stray_responses();
    test_wrong_direction();
    test_misplaced_last();
    $display("tb_csr: register tests done, %0d checks", checks);

    // light traffic with register accesses, stray responses and misplaced rlast beside it
    stray_pct = 3;
    last_fault_pct = 2;
    set_rates(30, 20, 10, 10, 10);
    fork
      run_traffic(3000);
      test_random_registers(800);
    join
    drain();

    // slow memory, every source keeps requesting, so every credit limit is reached
    lat_min  = 100;
    lat_max  = 300;
    ar_stall = 20;
    aw_stall = 20;
    w_stall  = 20;
    set_rates(100, 100, 100, 100, 100);
    run_traffic(6000);
    drain();
    for (int s = 0; s < Sources; s++) begin
      expect_eq($sformatf("credit limit reached by source %0d", s), src_max_out[s], src_cap[s]);
    end

    // walker storm against back-pressure on every channel
    lat_min  = 1;
    lat_max  = 30;
    ar_stall = 60;
    aw_stall = 60;
    w_stall  = 60;
    set_rates(100, 40, 30, 30, 50);
    run_traffic(6000);

    // reset in the middle of traffic, then an access and requests in the first cycle
    apply_reset(3);
    apb_read(`SK_REG_CTRL);
    test_reset_values();
    set_rates(60, 60, 60, 60, 60);
    fork
      run_traffic(4000);
      test_random_registers(1200);
    join
    drain();
    stray_pct = 0;
    last_fault_pct = 0;

    // fast memory, no stalls
    lat_min   = 0;
    lat_max   = 2;
    ar_stall  = 0;
    aw_stall  = 0;
    w_stall   = 0;
    err_rate  = 30;
    set_rates(100, 100, 100, 100, 100);
    run_traffic(3000);
    drain();

    // one source alone streams a request every cycle
    err_rate = 10;
    resp_gap = 0;
    begin
      int granted_before;
      granted_before = src_grants[SrcPtw];
      set_rates(100, 0, 0, 0, 0);
      run_traffic(1000);
      $display("tb_csr: walker alone, %0d requests in 1000 cycles",
               src_grants[SrcPtw] - granted_before);
      expect_eq("walker requests in 1000 cycles at least 950",
                (src_grants[SrcPtw] - granted_before) >= 950, 1'b1);
      drain();
    end
    traffic_on = 1'b0;

    repeat (10) @(negedge clk);
    for (int s = 0; s < Sources; s++) begin
      $display("tb_csr: source %0d granted %0d times, at most %0d outstanding", s, src_grants[s],
               src_max_out[s]);
    end
    $display("tb_csr: %0d stray read beats and %0d stray write responses dropped", strays_read,
             strays_write);
    expect_eq("stray responses under traffic", strays_read > 40 && strays_write > 40, 1'b1);
    $display("tb_csr: %0d bursts without rlast and %0d with an early rlast", last_missing,
             last_early);
    expect_eq("misplaced rlast under traffic", last_missing > 20 && last_early > 20, 1'b1);
    $display("tb_csr: %0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    $finish;
  end

  initial begin
    #5ms;
    $fatal(1, "tb_csr: timeout");
  end

endmodule
