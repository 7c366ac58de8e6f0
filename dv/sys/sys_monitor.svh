// port monitors and the response checker

typedef struct {
  longint aw_cycle;
  int id;
  bit [51:0] addr;
  longint w_cycle;
  bit [127:0] data;
  bit [15:0] strb;
  longint b_cycle;
  bit [1:0] resp;
} axi_write_t;

typedef struct {
  longint cycle;
  longint first_valid;
  bit [15:0] rid;
  bit pasid_valid;
  bit [19:0] pasid;
  bit [63:0] addr;
  int size;
  int itag;
} atsi_seen_t;

typedef struct {
  longint cycle;
  bit [15:0] rid;
  int itag;
} atsc_seen_t;

axi_write_t axi_writes[$];
int write_data_next;
atsi_seen_t atsi_seen[$];
atsc_seen_t atsc_seen[$];
longint atsi_valid_since;
longint release_cycle[int];
longint response_cycle[int];
longint accept_cycle[int];
longint responses_by_rid[int];
int device_entry_reads;
int pasid_entry_reads;
int table_reads;
int requests_seen;
int responses_seen;
int releases_seen;

// expected events, built from the responses and from the directed cases
event_t sys_events[$];
bit containable[int];
bit was_containable[int];
bit strict_pages[bit [67:0]];
int contained_responses;
int contained_events;

pred_t override_pred[int];
bit override_valid[int];

bit reset_seen = 1'b0;
bit first_cycle;
bit output_checks = 1'b1;
bit sys_read_checks = 1'b1;
int lost_by_reset;
int accepted_tags[$];
int requests_since_reset;
bit axi_quiet_expected;

function automatic bit [67:0] page_key(bit [15:0] rid, bit [63:0] va);
  return {rid, va[63:12]};
endfunction

// outputs stay quiet in reset and in the first cycle after it
always @(posedge clk) begin
  reset_seen  <= reset_seen || !rst_n;
  first_cycle <= !rst_n;
  if (output_checks && reset_seen && (!rst_n || first_cycle) &&
      (s_req_ready || m_rsp_valid || s_rel_ready || m_atsi_valid || s_atsc_ready || arvalid ||
       awvalid || wvalid || rready || bready || pready || irq))
    fail($sformatf(
         {
           "output high %s: s_req_ready %b m_rsp_valid %b s_rel_ready %b m_atsi_valid %b ",
           "s_atsc_ready %b arvalid %b awvalid %b wvalid %b rready %b bready %b pready %b irq %b"
         },
         rst_n ? "in the first cycle after reset" :
                   (first_cycle ? "in reset" : "in the first cycle of reset"),
         s_req_ready,
         m_rsp_valid,
         s_rel_ready,
         m_atsi_valid,
         s_atsc_ready,
         arvalid,
         awvalid,
         wvalid,
         rready,
         bready,
         pready,
         irq
         ));
  if (output_checks && rst_n && !first_cycle && reset_seen && (!s_rel_ready || !s_atsc_ready ||
                                                               !pready))
    fail("s_rel_ready, s_atsc_ready or pready low outside reset");
end

// nothing after reset until software or a request asks for it
always @(posedge clk) begin
  if (!rst_n) requests_since_reset = 0;
  else begin
    if (s_req_valid && s_req_ready) requests_since_reset++;
    if (m_rsp_valid && requests_since_reset == 0)
      fail("response presented after reset before any new request");
    if (axi_quiet_expected && (arvalid || awvalid))
      fail($sformatf(
           "memory access after reset with nothing enabled: arvalid %b awvalid %b", arvalid, awvalid
           ));
  end
end

// memory port
always @(posedge clk) begin
  if (!rst_n) begin
    foreach (axi_writes[i]) if (axi_writes[i].b_cycle < 0) axi_writes[i].b_cycle = -2;
    write_data_next = axi_writes.size();
  end else begin
    if (awvalid && awready)
      axi_writes.push_back('{cycle, int'(awid), awaddr, -1, '0, '0, -1, 2'b00});
    if (wvalid && wready) begin
      if (write_data_next >= axi_writes.size()) fail("axi write data without an address");
      else begin
        axi_writes[write_data_next].w_cycle = cycle;
        axi_writes[write_data_next].data = wdata;
        axi_writes[write_data_next].strb = wstrb;
        write_data_next++;
      end
    end
    // a response sent on purpose for nothing outstanding matches no write
    if (bvalid && bready && !harness.memory.stray_write) begin
      bit found;
      found = 1'b0;
      foreach (axi_writes[i]) begin
        if (!found && axi_writes[i].id == int'(bid) && axi_writes[i].b_cycle == -1 &&
            axi_writes[i].w_cycle >= 0) begin
          axi_writes[i].b_cycle = cycle;
          axi_writes[i].resp = bresp;
          found = 1'b1;
        end
      end
      if (!found) fail($sformatf("axi write response for id %0d with no write", bid));
    end
    if (arvalid && arready) begin
      if (arid < 8) table_reads++;
      else if (arid < 12) begin
        if (arlen == 1) device_entry_reads++;
        else pasid_entry_reads++;
      end
    end
  end
end

// the ats link
always @(posedge clk) begin
  if (!rst_n || !m_atsi_valid) atsi_valid_since = -1;
  else if (atsi_valid_since < 0) atsi_valid_since = cycle;
  if (rst_n && m_atsi_valid && m_atsi_ready) begin
    atsi_seen.push_back('{cycle, atsi_valid_since, m_atsi_rid, m_atsi_pasid_valid, m_atsi_pasid,
                        m_atsi_addr, int'(m_atsi_size), int'(m_atsi_itag)});
    atsi_valid_since = -1;
  end
  if (rst_n && s_atsc_valid && s_atsc_ready)
    atsc_seen.push_back('{cycle, s_atsc_rid, int'(s_atsc_itag)});
end

// requests, responses and releases
always @(posedge clk) begin
  if (!rst_n) lost_by_reset = requests_seen - responses_seen;
  if (rst_n) begin
    if (s_req_valid && s_req_ready) begin
      int tag;
      tag = s_req_tag;
      requests_seen++;
      accepted_tags.push_back(tag);
      accept_cycle[tag]   = cycle;
      override_valid[tag] = 1'b0;
      // address bits 63:52 of a translated request are ignored
      if (s_req_kind == `SK_KIND_TRANSLATED && s_req_addr[63:52] != 0) begin
        override_pred[tag] = predict(
          s_req_rid,
          s_req_pasid_valid,
          s_req_pasid,
          {
            12'h000, s_req_addr[51:0]
          },
          s_req_len,
          s_req_write,
          s_req_kind
        );
        override_valid[tag] = 1'b1;
      end
    end
    if (m_rsp_valid && m_rsp_ready) begin
      responses_seen++;
      response_cycle[m_rsp_tag] = cycle;
      check_sys_response(m_rsp_tag);
    end
    if (s_rel_valid && s_rel_ready) begin
      releases_seen++;
      release_cycle[s_rel_tag] = cycle;
    end
  end
end

// walker and context reads against the outstanding requests
always @(posedge clk) begin
  if (rst_n && arvalid && arready && sys_read_checks) begin
    bit [47:0] line;
    line = araddr[51:4];
    if (arid < 8 && !harness.rc.expected_table.exists(line))
      fail($sformatf("walker %0d read %h, which no outstanding request's walk reads", arid, araddr
           ));
    else if (arid >= 8 && arid < 12 && !harness.rc.expected_context.exists(line))
      fail($sformatf("context read %h, which no outstanding request needs", araddr));
  end
end

function automatic bit contained_shape(int kind);
  if (kind == `SK_KIND_ATS)
    return !m_rsp_status && m_rsp_addr == 0 && m_rsp_size == 12 && !m_rsp_read_ok &&
        !m_rsp_write_ok;
  return m_rsp_status && m_rsp_addr == 0 && m_rsp_size == 12 && !m_rsp_read_ok && !m_rsp_write_ok;
endfunction

function automatic void check_sys_response(int tag);
  pred_t p;
  string what;
  bit size_ok;
  bit match;
  bit relaxed;
  event_t e;
  bit [15:0] rid;
  int kind;
  bit [63:0] va;

  rid = harness.rc.slot[tag].rid;
  kind = harness.rc.slot[tag].kind;
  va = harness.rc.slot[tag].va;
  p = harness.rc.slot[tag].pred;
  if (override_valid.exists(tag)) if (override_valid[tag]) p = override_pred[tag];
  if (!responses_by_rid.exists(rid)) responses_by_rid[rid] = 0;
  responses_by_rid[rid]++;
  what = $sformatf(
      "tag %0d rid %h pasid %0d/%h va %h len %0d write %0d kind %0d",
      tag,
      rid,
      harness.rc.slot[tag].pasid_valid,
      harness.rc.slot[tag].pasid,
      va,
      harness.rc.slot[tag].len,
      harness.rc.slot[tag].write,
      kind
  );
  size_ok = (m_rsp_size == p.size && m_rsp_addr == p.addr) ||
      (p.size != p.size_alt && m_rsp_size == p.size_alt && m_rsp_addr == p.addr_alt);
  match = (m_rsp_status == p.abort) && size_ok && m_rsp_read_ok == p.read_ok &&
      m_rsp_write_ok == p.write_ok;

  // a contained requester's misses fault without a walk
  relaxed = containable.exists(rid) && kind != `SK_KIND_TRANSLATED &&
      !strict_pages.exists(page_key(rid, va)) && p.event_type != `SK_EVT_INVALID_DEVICE_REQUEST &&
      p.event_type != `SK_EVT_INVALID_DEVICE_ENTRY && p.event_type != `SK_EVT_DEV_TABLE_HW_ERROR;

  if (containable.exists(rid)) was_containable[rid] = 1'b1;
  e = '{default: 0};
  e.rid = rid;
  e.pasid = harness.rc.slot[tag].pasid_valid ? harness.rc.slot[tag].pasid : 20'h0;
  e.pasid_valid = harness.rc.slot[tag].pasid_valid;
  e.write = harness.rc.slot[tag].write;
  e.count = 1;
  e.addr = va;

  if (!match && relaxed && contained_shape(kind)) begin
    contained_responses++;
    e.kind   = `SK_EVT_IO_PAGE_FAULT;
    e.reason = `SK_PF_CONTAINED;
    sys_events.push_back(e);
    return;
  end

  if (!match) begin
    if (m_rsp_status != p.abort)
      fail($sformatf(
           "%s: status %0d, expected %0d (event %0d reason %02h)",
           what,
           m_rsp_status,
           p.abort,
           p.event_type,
           p.reason
           ));
    else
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

  if (p.event_valid) begin
    e.kind   = p.event_type;
    e.reason = p.reason;
    sys_events.push_back(e);
  end
endfunction

// every accepted request got one response
task automatic check_counts();
  if (harness.rc.outstanding != 0)
    fail($sformatf("%0d requests still outstanding", harness.rc.outstanding));
  if (requests_seen != responses_seen + lost_by_reset)
    fail($sformatf(
         "%0d requests accepted, %0d responses, %0d lost to resets",
         requests_seen,
         responses_seen,
         lost_by_reset
         ));
endtask
