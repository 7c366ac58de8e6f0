`timescale 1ns / 1ps
`include "sk_defs.vh"

module sk_tb_rc (
    input logic clk,
    input logic rst_n,

    output logic                   s_req_valid,
    input  logic                   s_req_ready,
    output logic [  `SK_TAG_W-1:0] s_req_tag,
    output logic [  `SK_RID_W-1:0] s_req_rid,
    output logic                   s_req_pasid_valid,
    output logic [`SK_PASID_W-1:0] s_req_pasid,
    output logic [   `SK_VA_W-1:0] s_req_addr,
    output logic [  `SK_LEN_W-1:0] s_req_len,
    output logic                   s_req_write,
    output logic [ `SK_KIND_W-1:0] s_req_kind,

    input  logic                  m_rsp_valid,
    output logic                  m_rsp_ready,
    input  logic [ `SK_TAG_W-1:0] m_rsp_tag,
    input  logic                  m_rsp_status,
    input  logic [  `SK_PA_W-1:0] m_rsp_addr,
    input  logic [`SK_SIZE_W-1:0] m_rsp_size,
    input  logic                  m_rsp_read_ok,
    input  logic                  m_rsp_write_ok,

    output logic                 s_rel_valid,
    input  logic                 s_rel_ready,
    output logic [`SK_TAG_W-1:0] s_rel_tag,

    input  logic                   m_atsi_valid,
    output logic                   m_atsi_ready,
    input  logic [  `SK_RID_W-1:0] m_atsi_rid,
    input  logic                   m_atsi_pasid_valid,
    input  logic [`SK_PASID_W-1:0] m_atsi_pasid,
    input  logic [   `SK_VA_W-1:0] m_atsi_addr,
    input  logic [ `SK_SIZE_W-1:0] m_atsi_size,
    input  logic [ `SK_ITAG_W-1:0] m_atsi_itag,

    output logic                  s_atsc_valid,
    input  logic                  s_atsc_ready,
    output logic [ `SK_RID_W-1:0] s_atsc_rid,
    output logic [`SK_ITAG_W-1:0] s_atsc_itag
);
  import sk_tb_pkg::*;
  import sk_ref_pkg::*;

  localparam int TAGS = 1 << `SK_TAG_W;

  typedef struct {
    bit [15:0] rid;
    bit pasid_valid;
    bit [19:0] pasid;
    bit [63:0] va;
    int len;
    bit write;
    int kind;
    pred_t pred;
    bit [47:0] table_lines[$];
    bit [47:0] context_lines[$];
    longint issue_cycle;
    longint first_valid;
    int log_index;
  } request_t;

  typedef struct {
    int tag;
    longint due;
  } release_t;

  typedef struct {
    bit [15:0] rid;
    bit pasid_valid;
    bit [19:0] pasid;
    bit [63:0] addr;
    int size;
    int itag;
    longint cycle;
  } atsi_t;

  typedef struct {
    bit [15:0] rid;
    int itag;
    longint due;
  } atsc_t;

  request_t pending[$];
  request_t slot[TAGS];
  bit busy[TAGS];
  bit responded[TAGS];
  int streams[bit [16:0]][$];
  release_t releases[$];
  int expected_table[bit [47:0]];
  int expected_context[bit [47:0]];

  atsi_t atsi_log[$];
  atsc_t completions[$];

  event_t expected_events[$];

  // figures for the tests
  int outstanding;
  int issued;
  int responses;
  int aborts;
  int walk_checks;
  int last_latency;
  longint last_response_cycle;
  bit serial_checks;
  bit check_enable = 1'b1;
  bit expect_timeouts;
  bit debug;

  initial debug = $test$plusargs("debug");
  longint latency_sum;
  int latency_count;
  pred_t last_pred;
  int outcomes[bit [11:0]];

  // drops queued requests but keeps the one on the port
  function automatic void keep_presented();
    while (pending.size() > (s_req_valid ? 1 : 0)) void'(pending.pop_back());
  endfunction

  function automatic string kind_text(int kind);
    case (kind)
      0: return "untranslated";
      1: return "translated";
      2: return "ats";
      default: return "reserved";
    endcase
  endfunction

  function automatic bit posted(int kind, bit write);
    return write && kind != `SK_KIND_ATS;
  endfunction

  task automatic send(bit [15:0] rid, bit pasid_valid, bit [19:0] pasid, bit [63:0] va, int len,
                      bit write, int kind);
    request_t r;
    r.rid = rid;
    r.pasid_valid = pasid_valid;
    r.pasid = pasid;
    r.va = va;
    r.len = len;
    r.write = write;
    r.kind = kind;
    pending.push_back(r);
  endtask

  task automatic wait_idle(int limit = 200000);
    int waited;
    waited = 0;
    while ((pending.size() > 0 || outstanding > 0 || releases.size() > 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit)
      $fatal(
          1,
          "watchdog: %0d pending, %0d outstanding, %0d releases after %0d cycles",
          pending.size(),
          outstanding,
          releases.size(),
          limit
      );
  endtask

  task automatic wait_responses(int limit = 200000);
    int waited;
    waited = 0;
    while ((pending.size() > 0 || outstanding > 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit)
      $fatal(
          1,
          "watchdog: %0d pending, %0d outstanding after %0d cycles",
          pending.size(),
          outstanding,
          limit
      );
  endtask

  function automatic int free_tag();
    int start;
    start = $urandom % TAGS;
    for (int k = 0; k < TAGS; k++) if (!busy[(start+k)%TAGS]) return (start + k) % TAGS;
    return -1;
  endfunction

  function automatic void forget_lines(int tag);
    foreach (slot[tag].table_lines[i]) begin
      bit [47:0] line;
      line = slot[tag].table_lines[i];
      if (expected_table.exists(line)) begin
        expected_table[line] = expected_table[line] - 1;
        if (expected_table[line] == 0) expected_table.delete(line);
      end
    end
    foreach (slot[tag].context_lines[i]) begin
      bit [47:0] line;
      line = slot[tag].context_lines[i];
      if (expected_context.exists(line)) begin
        expected_context[line] = expected_context[line] - 1;
        if (expected_context[line] == 0) expected_context.delete(line);
      end
    end
  endfunction

  // reads of one request when it is alone in the block
  function automatic void check_walk_reads(int tag);
    int table_reads;
    int context_reads;
    table_reads   = 0;
    context_reads = 0;
    for (int i = slot[tag].log_index; i < mem_log.size(); i++) begin
      if (mem_log[i].write) continue;
      if (mem_log[i].id < 8) table_reads++;
      else if (mem_log[i].id < 12) context_reads++;
    end
    walk_checks++;
    if (table_reads > 48)
      fail($sformatf("walk of tag %0d made %0d table reads, more than 48", tag, table_reads));
    if (table_reads > slot[tag].pred.table_reads)
      fail($sformatf(
           "walk of tag %0d va %h made %0d table reads, the full walk has %0d",
           tag,
           slot[tag].va,
           table_reads,
           slot[tag].pred.table_reads
           ));
    if (context_reads > 2) fail($sformatf("tag %0d made %0d context reads", tag, context_reads));
  endfunction

  function automatic void check_response(int tag);
    request_t r;
    bit [16:0] key;
    pred_t p;
    r = slot[tag];
    p = r.pred;

    if (!busy[tag] || responded[tag]) begin
      fail($sformatf("response for tag %0d that is not outstanding", tag));
      return;
    end
    key = {r.rid, posted(r.kind, r.write)};
    if (streams[key].size() == 0 || streams[key][0] != tag)
      fail($sformatf(
           "tag %0d of rid %h answered out of stream order (expected tag %0d)",
           tag,
           r.rid,
           streams[key].size() ? streams[key][0] : -1
           ));
    else void'(streams[key].pop_front());

    if (check_enable) begin
      string what;
      bit size_ok;
      what = $sformatf(
          "tag %0d rid %h pasid %0d/%h va %h len %0d write %0d %s",
          tag,
          r.rid,
          r.pasid_valid,
          r.pasid,
          r.va,
          r.len,
          r.write,
          kind_text(
              r.kind
          )
      );
      size_ok = (m_rsp_size == p.size && m_rsp_addr == p.addr) ||
          (p.size != p.size_alt && m_rsp_size == p.size_alt && m_rsp_addr == p.addr_alt);
      if (m_rsp_status != p.abort)
        fail($sformatf(
             "%s: status %0d, expected %0d (event %0d reason %02h)",
             what,
             m_rsp_status,
             p.abort,
             p.event_type,
             p.reason
             ));
      else if (!size_ok || m_rsp_read_ok != p.read_ok || m_rsp_write_ok != p.write_ok)
        fail($sformatf(
             "%s: address %h size %0d r %0d w %0d, expected %h size %0d r %0d w %0d",
             what,
             m_rsp_addr,
             m_rsp_size,
             m_rsp_read_ok,
             m_rsp_write_ok,
             p.addr,
             p.size,
             p.read_ok,
             p.write_ok
             ));
    end

    outcomes[{p.event_type, p.reason}]++;
    if (p.event_valid) begin
      event_t e;
      e.kind = p.event_type;
      e.reason = p.reason;
      e.rid = r.rid;
      e.pasid = r.pasid_valid ? r.pasid : 20'h0;
      e.pasid_valid = r.pasid_valid;
      e.write = r.write;
      e.count = 1;
      e.addr = r.va;
      expected_events.push_back(e);
    end

    if (serial_checks) check_walk_reads(tag);
    forget_lines(tag);
    last_latency = int'(r.first_valid - r.issue_cycle);
    last_pred = p;
    latency_sum += last_latency;
    latency_count++;
    last_response_cycle = cycle;
    responded[tag] = 1'b1;
    responses++;
    outstanding--;
    if (m_rsp_status) aborts++;
    if (!m_rsp_status && r.kind != `SK_KIND_ATS)
      releases.push_back('{tag, cycle + urange(1, release_delay_max)});
    else busy[tag] = 1'b0;
  endfunction

  function automatic void check_table_read(mem_access_t a);
    bit [47:0] line;
    line = a.addr[51:4];
    if (a.id < 8) begin
      if (!expected_table.exists(line)) begin
        fail($sformatf("walker %0d read %h, which no outstanding request's walk reads", a.id, a.addr
             ));
        if (debug)
          foreach (busy[tag])
          if (busy[tag] && !responded[tag])
            $display(
                "  outstanding tag %0d rid %h va %h lines %p",
                tag,
                slot[tag].rid,
                slot[tag].va,
                slot[tag].table_lines
            );
      end
    end else if (a.id < 12) begin
      if (!expected_context.exists(line))
        fail($sformatf("context read %h, which no outstanding request needs", a.addr));
    end
  endfunction

  int log_seen;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (busy[i]) begin
        busy[i] = 1'b0;
        responded[i] = 1'b0;
      end
      streams.delete();
      releases.delete();
      expected_table.delete();
      expected_context.delete();
      outstanding = 0;
      m_rsp_ready  <= 1'b0;
      s_rel_valid  <= 1'b0;
      m_atsi_ready <= 1'b0;
      s_atsc_valid <= 1'b0;
      completions.delete();
      log_seen = mem_log.size();
    end else begin
      // new memory reads against the outstanding walks
      while (log_seen < mem_log.size()) begin
        if (!mem_log[log_seen].write && check_enable) check_table_read(mem_log[log_seen]);
        log_seen++;
      end

      // response port
      if (m_rsp_valid && slot[m_rsp_tag].first_valid < 0) slot[m_rsp_tag].first_valid = cycle;
      if (m_rsp_valid && m_rsp_ready) check_response(m_rsp_tag);
      m_rsp_ready <= !chance(rsp_stall_percent);

      // releases
      if (s_rel_valid && s_rel_ready) begin
        busy[s_rel_tag] = 1'b0;
        s_rel_valid <= 1'b0;
      end
      if (!s_rel_valid || s_rel_ready) begin
        for (int i = 0; i < releases.size(); i++) begin
          if (releases[i].due <= cycle) begin
            s_rel_valid <= 1'b1;
            s_rel_tag   <= releases[i].tag;
            releases.delete(i);
            break;
          end
        end
      end

      // ats invalidations, answered late or never
      if (m_atsi_valid && m_atsi_ready) begin
        atsi_log.push_back('{m_atsi_rid, m_atsi_pasid_valid, m_atsi_pasid, m_atsi_addr,
                           int'(m_atsi_size), int'(m_atsi_itag), cycle});
        if (!chance(atsc_never_percent)) begin
          completions.push_back('{m_atsi_rid, int'(m_atsi_itag),
                                cycle + urange(atsc_delay_min, atsc_delay_max)});
        end else if (expect_timeouts) begin
          event_t e;
          e = '{default: 0};
          e.kind = `SK_EVT_IOTLB_INV_TIMEOUT;
          e.rid = m_atsi_rid;
          e.pasid = m_atsi_pasid;
          e.pasid_valid = m_atsi_pasid_valid;
          e.count = 1;
          e.addr = m_atsi_addr;
          expected_events.push_back(e);
        end
      end
      m_atsi_ready <= !chance(atsi_stall_percent);
      if (s_atsc_valid && s_atsc_ready) s_atsc_valid <= 1'b0;
      if (!s_atsc_valid || s_atsc_ready) begin
        for (int i = 0; i < completions.size(); i++) begin
          if (completions[i].due <= cycle) begin
            s_atsc_valid <= 1'b1;
            s_atsc_rid   <= completions[i].rid;
            s_atsc_itag  <= completions[i].itag;
            completions.delete(i);
            break;
          end
        end
      end
    end
  end

  // request port, kept up through reset because the root complex is not reset
  always @(posedge clk) begin
    if (s_req_valid && s_req_ready && rst_n) begin
      request_t r;
      bit [16:0] key;
      int tag;
      tag = s_req_tag;
      r = pending.pop_front();
      r.pred = predict(r.rid, r.pasid_valid, r.pasid, r.va, r.len, r.write, r.kind);
      r.table_lines = table_lines;
      r.context_lines = context_lines;
      foreach (table_lines[i]) expected_table[table_lines[i]]++;
      foreach (context_lines[i]) expected_context[context_lines[i]]++;
      r.issue_cycle = cycle;
      r.first_valid = -1;
      r.log_index = mem_log.size();
      slot[tag] = r;
      busy[tag] = 1'b1;
      responded[tag] = 1'b0;
      key = {r.rid, posted(r.kind, r.write)};
      streams[key].push_back(tag);
      outstanding++;
      issued++;
      s_req_valid <= 1'b0;
    end
    if (!s_req_valid || (s_req_ready && rst_n)) begin
      int tag;
      tag = free_tag();
      if (pending.size() > 0 && tag >= 0 && !chance(req_gap_percent)) begin
        request_t r;
        r = pending[0];
        busy[tag] = 1'b1;
        s_req_valid <= 1'b1;
        s_req_tag <= tag;
        s_req_rid <= r.rid;
        s_req_pasid_valid <= r.pasid_valid;
        s_req_pasid <= r.pasid;
        s_req_addr <= r.va;
        s_req_len <= r.len;
        s_req_write <= r.write;
        s_req_kind <= r.kind;
      end else begin
        s_req_valid <= 1'b0;
      end
    end
  end

  initial begin
    s_req_valid = 1'b0;
    s_req_tag = '0;
    s_req_rid = '0;
    s_req_pasid_valid = 1'b0;
    s_req_pasid = '0;
    s_req_addr = '0;
    s_req_len = '0;
    s_req_write = 1'b0;
    s_req_kind = '0;
    s_rel_valid = 1'b0;
    s_rel_tag = '0;
    s_atsc_valid = 1'b0;
    s_atsc_rid = '0;
    s_atsc_itag = '0;
    m_rsp_ready = 1'b0;
    m_atsi_ready = 1'b0;
  end

endmodule
