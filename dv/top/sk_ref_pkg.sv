`timescale 1ns / 1ps
`include "sk_defs.vh"

package sk_ref_pkg;

  // memory image, one 16-byte line per key (address bits 51:4)
  bit [127:0] mem[bit [47:0]];
  bit error_line[bit [47:0]];

  // programmed state the model needs
  bit translate_enable;
  bit [51:0] dt_base;
  int unsigned dt_size;

  // lines read by the last prediction, for the walk read checks
  bit [47:0] table_lines[$];
  bit [47:0] context_lines[$];
  bit [51:0] walk_entries[$];

  typedef struct {
    bit hw_error;
    bit fault;
    bit [7:0] reason;
    bit [51:0] pa;
    int size;
    bit r;
    bit w;
  } walk_t;

  typedef struct {
    bit abort;
    bit [51:0] addr;
    int size;
    int size_alt;
    bit [51:0] addr_alt;
    bit read_ok;
    bit write_ok;
    bit event_valid;
    bit [3:0] event_type;
    bit [7:0] reason;
    int table_reads;
    int context_reads;
  } pred_t;

  typedef struct {
    bit [3:0] kind;
    bit [7:0] reason;
    bit [15:0] rid;
    bit [19:0] pasid;
    bit pasid_valid;
    bit write;
    bit [7:0] count;
    bit [63:0] addr;
  } event_t;

  typedef struct {
    bit valid;
    int mode;
    bit r;
    bit w;
    bit ats;
    bit [15:0] domain;
    int s2_depth;
    int pt_size;
    bit [51:0] s2_root;
    bit [51:0] pt_ptr;
    bit reserved;
  } dte_t;

  // memory access

  function automatic bit [127:0] read_line(bit [51:0] address);
    if (mem.exists(address[51:4])) return mem[address[51:4]];
    return '0;
  endfunction

  function automatic bit [63:0] read64(bit [51:0] address);
    bit [127:0] line;
    line = read_line(address);
    return address[3] ? line[127:64] : line[63:0];
  endfunction

  function automatic bit [31:0] read32(bit [51:0] address);
    bit [127:0] line;
    line = read_line(address);
    return line[address[3:2]*32+:32];
  endfunction

  function automatic void write64(bit [51:0] address, bit [63:0] data);
    bit [127:0] line;
    line = read_line(address);
    if (address[3]) line[127:64] = data;
    else line[63:0] = data;
    mem[address[51:4]] = line;
  endfunction

  function automatic void write32(bit [51:0] address, bit [31:0] data);
    bit [127:0] line;
    line = read_line(address);
    line[address[3:2]*32+:32] = data;
    mem[address[51:4]] = line;
  endfunction

  function automatic bit line_error(bit [51:0] address);
    return error_line.exists(address[51:4]);
  endfunction

  // error lines listed here answer DECERR rather than SLVERR
  bit decerr_line[bit [47:0]];

  function automatic bit [1:0] line_resp(bit [51:0] address);
    if (!line_error(address)) return `SK_AXI_RESP_OKAY;
    return decerr_line.exists(address[51:4]) ? `SK_AXI_RESP_DECERR : `SK_AXI_RESP_SLVERR;
  endfunction

  // a read with an error on any beat takes the code of its first beat in error
  function automatic bit [7:0] read_error_reason(bit [51:0] address, int beats);
    for (int beat = 0; beat < beats; beat++)
      if (line_error(address + 52'(beat * 16)))
        return (line_resp(address + 52'(beat * 16)) == `SK_AXI_RESP_DECERR) ? `SK_HW_DECERR :
            `SK_HW_SLVERR;
    return 8'h00;
  endfunction

  // entry encodings

  function automatic bit [63:0] make_pte(bit p, bit r, bit w, int next_level, bit [51:0] address);
    bit [63:0] e;
    e = '0;
    e[`SK_PTE_P] = p;
    e[`SK_PTE_R] = r;
    e[`SK_PTE_W_BIT] = w;
    e[`SK_PTE_NL_HI:`SK_PTE_NL_LO] = next_level[2:0];
    e[`SK_PTE_ADDR_HI:`SK_PTE_ADDR_LO] = address[51:12];
    return e;
  endfunction

  function automatic bit [255:0] make_dte(dte_t d);
    bit [255:0] e;
    e = '0;
    e[`SK_DTE_V] = d.valid;
    e[`SK_DTE_MODE_HI:`SK_DTE_MODE_LO] = d.mode[2:0];
    e[`SK_DTE_R] = d.r;
    e[`SK_DTE_W_BIT] = d.w;
    e[`SK_DTE_ATS] = d.ats;
    e[`SK_DTE_DOM_HI:`SK_DTE_DOM_LO] = d.domain;
    e[`SK_DTE_S2_DEPTH_HI:`SK_DTE_S2_DEPTH_LO] = d.s2_depth[2:0];
    e[`SK_DTE_PT_SIZE_HI:`SK_DTE_PT_SIZE_LO] = d.pt_size[4:0];
    e[`SK_DTE_S2_ROOT_HI:`SK_DTE_S2_ROOT_LO] = d.s2_root[51:12];
    e[`SK_DTE_PT_PTR_HI:`SK_DTE_PT_PTR_LO] = d.pt_ptr[51:12];
    if (d.reserved) e[200] = 1'b1;
    return e;
  endfunction

  function automatic dte_t decode_dte(bit [255:0] e);
    dte_t d;
    d.valid = e[`SK_DTE_V];
    d.mode = e[`SK_DTE_MODE_HI:`SK_DTE_MODE_LO];
    d.r = e[`SK_DTE_R];
    d.w = e[`SK_DTE_W_BIT];
    d.ats = e[`SK_DTE_ATS];
    d.domain = e[`SK_DTE_DOM_HI:`SK_DTE_DOM_LO];
    d.s2_depth = e[`SK_DTE_S2_DEPTH_HI:`SK_DTE_S2_DEPTH_LO];
    d.pt_size = e[`SK_DTE_PT_SIZE_HI:`SK_DTE_PT_SIZE_LO];
    d.s2_root = {e[`SK_DTE_S2_ROOT_HI:`SK_DTE_S2_ROOT_LO], 12'h000};
    d.pt_ptr = {e[`SK_DTE_PT_PTR_HI:`SK_DTE_PT_PTR_LO], 12'h000};
    d.reserved = |(e & `SK_DTE_RSVD_MASK);
    return d;
  endfunction

  function automatic bit [127:0] make_pasid_entry(bit valid, int depth, bit [51:0] root);
    bit [127:0] e;
    e = '0;
    e[`SK_PASID_V] = valid;
    e[`SK_PASID_DEPTH_HI:`SK_PASID_DEPTH_LO] = depth[2:0];
    e[`SK_PASID_ROOT_HI:`SK_PASID_ROOT_LO] = root[51:12];
    return e;
  endfunction

  function automatic void write_dte(bit [15:0] rid, dte_t d);
    bit [255:0] e;
    bit [51:0] address;
    e = make_dte(d);
    address = dt_base + {rid, 5'b0};
    mem[address[51:4]] = e[127:0];
    mem[address[51:4]+1] = e[255:128];
  endfunction

  // table walk

  function automatic int level_shift(int level);
    return 12 + 9 * (level - 1);
  endfunction

  function automatic int va_index(bit [63:0] va, int level);
    bit [63:0] shifted;
    shifted = va >> level_shift(level);
    return (level == 6) ? int'(shifted[6:0]) : int'(shifted[8:0]);
  endfunction

  function automatic walk_t walk_fault(bit [7:0] reason, bit stage2);
    walk_t t;
    t = '{default: 0};
    t.fault = 1'b1;
    t.reason = stage2 ? (reason | `SK_PF_STAGE2) : reason;
    return t;
  endfunction

  // Walks one stage from root. With nested set, every table pointer of this
  // stage (root included) goes through the stage-2 tables first.
  function automatic walk_t walk_stage(bit stage2, bit nested, bit [51:0] root, int depth,
                                       bit [63:0] va, bit [51:0] s2_root, int s2_depth);
    walk_t t;
    int level;
    bit [51:0] table_base;
    t = '{default: 0};
    t.r = 1'b1;
    t.w = 1'b1;

    if (depth < 6 && (va >> level_shift(depth + 1)) != 0)
      return walk_fault(`SK_PF_HIGH_BITS, stage2);

    level = depth;
    table_base = root;
    forever begin
      bit [51:0] table_spa;
      bit [51:0] entry_address;
      bit [63:0] e;
      int next_level;

      table_spa = table_base;
      if (nested) begin
        walk_t g;
        g = walk_stage(1'b1, 1'b0, s2_root, s2_depth, {12'h000, table_base}, 52'h0, 0);
        if (g.fault || g.hw_error) return g;
        if (!g.r) return walk_fault(`SK_PF_TABLE_NOT_READABLE, 1'b1);
        table_spa = {g.pa[51:12], 12'h000};
      end

      entry_address = table_spa + 52'(va_index(va, level) * 8);
      table_lines.push_back(entry_address[51:4]);
      walk_entries.push_back(entry_address);
      if (line_error(entry_address)) begin
        t.hw_error = 1'b1;
        t.reason = read_error_reason(entry_address, 1);
        return t;
      end
      e = read64(entry_address);

      if (!e[`SK_PTE_P]) return walk_fault(`SK_PF_NOT_PRESENT, stage2);
      if (|(e & `SK_PTE_RSVD_MASK)) return walk_fault(`SK_PF_RESERVED, stage2);
      next_level = e[`SK_PTE_NL_HI:`SK_PTE_NL_LO];
      if (next_level == 7 || (next_level != 0 && next_level >= level))
        return walk_fault(`SK_PF_NEXT_LEVEL, stage2);
      t.r &= e[`SK_PTE_R];
      t.w &= e[`SK_PTE_W_BIT];

      if (next_level == 0) begin
        bit [51:0] mask;
        if (level > 4) return walk_fault(`SK_PF_LEAF_LEVEL, stage2);
        t.size = level_shift(level);
        mask = (52'h1 << t.size) - 1;
        if ((e[51:0] & mask & ~52'hfff) != 0) return walk_fault(`SK_PF_RESERVED, stage2);
        t.pa = ({e[`SK_PTE_ADDR_HI:`SK_PTE_ADDR_LO], 12'h000} & ~mask) | (va[51:0] & mask);
        return t;
      end

      for (int skipped = level - 1; skipped > next_level; skipped--)
        if (va_index(va, skipped) != 0) return walk_fault(`SK_PF_SKIPPED_BITS, stage2);

      level = next_level;
      table_base = {e[`SK_PTE_ADDR_HI:`SK_PTE_ADDR_LO], 12'h000};
    end
  endfunction

  function automatic walk_t walk_nested(bit [51:0] s1_root, int s1_depth, bit [63:0] va,
                                        bit [51:0] s2_root, int s2_depth);
    walk_t s1;
    walk_t s2;
    s1 = walk_stage(1'b0, 1'b1, s1_root, s1_depth, va, s2_root, s2_depth);
    if (s1.fault || s1.hw_error) return s1;
    s2 = walk_stage(1'b1, 1'b0, s2_root, s2_depth, {12'h000, s1.pa}, 52'h0, 0);
    if (s2.fault || s2.hw_error) return s2;
    s2.r &= s1.r;
    s2.w &= s1.w;
    if (s1.size < s2.size) s2.size = s1.size;
    return s2;
  endfunction

  // request checks, in priority order
  function automatic bit [7:0] request_check(dte_t d, bit pasid_valid, bit [19:0] pasid,
                                             bit [63:0] va, int len, int kind);
    if (kind == `SK_KIND_RSVD) return `SK_IDR_KIND;
    if (kind == `SK_KIND_TRANSLATED && !d.ats) return `SK_IDR_TRANSLATED_NO_ATS;
    if (kind == `SK_KIND_ATS && !d.ats) return `SK_IDR_ATS_NO_ATS;
    if (len == 0 || len > 4096 || int'(va[11:0]) + len > 4096) return `SK_IDR_LENGTH;
    if (pasid_valid && d.mode != `SK_MODE_S1 && d.mode != `SK_MODE_NESTED)
      return `SK_IDR_PASID_NO_S1;
    if (pasid_valid && d.pt_size < 20 && pasid >= (20'h1 << d.pt_size)) return `SK_IDR_PASID_RANGE;
    return 8'h00;
  endfunction

  function automatic pred_t pred_abort(bit [3:0] kind, bit [7:0] reason);
    pred_t p;
    p = '{default: 0};
    p.abort = 1'b1;
    p.size = 12;
    p.size_alt = 12;
    p.event_valid = (kind != 0);
    p.event_type = kind;
    p.reason = reason;
    p.table_reads = table_lines.size();
    p.context_reads = context_lines.size();
    return p;
  endfunction

  // status 0, address 0, size 12, no permission
  function automatic pred_t pred_no_access(bit [7:0] fault_reason);
    pred_t p;
    p = pred_abort(fault_reason != 0 ? `SK_EVT_IO_PAGE_FAULT : 4'd0, fault_reason);
    p.abort = 1'b0;
    return p;
  endfunction

  function automatic bit depth_ok(int depth);
    return depth >= 1 && depth <= 6;
  endfunction

  function automatic bit dte_illegal(dte_t d);
    if (d.reserved || d.mode > `SK_MODE_NESTED) return 1'b1;
    if ((d.mode == `SK_MODE_S2 || d.mode == `SK_MODE_NESTED) && !depth_ok(d.s2_depth)) return 1'b1;
    if ((d.mode == `SK_MODE_S1 || d.mode == `SK_MODE_NESTED) && d.pt_size > 20) return 1'b1;
    return 1'b0;
  endfunction

  // expected response and event of one request, steps in the order of checks
  function automatic pred_t predict(bit [15:0] rid, bit pasid_valid, bit [19:0] pasid,
                                    bit [63:0] va, int len, bit write, int kind);
    pred_t p;
    dte_t d;
    bit [51:0] dte_address;
    bit [7:0] check;
    walk_t t;
    bit ats;

    table_lines.delete();
    context_lines.delete();
    walk_entries.delete();
    ats = (kind == `SK_KIND_ATS);

    if (!translate_enable) return pred_abort(4'd0, 8'h00);
    if (rid >= dt_size) return pred_abort(`SK_EVT_INVALID_DEVICE_ENTRY, `SK_IDE_RID_RANGE);

    dte_address = dt_base + {rid, 5'b0};
    context_lines.push_back(dte_address[51:4]);
    if (line_error(dte_address) || line_error(dte_address + 16))
      return pred_abort(`SK_EVT_DEV_TABLE_HW_ERROR, read_error_reason(dte_address, 2));
    d = decode_dte({read_line(dte_address + 16), read_line(dte_address)});
    if (!d.valid) return pred_abort(`SK_EVT_INVALID_DEVICE_ENTRY, `SK_IDE_NOT_VALID);
    if (dte_illegal(d)) return pred_abort(`SK_EVT_INVALID_DEVICE_ENTRY, `SK_IDE_RESERVED);

    check = request_check(d, pasid_valid, pasid, va, len, kind);
    if (check != 0) return pred_abort(`SK_EVT_INVALID_DEVICE_REQUEST, check);

    if (d.mode == `SK_MODE_BLOCKED)
      return ats ? pred_no_access(`SK_PF_BLOCKED) : pred_abort(`SK_EVT_IO_PAGE_FAULT, `SK_PF_BLOCKED);

    // translated requests use the device permissions alone
    if (kind == `SK_KIND_TRANSLATED) begin
      if (!(write ? d.w : d.r)) return pred_abort(`SK_EVT_IO_PAGE_FAULT, `SK_PF_ACCESS);
      p = pred_abort(4'd0, 8'h00);
      p.abort = 1'b0;
      p.addr = va[51:0];
      p.read_ok = d.r;
      p.write_ok = d.w;
      return p;
    end

    t = '{default: 0};
    if (d.mode == `SK_MODE_PASS) begin
      if (va[63:52] != 0) t = walk_fault(`SK_PF_HIGH_BITS, 1'b0);
      t.pa = va[51:0];
      t.size = 12;
      t.r = 1'b1;
      t.w = 1'b1;
    end else if (d.mode == `SK_MODE_S2) begin
      t = walk_stage(1'b1, 1'b0, d.s2_root, d.s2_depth, va, 52'h0, 0);
    end else begin
      bit [51:0] pasid_address;
      bit [127:0] pe;
      int s1_depth;
      pasid_address = d.pt_ptr + {(pasid_valid ? pasid : 20'h0), 4'h0};
      context_lines.push_back(pasid_address[51:4]);
      if (line_error(pasid_address))
        return pred_abort(`SK_EVT_DEV_TABLE_HW_ERROR, read_error_reason(pasid_address, 1));
      pe = read_line(pasid_address);
      if (!pe[`SK_PASID_V])
        return pred_abort(`SK_EVT_INVALID_DEVICE_ENTRY, `SK_IDE_PASID_NOT_VALID);
      s1_depth = pe[`SK_PASID_DEPTH_HI:`SK_PASID_DEPTH_LO];
      if (|(pe & `SK_PASID_RSVD_MASK) || !depth_ok(s1_depth))
        return pred_abort(`SK_EVT_INVALID_DEVICE_ENTRY, `SK_IDE_PASID_RESERVED);
      if (d.mode == `SK_MODE_S1)
        t = walk_stage(1'b0, 1'b0, {pe[`SK_PASID_ROOT_HI:`SK_PASID_ROOT_LO], 12'h000}, s1_depth,
                       va, 52'h0, 0);
      else
        t = walk_nested({pe[`SK_PASID_ROOT_HI:`SK_PASID_ROOT_LO], 12'h000}, s1_depth, va,
                        d.s2_root, d.s2_depth);
    end

    if (t.hw_error) return pred_abort(`SK_EVT_PAGE_TABLE_HW_ERROR, t.reason);

    if (t.fault)
      return ats ? pred_no_access(t.reason) : pred_abort(`SK_EVT_IO_PAGE_FAULT, t.reason);

    p = pred_abort(4'd0, 8'h00);
    p.abort = 1'b0;
    p.read_ok = t.r && d.r;
    p.write_ok = t.w && d.w;

    // ats answer: page base, the no-access answer without an event when nothing is allowed
    if (ats) begin
      if (!p.read_ok && !p.write_ok) return pred_no_access(8'h00);
      p.size = t.size;
      p.size_alt = (t.size > 21) ? 21 : t.size;
      p.addr = t.pa & ~((52'h1 << t.size) - 1);
      p.addr_alt = t.pa & ~((52'h1 << p.size_alt) - 1);
      return p;
    end

    if (!(write ? p.write_ok : p.read_ok)) return pred_abort(`SK_EVT_IO_PAGE_FAULT, `SK_PF_ACCESS);
    p.addr = t.pa;
    return p;
  endfunction

  // event records

  function automatic event_t decode_event(bit [127:0] e);
    event_t v;
    v.kind = e[`SK_EVT_TYPE_HI:`SK_EVT_TYPE_LO];
    v.reason = e[`SK_EVT_REASON_HI:`SK_EVT_REASON_LO];
    v.rid = e[`SK_EVT_RID_HI:`SK_EVT_RID_LO];
    v.pasid = e[`SK_EVT_PASID_HI:`SK_EVT_PASID_LO];
    v.pasid_valid = e[`SK_EVT_PASID_V];
    v.write = e[`SK_EVT_WRITE];
    v.count = e[`SK_EVT_COUNT_HI:`SK_EVT_COUNT_LO];
    v.addr = e[`SK_EVT_ADDR_HI:`SK_EVT_ADDR_LO];
    return v;
  endfunction

  function automatic string event_text(event_t v);
    return $sformatf("type %0d reason %02h rid %04h pasid %0d/%05h write %0d count %0d addr %016h",
                     v.kind, v.reason, v.rid, v.pasid_valid, v.pasid, v.write, v.count, v.addr);
  endfunction

  // events merge on type, requester, pasid and 4 KiB page
  function automatic bit [127:0] merge_key(event_t v);
    return {v.kind, v.rid, v.pasid_valid, v.pasid, v.addr[63:12]};
  endfunction

  // Matches records, in ring order, to occurrences in the order they were
  // logged. A record takes a run of occurrences of its own key with no other
  // record's between them and keeps the fields of the first. Occurrences that
  // no record takes are counted as dropped, and a record left without its
  // occurrences is reported. A saturated record takes every further
  // occurrence of its key unless the next record has the same key.
  function automatic string merge_match(event_t occurrences[$], event_t records[$],
                                        output int dropped, output int merged);
    int r;
    int left;
    bit open;
    dropped = 0;
    merged = 0;
    r = 0;
    left = 0;
    open = 1'b0;
    foreach (occurrences[i]) begin
      bit [127:0] key;
      bit unlimited;
      key = merge_key(occurrences[i]);
      if (open) begin
        unlimited = records[r].count == 8'd255 &&
            (r + 1 >= records.size() || merge_key(records[r+1]) != merge_key(records[r]));
        if (key == merge_key(records[r]) && (left > 0 || unlimited)) begin
          if (left > 0) left--;
          continue;
        end
        // a record still open takes no other key, so that occurrence was dropped
        if (left > 0 || (unlimited && (r + 1 >= records.size() || key != merge_key(records[r+1]))))
        begin
          dropped++;
          continue;
        end
        open = 1'b0;
        r++;
      end
      // an occurrence whose fields differ from the record's cannot be its first, so it was dropped
      if (r < records.size() && key == merge_key(records[r]) &&
          occurrences[i].reason == records[r].reason && occurrences[i].write == records[r].write &&
          occurrences[i].addr == records[r].addr) begin
        if (records[r].count == 0) return $sformatf("record %0d has count 0", r);
        if (records[r].count > 1) merged++;
        left = records[r].count - 1;
        open = 1'b1;
        continue;
      end
      dropped++;
    end
    if (open && left > 0)
      return $sformatf("record %0d counts %0d more occurrences than were logged: %s", r, left,
                       event_text(records[r]));
    if (open) r++;
    if (r < records.size())
      return $sformatf("record %0d has no occurrence left to match: %s", r, event_text(records[r]));
    return "";
  endfunction

endpackage
