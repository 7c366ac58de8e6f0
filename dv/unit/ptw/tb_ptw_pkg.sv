`include "sk_defs.vh"

package tb_ptw_pkg;

  typedef struct packed {
    logic [2:0]  status;
    logic [7:0]  reason;
    logic [39:0] ppn;
    logic [5:0]  size;
    logic        r;
    logic        w;
  } result_t;

  typedef struct {
    bit [39:0] ppn;
    int        size;
    bit        r;
    bit        w;
    bit [2:0]  status;
    bit [7:0]  reason;
  } step_t;

  // memory image, one 64-bit entry per key (byte address / 8)
  bit [63:0] mem[longint unsigned];
  // beats that answer with SLVERR, keyed by byte address / 16
  bit slverr[longint unsigned];

  longint unsigned next_table_ppn = 64'h10_0000;
  longint unsigned next_gpa_ppn = 64'h8_0000;
  int ref_reads;

  function automatic void clear_image();
    mem.delete();
    slverr.delete();
  endfunction

  function automatic bit [8:0] index_of(bit [51:0] ia, int level);
    return 9'((ia >> (9 * (level - 1))) & 52'h1FF);
  endfunction

  function automatic bit [63:0] read_entry(bit [39:0] table_ppn, bit [8:0] index, output bit err);
    longint unsigned addr;
    addr = ({24'h0, table_ppn} << 12) + (longint'(index) << 3);
    ref_reads++;
    err = slverr.exists(addr >> 4);
    if (mem.exists(addr >> 3)) return mem[addr>>3];
    return 64'h0;
  endfunction

  function automatic void write_entry(bit [39:0] table_ppn, bit [8:0] index, bit [63:0] value);
    longint unsigned addr;
    addr = ({24'h0, table_ppn} << 12) + (longint'(index) << 3);
    mem[addr>>3] = value;
  endfunction

  function automatic bit entry_exists(bit [39:0] table_ppn, bit [8:0] index);
    longint unsigned addr;
    addr = ({24'h0, table_ppn} << 12) + (longint'(index) << 3);
    return mem.exists(addr >> 3);
  endfunction

  function automatic bit [63:0] make_entry(bit p, bit r, bit w, int next_level, bit [39:0] addr);
    bit [63:0] e;
    e = 64'h0;
    e[0] = p;
    e[1] = r;
    e[2] = w;
    e[11:9] = 3'(next_level);
    e[51:12] = addr;
    return e;
  endfunction

  function automatic step_t fault(bit [7:0] reason, bit stage2);
    step_t s;
    s.status = `SK_ST_PAGE_FAULT;
    s.reason = stage2 ? (reason | 8'h10) : reason;
    s.ppn = 0;
    s.size = 12;
    s.r = 0;
    s.w = 0;
    return s;
  endfunction

  function automatic bit high_bits_set(bit [51:0] ia, int depth);
    if (9 * depth >= 52) return 0;
    return (ia >> (9 * depth)) != 0;
  endfunction

  // one stage over tables that are read at system physical addresses
  function automatic step_t walk_plain(bit stage2, bit [39:0] root, int depth, bit [51:0] ia);
    step_t s;
    bit [39:0] table_ppn;
    int level;
    bit r, w;
    if (high_bits_set(ia, depth)) return fault(`SK_PF_HIGH_BITS, stage2);
    table_ppn = root;
    level = depth;
    r = 1;
    w = 1;
    for (int n = 0; n < 6; n++) begin
      bit err;
      bit [63:0] e;
      int nl;
      bit [39:0] addr;
      e = read_entry(table_ppn, index_of(ia, level), err);
      if (err) begin
        s = fault(`SK_HW_SLVERR, 0);
        s.status = `SK_ST_PT_HW_ERROR;
        return s;
      end
      nl   = e[11:9];
      addr = e[51:12];
      if (!e[0]) return fault(`SK_PF_NOT_PRESENT, stage2);
      if ((e & `SK_PTE_RSVD_MASK) != 0) return fault(`SK_PF_RESERVED, stage2);
      if (nl == 7 || (nl != 0 && nl >= level)) return fault(`SK_PF_NEXT_LEVEL, stage2);
      r &= e[1];
      w &= e[2];
      if (nl == 0) begin
        bit [39:0] low;
        if (level > 4) return fault(`SK_PF_LEAF_LEVEL, stage2);
        low = (40'h1 << (9 * (level - 1))) - 1;
        if ((addr & low) != 0) return fault(`SK_PF_RESERVED, stage2);
        s.status = `SK_ST_OK;
        s.reason = 0;
        s.ppn = (addr & ~low) | (ia[39:0] & low);
        s.size = 12 + 9 * (level - 1);
        s.r = r;
        s.w = w;
        return s;
      end
      for (int skipped = nl + 1; skipped < level; skipped++) begin
        if (index_of(ia, skipped) != 0) return fault(`SK_PF_SKIPPED_BITS, stage2);
      end
      table_ppn = addr;
      level = nl;
    end
    $fatal(1, "reference walk did not end");
    return s;
  endfunction

  function automatic step_t s2_table(bit [39:0] s2_root, int s2_depth, bit [39:0] gpa);
    step_t s;
    s = walk_plain(1, s2_root, s2_depth, {12'h0, gpa});
    if (s.status == `SK_ST_OK && !s.r) return fault(`SK_PF_TABLE_NOT_READABLE, 1);
    return s;
  endfunction

  // nested walk: every stage-1 table pointer and the final address through stage 2
  function automatic step_t walk_nested(bit [39:0] s2_root, int s2_depth, bit [39:0] s1_root,
                                        int s1_depth, bit [51:0] ia);
    step_t s, t;
    bit [39:0] table_spa;
    int level;
    bit r, w;
    if (high_bits_set(ia, s1_depth)) return fault(`SK_PF_HIGH_BITS, 0);
    t = s2_table(s2_root, s2_depth, s1_root);
    if (t.status != `SK_ST_OK) return t;
    table_spa = t.ppn;
    level = s1_depth;
    r = 1;
    w = 1;
    for (int n = 0; n < 6; n++) begin
      bit err;
      bit [63:0] e;
      int nl;
      bit [39:0] addr;
      e = read_entry(table_spa, index_of(ia, level), err);
      if (err) begin
        s = fault(`SK_HW_SLVERR, 0);
        s.status = `SK_ST_PT_HW_ERROR;
        return s;
      end
      nl   = e[11:9];
      addr = e[51:12];
      if (!e[0]) return fault(`SK_PF_NOT_PRESENT, 0);
      if ((e & `SK_PTE_RSVD_MASK) != 0) return fault(`SK_PF_RESERVED, 0);
      if (nl == 7 || (nl != 0 && nl >= level)) return fault(`SK_PF_NEXT_LEVEL, 0);
      r &= e[1];
      w &= e[2];
      if (nl == 0) begin
        bit [39:0] low;
        bit [39:0] gpa;
        if (level > 4) return fault(`SK_PF_LEAF_LEVEL, 0);
        low = (40'h1 << (9 * (level - 1))) - 1;
        if ((addr & low) != 0) return fault(`SK_PF_RESERVED, 0);
        gpa = (addr & ~low) | (ia[39:0] & low);
        t   = walk_plain(1, s2_root, s2_depth, {12'h0, gpa});
        if (t.status != `SK_ST_OK) return t;
        s = t;
        s.size = (t.size < 12 + 9 * (level - 1)) ? t.size : 12 + 9 * (level - 1);
        s.r = r & t.r;
        s.w = w & t.w;
        return s;
      end
      for (int skipped = nl + 1; skipped < level; skipped++) begin
        if (index_of(ia, skipped) != 0) return fault(`SK_PF_SKIPPED_BITS, 0);
      end
      t = s2_table(s2_root, s2_depth, addr);
      if (t.status != `SK_ST_OK) return t;
      table_spa = t.ppn;
      level = nl;
    end
    $fatal(1, "reference nested walk did not end");
    return s;
  endfunction

  function automatic result_t ref_walk(bit [2:0] mode, bit [51:0] vpn, bit [39:0] s2_root,
                                       int s2_depth, bit [39:0] s1_root, int s1_depth,
                                       output int reads);
    step_t   s;
    result_t res;
    ref_reads = 0;
    case (mode)
      `SK_MODE_S2: s = walk_plain(1, s2_root, s2_depth, vpn);
      `SK_MODE_S1: s = walk_plain(0, s1_root, s1_depth, vpn);
      default: s = walk_nested(s2_root, s2_depth, s1_root, s1_depth, vpn);
    endcase
    reads = ref_reads;
    res.status = s.status;
    res.reason = s.reason;
    res.ppn = s.ppn;
    res.size = 6'(s.size);
    res.r = s.r;
    res.w = s.w;
    return res;
  endfunction

  // table image builders

  function automatic bit [39:0] new_table();
    next_table_ppn += 1 + ($urandom % 3);
    return 40'(next_table_ppn);
  endfunction

  // guest pages stay inside what the stage-2 depth covers, most of the time
  int gpa_bits = 40;

  function automatic void set_guest_depth(int s2_depth);
    gpa_bits = (9 * s2_depth < 40) ? 9 * s2_depth : 40;
  endfunction

  function automatic bit [39:0] guest_mask();
    if (($urandom % 50) == 0) return 40'hFF_FFFF_FFFF;
    return (40'h1 << gpa_bits) - 1;
  endfunction

  function automatic bit [39:0] new_gpa_table();
    next_gpa_ppn += 1 + ($urandom % 3);
    return 40'(next_gpa_ppn) & guest_mask();
  endfunction

  function automatic bit [39:0] guest_page(int level);
    bit [39:0] p;
    p = {$urandom, $urandom} & guest_mask();
    if (level > 1) p &= ~((40'h1 << (9 * (level - 1))) - 1);
    return p;
  endfunction

  function automatic bit [39:0] random_page(int level);
    bit [39:0] p;
    p = {$urandom, $urandom} & 40'h0F_FFFF_FFFF;
    p |= 40'h40_0000_0000;
    if (level > 1) p &= ~((40'h1 << (9 * (level - 1))) - 1);
    return p;
  endfunction

  // one new entry for address ia at this level, table pointers from the given allocator
  function automatic bit [63:0] random_entry(int level, bit [51:0] ia, int hostile_pct,
                                             bit gpa_tables, int leaf_pct);
    int pick;
    int nl;
    bit r, w;
    r = ($urandom % 10) != 0;
    w = ($urandom % 3) != 0;
    if (($urandom % 100) < hostile_pct) begin
      pick = $urandom % 6;
      case (pick)
        0: return make_entry(0, r, w, level - 1, gpa_tables ? new_gpa_table() : new_table());
        1: begin
          bit [63:0] e;
          e = make_entry(1, r, w, level - 1, gpa_tables ? new_gpa_table() : new_table());
          if ($urandom % 2) e[3+($urandom%6)] = 1'b1;
          else e[52+($urandom%12)] = 1'b1;
          return e;
        end
        2:
        return make_entry(
            1, r, w, level + ($urandom % (8 - level)), gpa_tables ? new_gpa_table() : new_table()
        );
        3: begin
          if (level >= 5) return make_entry(1, r, w, 0, random_page(1));
          if (level >= 2) return make_entry(1, r, w, 0, random_page(level) | 40'h1);
          return make_entry(0, r, w, 0, random_page(1));
        end
        4: begin
          if (level >= 3)
            return make_entry(
                1, r, w, 1 + ($urandom % (level - 2)), gpa_tables ? new_gpa_table() : new_table()
            );
          return make_entry(1, r, w, 7, new_table());
        end
        default: return make_entry(1, r, w, 7, new_table());
      endcase
    end
    if (level <= 4 && (level == 1 || ($urandom % 100) < leaf_pct)) begin
      return make_entry(1, r, w, 0, gpa_tables ? guest_page(level) : random_page(level));
    end
    nl = level - 1;
    if (level >= 3 && ($urandom % 3) == 0) begin
      // skip down while the skipped index bits are zero
      int lowest_ok;
      lowest_ok = level - 1;
      for (int l = level - 1; l >= 2; l--) begin
        if (index_of(ia, l) == 0) lowest_ok = l - 1;
        else break;
      end
      nl = lowest_ok;
    end
    return make_entry(
        1, 1'b1, w | (($urandom % 4) != 0), nl, gpa_tables ? new_gpa_table() : new_table()
    );
  endfunction

  // builds the path of ia through one stage whose tables sit at system physical addresses
  function automatic void build_plain(bit [39:0] root, int depth, bit [51:0] ia, int hostile_pct,
                                      int leaf_pct);
    bit [39:0] table_ppn;
    int level;
    table_ppn = root;
    level = depth;
    for (int n = 0; n < 6; n++) begin
      bit [8:0] index;
      bit [63:0] e;
      bit err;
      int nl;
      index = index_of(ia, level);
      if (!entry_exists(table_ppn, index)) begin
        write_entry(table_ppn, index, random_entry(level, ia, hostile_pct, 0, leaf_pct));
      end
      e  = read_entry(table_ppn, index, err);
      nl = e[11:9];
      if (!e[0] || nl == 0 || nl >= level || (e & `SK_PTE_RSVD_MASK) != 0) return;
      table_ppn = e[51:12];
      level = nl;
    end
  endfunction

  // a stage-2 mapping for a guest page that holds a stage-1 table or the final page
  function automatic bit [39:0] map_gpa(bit [39:0] s2_root, int s2_depth, bit [39:0] gpa,
                                        int hostile_pct, output bit ok);
    step_t t;
    build_plain(s2_root, s2_depth, {12'h0, gpa}, hostile_pct, 30);
    t  = s2_table(s2_root, s2_depth, gpa);
    ok = (t.status == `SK_ST_OK);
    return t.ppn;
  endfunction

  function automatic void build_nested(bit [39:0] s2_root, int s2_depth, bit [39:0] s1_root,
                                       int s1_depth, bit [51:0] ia, int hostile_pct, int leaf_pct);
    bit [39:0] table_gpa;
    bit [39:0] table_spa;
    int level;
    bit ok;
    set_guest_depth(s2_depth);
    table_gpa = s1_root;
    level = s1_depth;
    for (int n = 0; n < 6; n++) begin
      bit [8:0] index;
      bit [63:0] e;
      bit err;
      int nl;
      table_spa = map_gpa(s2_root, s2_depth, table_gpa, hostile_pct / 2, ok);
      if (!ok) return;
      index = index_of(ia, level);
      if (!entry_exists(table_spa, index)) begin
        write_entry(table_spa, index, random_entry(level, ia, hostile_pct, 1, leaf_pct));
      end
      e  = read_entry(table_spa, index, err);
      nl = e[11:9];
      if (!e[0] || (e & `SK_PTE_RSVD_MASK) != 0 || nl >= level) return;
      if (nl == 0) begin
        bit [39:0] low;
        if (level > 4) return;
        low = (40'h1 << (9 * (level - 1))) - 1;
        void'(map_gpa(
            s2_root, s2_depth, (e[51:12] & ~low) | (ia[39:0] & low), hostile_pct / 2, ok
        ));
        return;
      end
      table_gpa = e[51:12];
      level = nl;
    end
  endfunction

  // stage-2 chain through every level for one guest page, kept where it exists
  function automatic bit [39:0] deep_s2(bit [39:0] s2_root, int s2_depth, bit [39:0] gpa);
    bit [39:0] table_ppn;
    table_ppn = s2_root;
    for (int level = s2_depth; level >= 1; level--) begin
      bit [8:0] index;
      bit [63:0] e;
      bit err;
      index = index_of({12'h0, gpa}, level);
      if (!entry_exists(table_ppn, index)) begin
        write_entry(table_ppn, index, make_entry(
                    1, 1, 1, level - 1, (level == 1) ? random_page(1) : new_table()));
      end
      e = read_entry(table_ppn, index, err);
      table_ppn = e[51:12];
    end
    return table_ppn;
  endfunction

  // full-depth chain with no leaf above level 1, the longest walk
  function automatic void build_deepest(bit [39:0] s2_root, int s2_depth, bit [39:0] s1_root,
                                        int s1_depth, bit [51:0] ia);
    bit [39:0] table_gpa;
    set_guest_depth(s2_depth);
    table_gpa = s1_root;
    for (int level = s1_depth; level >= 1; level--) begin
      bit [39:0] next;
      bit [39:0] spa;
      bit [8:0] index;
      bit [63:0] e;
      bit err;
      spa   = deep_s2(s2_root, s2_depth, table_gpa);
      index = index_of(ia, level);
      if (!entry_exists(spa, index)) begin
        // tables in distinct stage-2 level-5 slots, so stage-2 walks share only the top table
        next = (level == 1) ?
            random_page(1) : ((40'(level + 8) << 36) | (new_gpa_table() & 40'h0F_FFFF_FFFF));
        write_entry(spa, index, make_entry(1, 1, 1, level - 1, next));
      end
      e = read_entry(spa, index, err);
      table_gpa = e[51:12];
    end
    void'(deep_s2(s2_root, s2_depth, table_gpa));
  endfunction

endpackage
