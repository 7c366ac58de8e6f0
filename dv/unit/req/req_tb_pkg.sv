`include "sk_defs.vh"

package req_tb_pkg;

  localparam int RIDS = 16;
  localparam int CONTAINED_RID = 12;

  typedef struct {
    bit valid;
    bit hw_error;
    logic [`SK_MODE_W-1:0] mode;
    bit r;
    bit w;
    bit ats;
    logic [`SK_DOM_W-1:0] domain;
    logic [`SK_PT_SIZE_W-1:0] pt_size;
  } dte_t;

  typedef struct {
    logic [`SK_ST_W-1:0] status;
    logic [`SK_REASON_W-1:0] reason;
    logic [`SK_PPN_W-1:0] ppn;
    logic [`SK_SIZE_W-1:0] size;
    bit r;
    bit w;
  } map_t;

  typedef struct {
    bit abort;
    logic [`SK_PA_W-1:0] addr;
    logic [`SK_SIZE_W-1:0] size;
    bit read_ok;
    bit write_ok;
    bit rel;
    bit ev_valid;
    logic [`SK_EVT_TYPE_W-1:0] ev_type;
    logic [`SK_REASON_W-1:0] ev_reason;
  } rsp_t;

  typedef struct {
    logic [`SK_TAG_W-1:0] tag;
    logic [`SK_RID_W-1:0] rid;
    bit pasid_valid;
    logic [`SK_PASID_W-1:0] pasid;
    logic [`SK_VA_W-1:0] addr;
    logic [`SK_LEN_W-1:0] len;
    bit write;
    logic [`SK_KIND_W-1:0] kind;
  } req_t;

  dte_t dte_table[RIDS];
  int unsigned world_seed;
  bit te = 1'b1;

  // shared with the walker model: slot answered by containment
  bit contained_answer[`SK_SLOTS];

  function automatic int unsigned mix(input int unsigned value);
    int unsigned x;
    x = value;
    x = x ^ (x >> 16);
    x = x * 32'h7feb352d;
    x = x ^ (x >> 15);
    x = x * 32'h846ca68b;
    x = x ^ (x >> 16);
    return x;
  endfunction

  function automatic void build_world(input int unsigned seed);
    world_seed = seed;
    for (int rid = 0; rid < RIDS; rid++) begin
      dte_t d;
      d.valid = 1;
      d.hw_error = 0;
      d.r = 1;
      d.w = 1;
      d.ats = ($urandom % 2) == 1;
      d.pt_size = 4;
      d.domain = rid[`SK_DOM_W-1:0] >> 1;
      if (rid < 2 || rid == 14) d.mode = `SK_MODE_S2;
      else if (rid < 4 || rid == 15) d.mode = `SK_MODE_S1;
      else d.mode = `SK_MODE_NESTED;
      // odd requesters may lose a permission, their even partner keeps both
      if (rid % 2 == 1) begin
        d.r = ($urandom % 4) != 0;
        d.w = ($urandom % 3) != 0;
      end
      dte_table[rid] = d;
    end
    dte_table[8].mode = `SK_MODE_PASS;
    dte_table[8].ats = 1;
    dte_table[9].mode = `SK_MODE_BLOCKED;
    dte_table[10].valid = 0;
    dte_table[11].hw_error = 1;
    dte_table[12].domain = 6;
    dte_table[12].ats = 0;
    dte_table[13].domain = 6;
    dte_table[14].ats = 0;
    dte_table[15].ats = 1;
  endfunction

  function automatic logic [`SK_SIZE_W-1:0] page_size(input logic [`SK_VA_W-1:0] va);
    case (va[33:32])
      2'd1: return `SK_PAGE_2M;
      2'd2: return `SK_PAGE_1G;
      default: return `SK_PAGE_4K;
    endcase
  endfunction

  // page table contents, a pure function of domain, pasid and page
  function automatic map_t translate(input logic [`SK_DOM_W-1:0] domain,
                                     input logic [`SK_PASID_W-1:0] pasid,
                                     input logic [`SK_VA_W-1:0] va);
    map_t m;
    int unsigned h;
    int unsigned frame;
    logic [`SK_VA_W-1:0] page;
    m.size = page_size(va);
    page = va >> m.size;
    h = mix(world_seed ^ (int'(domain) * 7919) ^ (int'(pasid) * 104729) ^ page[31:0] ^ (page[63:32] * 31)
            ^ (int'(m.size) << 24));
    m.status = `SK_ST_OK;
    m.reason = 0;
    m.r = ((h >> 8) % 8) != 0;
    m.w = ((h >> 12) % 4) != 0;
    frame = mix(h);
    m.ppn = {8'd0, frame} << (m.size - `SK_PAGE_4K);
    // two pasids of every domain have a bad pasid-table entry
    if (pasid == 13) begin
      m.status = `SK_ST_INVALID_DTE;
      m.reason = `SK_IDE_PASID_NOT_VALID;
    end else if (pasid == 14) begin
      m.status = `SK_ST_DT_HW_ERROR;
      m.reason = `SK_HW_DECERR;
    end else if (h % 16 == 0) begin
      m.status = `SK_ST_PAGE_FAULT;
      m.reason = `SK_PF_NOT_PRESENT;
    end else if (h % 16 == 1) begin
      m.status = `SK_ST_PT_HW_ERROR;
      m.reason = `SK_HW_SLVERR;
    end
    return m;
  endfunction

  function automatic logic [`SK_PASID_W-1:0] walk_pasid(input req_t q);
    return q.pasid_valid ? q.pasid : '0;
  endfunction

  function automatic bit translating(input logic [`SK_MODE_W-1:0] mode);
    return mode == `SK_MODE_S2 || mode == `SK_MODE_S1 || mode == `SK_MODE_NESTED;
  endfunction

  function automatic rsp_t abort_rsp(input bit ev, input logic [`SK_EVT_TYPE_W-1:0] t,
                                     input logic [`SK_REASON_W-1:0] reason);
    rsp_t r;
    r.abort = 1;
    r.addr = 0;
    r.size = `SK_PAGE_4K;
    r.read_ok = 0;
    r.write_ok = 0;
    r.rel = 0;
    r.ev_valid = ev;
    r.ev_type = t;
    r.ev_reason = reason;
    return r;
  endfunction

  // answer for a translation with the request's own access check
  function automatic rsp_t answer(input req_t q, input dte_t d, input map_t m);
    rsp_t r;
    bit ats;
    bit pr;
    bit pw;
    logic [`SK_PA_W-1:0] mask;
    ats = q.kind == `SK_KIND_ATS;
    if (m.status == `SK_ST_PAGE_FAULT) begin
      r = abort_rsp(1, `SK_EVT_IO_PAGE_FAULT, m.reason);
      r.abort = !ats;
      return r;
    end
    if (m.status == `SK_ST_PT_HW_ERROR) return abort_rsp(1, `SK_EVT_PAGE_TABLE_HW_ERROR, m.reason);
    if (m.status == `SK_ST_INVALID_DTE) return abort_rsp(1, `SK_EVT_INVALID_DEVICE_ENTRY, m.reason);
    if (m.status == `SK_ST_DT_HW_ERROR) return abort_rsp(1, `SK_EVT_DEV_TABLE_HW_ERROR, m.reason);
    pr = m.r && d.r;
    pw = m.w && d.w;
    mask = (52'd1 << m.size) - 1;
    r = abort_rsp(0, 0, 0);
    if (ats) begin
      r.abort = 0;
      r.read_ok = pr;
      r.write_ok = pw;
      if (pr || pw) begin
        r.addr = {m.ppn, 12'd0} & ~mask;
        r.size = m.size;
      end
      return r;
    end
    if (q.write ? !pw : !pr) return abort_rsp(1, `SK_EVT_IO_PAGE_FAULT, `SK_PF_ACCESS);
    r.abort = 0;
    r.read_ok = pr;
    r.write_ok = pw;
    r.addr = ({m.ppn, 12'd0} & ~mask) | (q.addr[`SK_PA_W-1:0] & mask);
    r.rel = 1;
    return r;
  endfunction

  // expected response, written from the request rules
  function automatic rsp_t expect_rsp(input req_t q);
    dte_t d;
    map_t m;
    logic [`SK_LEN_W:0] end_offset;
    if (!te) return abort_rsp(0, 0, 0);
    d = dte_table[q.rid];
    if (!d.valid) return abort_rsp(1, `SK_EVT_INVALID_DEVICE_ENTRY, `SK_IDE_NOT_VALID);
    if (d.hw_error) return abort_rsp(1, `SK_EVT_DEV_TABLE_HW_ERROR, `SK_HW_SLVERR);
    end_offset = {2'b0, q.addr[11:0]} + {1'b0, q.len};
    if (q.kind == `SK_KIND_RSVD) return abort_rsp(1, `SK_EVT_INVALID_DEVICE_REQUEST, `SK_IDR_KIND);
    if (q.kind == `SK_KIND_TRANSLATED && !d.ats)
      return abort_rsp(1, `SK_EVT_INVALID_DEVICE_REQUEST, `SK_IDR_TRANSLATED_NO_ATS);
    if (q.kind == `SK_KIND_ATS && !d.ats)
      return abort_rsp(1, `SK_EVT_INVALID_DEVICE_REQUEST, `SK_IDR_ATS_NO_ATS);
    if (q.len == 0 || end_offset > 4096)
      return abort_rsp(1, `SK_EVT_INVALID_DEVICE_REQUEST, `SK_IDR_LENGTH);
    if (q.pasid_valid && !(d.mode == `SK_MODE_S1 || d.mode == `SK_MODE_NESTED))
      return abort_rsp(1, `SK_EVT_INVALID_DEVICE_REQUEST, `SK_IDR_PASID_NO_S1);
    if (q.pasid_valid && (q.pasid >> d.pt_size) != 0)
      return abort_rsp(1, `SK_EVT_INVALID_DEVICE_REQUEST, `SK_IDR_PASID_RANGE);
    if (d.mode == `SK_MODE_BLOCKED) begin
      m.status = `SK_ST_PAGE_FAULT;
      m.reason = `SK_PF_BLOCKED;
      return answer(q, d, m);
    end
    if (q.kind == `SK_KIND_TRANSLATED || d.mode == `SK_MODE_PASS) begin
      m.status = `SK_ST_OK;
      m.reason = 0;
      m.ppn = q.addr[`SK_PA_W-1:12];
      m.size = `SK_PAGE_4K;
      m.r = 1;
      m.w = 1;
      if (q.kind != `SK_KIND_TRANSLATED && q.addr[63:52] != 0) begin
        m.status = `SK_ST_PAGE_FAULT;
        m.reason = `SK_PF_HIGH_BITS;
      end
      return answer(q, d, m);
    end
    m = translate(d.domain, walk_pasid(q), q.addr);
    return answer(q, d, m);
  endfunction

  function automatic rsp_t contained_rsp(input req_t q);
    map_t m;
    m.status = `SK_ST_PAGE_FAULT;
    m.reason = `SK_PF_CONTAINED;
    return answer(q, dte_table[q.rid], m);
  endfunction

endpackage
