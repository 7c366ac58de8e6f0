`timescale 1ns / 1ps
`include "sk_defs.vh"

package sk_tables_pkg;
  import sk_ref_pkg::*;

  localparam bit [51:0] DT_BASE = 52'h0010_0000;
  localparam bit [51:0] CMD_BASE = 52'h0040_0000;
  localparam bit [51:0] EVT_BASE = 52'h0050_0000;
  localparam bit [51:0] FLAG_BASE = 52'h0060_0000;
  localparam bit [51:0] MSI_BASE = 52'h0061_0000;
  localparam bit [51:0] FRAME_BASE = 52'h0100_0000;
  localparam bit [51:0] GPA_TABLE_BASE = 52'h4000_0000;

  typedef struct packed {
    bit pasid_valid;
    bit [19:0] pasid;
    bit [63:0] va;
  } target_t;

  typedef struct {
    int mode;
    bit [15:0] domain;
    bit [51:0] s2_root;
    int s2_depth;
    bit [51:0] pt_ptr;
    int pt_size;
    int pasids;
  } group_t;

  bit [51:0] next_frame;
  bit [51:0] next_gpa;
  group_t groups[int];
  target_t targets[int][$];

  function automatic void reset_image();
    mem.delete();
    error_line.delete();
    groups.delete();
    targets.delete();
    next_frame = FRAME_BASE;
    next_gpa = GPA_TABLE_BASE;
    dt_base = DT_BASE;
  endfunction

  function automatic bit [51:0] alloc_frame(int count = 1);
    bit [51:0] f;
    f = next_frame;
    next_frame += 52'(count) * 52'h1000;
    return f;
  endfunction

  function automatic int pick(int percent);
    return ($urandom % 100) < percent;
  endfunction

  // address of a table entry, seen through stage 2 for stage-1 tables of a nested domain
  function automatic bit [51:0] entry_spa(bit nested, bit [51:0] s2_root, int s2_depth,
                                          bit [51:0] table_base, int index);
    bit [51:0] base;
    base = table_base;
    if (nested) begin
      walk_t g;
      g = walk_stage(1'b1, 1'b0, s2_root, s2_depth, {12'h000, table_base}, 52'h0, 0);
      base = {g.pa[51:12], 12'h000};
    end
    return base + 52'(index * 8);
  endfunction

  function automatic bit map_page(bit nested, bit [51:0] s2_root, int s2_depth, bit [51:0] root,
                                  int depth, bit [63:0] va, bit [51:0] pa, int leaf_level, bit r,
                                  bit w, int skip_percent);
    int level;
    bit [51:0] table_base;
    level = depth;
    table_base = root;
    forever begin
      bit [51:0] address;
      bit [63:0] e;
      int next_level;
      address = entry_spa(nested, s2_root, s2_depth, table_base, va_index(va, level));
      e = read64(address);

      if (level == leaf_level) begin
        bit [51:0] mask;
        if (e[`SK_PTE_P]) return 1'b0;
        mask = (52'h1 << level_shift(level)) - 1;
        write64(address, make_pte(1'b1, r, w, 0, pa & ~mask));
        return 1'b1;
      end

      if (e[`SK_PTE_P]) begin
        next_level = e[`SK_PTE_NL_HI:`SK_PTE_NL_LO];
        if (next_level == 0 || next_level < leaf_level) return 1'b0;
        for (int skipped = level - 1; skipped > next_level; skipped--)
        if (va_index(va, skipped) != 0) return 1'b0;
        table_base = {e[`SK_PTE_ADDR_HI:`SK_PTE_ADDR_LO], 12'h000};
        level = next_level;
        continue;
      end

      next_level = level - 1;
      while (next_level - 1 >= leaf_level && va_index(
          va, next_level
      ) == 0 && pick(
          skip_percent
      ))
      next_level--;
      table_base = alloc_table(nested, s2_root, s2_depth);
      write64(address, make_pte(1'b1, 1'b1, 1'b1, next_level, table_base));
      level = next_level;
    end
  endfunction

  // a stage-1 table of a nested domain lives at a guest address backed by a fresh frame
  function automatic bit [51:0] alloc_table(bit nested, bit [51:0] s2_root, int s2_depth);
    bit [51:0] gpa;
    if (!nested) return alloc_frame();
    forever begin
      gpa = next_gpa;
      next_gpa += 52'h1000;
      if (map_page(
              1'b0, 52'h0, 0, s2_root, s2_depth, {12'h000, gpa}, alloc_frame(), 1, 1'b1, pick(95), 0
          ))
        return gpa;
    end
  endfunction

  function automatic bit [63:0] random_va(int depth);
    bit [63:0] va;
    va = '0;
    for (int level = depth; level >= 1; level--) begin
      int index;
      int choice;
      choice = $urandom % 10;
      if (choice < 4) index = 0;
      else if (choice < 7) index = 1 + $urandom % 3;
      else index = $urandom % 512;
      if (level == 6) index = index % 128;
      va |= 64'(index) << level_shift(level);
    end
    va[11:0] = $urandom;
    return va;
  endfunction

  function automatic int random_leaf_level(int depth);
    int choice;
    int level;
    choice = $urandom % 10;
    if (choice < 6) level = 1;
    else if (choice < 8) level = 2;
    else if (choice < 9) level = 3;
    else level = 4;
    return (level > depth) ? depth : level;
  endfunction

  function automatic bit [51:0] random_pa();
    bit [51:0] pa;
    pa = {$urandom, $urandom};
    pa[51:48] = $urandom % 4;
    return pa;
  endfunction

  function automatic int random_depth();
    int choice;
    choice = $urandom % 10;
    if (choice < 1) return 2;
    if (choice < 4) return 3;
    if (choice < 7) return 4;
    if (choice < 9) return 5;
    return 6;
  endfunction

  // stage-2 mapping of a guest address, of random size, unless one exists
  function automatic void map_guest(group_t g, bit [51:0] gpa);
    void'(map_page(
        1'b0,
        52'h0,
        0,
        g.s2_root,
        g.s2_depth,
        {
          12'h000, gpa
        },
        random_pa(),
        random_leaf_level(
            g.s2_depth
        ),
        pick(
            95
        ),
        pick(
            90
        ),
        30
    ));
  endfunction

  // page tables and targets of one domain
  function automatic void build_group(int id, int mode, int pages, int pasids = 1);
    group_t g;
    g.mode = mode;
    g.domain = 16'(id + 1);
    g.s2_root = '0;
    g.s2_depth = 0;
    g.pt_ptr = '0;
    g.pt_size = 0;
    g.pasids = pasids;

    if (mode == `SK_MODE_S2 || mode == `SK_MODE_NESTED) begin
      g.s2_root  = alloc_frame();
      g.s2_depth = (mode == `SK_MODE_NESTED) ? 4 + $urandom % 2 : random_depth();
    end

    if (mode == `SK_MODE_S2) begin
      for (int n = 0; n < pages; n++) begin
        bit [63:0] va;
        va = random_va(g.s2_depth);
        if (map_page(
                1'b0,
                52'h0,
                0,
                g.s2_root,
                g.s2_depth,
                va,
                random_pa(),
                random_leaf_level(
                    g.s2_depth
                ),
                pick(
                    95
                ),
                pick(
                    85
                ),
                30
            ))
          targets[id].push_back({1'b0, 20'h0, va});
      end
    end

    if (mode == `SK_MODE_S1 || mode == `SK_MODE_NESTED) begin
      bit nested;
      nested = (mode == `SK_MODE_NESTED);
      while ((1 << g.pt_size) < pasids) g.pt_size++;
      g.pt_ptr = alloc_frame(((1 << g.pt_size) * 16 + 4095) / 4096);
      for (int pasid = 0; pasid < pasids; pasid++) begin
        bit [51:0] root;
        int depth;
        bit [51:0] address;
        depth = random_depth();
        root = alloc_table(nested, g.s2_root, g.s2_depth);
        address = g.pt_ptr + 52'(pasid * 16);
        mem[address[51:4]] = make_pasid_entry(1'b1, depth, root);
        for (int n = 0; n < pages; n++) begin
          bit [63:0] va;
          bit [51:0] pa;
          int leaf;
          va = random_va(depth);
          leaf = random_leaf_level(depth);
          pa = nested ? (52'h80_0000_0000 | 52'({$urandom, $urandom} % 64'h80_0000_0000)) :
              random_pa();
          if (map_page(
                  nested, g.s2_root, g.s2_depth, root, depth, va, pa, leaf, pick(95), pick(85), 30
              )) begin
            bit pasid_valid;
            pasid_valid = (pasid != 0) || pick(50);
            targets[id].push_back({pasid_valid, 20'(pasid), va});
            if (nested) begin
              walk_t s1;
              s1 = walk_stage(1'b0, 1'b1, root, depth, va, g.s2_root, g.s2_depth);
              if (!s1.fault && !s1.hw_error) map_guest(g, s1.pa);
            end
          end
        end
      end
    end
    groups[id] = g;
  endfunction

  function automatic dte_t group_dte(int id, bit r, bit w, bit ats);
    dte_t   d;
    group_t g;
    g = groups[id];
    d = '{default: 0};
    d.valid = 1'b1;
    d.mode = g.mode;
    d.r = r;
    d.w = w;
    d.ats = ats;
    d.domain = g.domain;
    d.s2_depth = g.s2_depth;
    d.pt_size = g.pt_size;
    d.s2_root = g.s2_root;
    d.pt_ptr = g.pt_ptr;
    return d;
  endfunction

  // entries read by a walk of one target, for corruption
  bit [51:0] path_entries[$];

  function automatic void collect_path(int id, target_t t);
    group_t g;
    bit [51:0] pasid_address;
    bit [127:0] pe;
    g = groups[id];
    walk_entries.delete();
    if (g.mode == `SK_MODE_S2) begin
      void'(walk_stage(1'b1, 1'b0, g.s2_root, g.s2_depth, t.va, 52'h0, 0));
    end else begin
      pasid_address = g.pt_ptr + {t.pasid, 4'h0};
      pe = read_line(pasid_address);
      if (g.mode == `SK_MODE_S1)
        void'(walk_stage(1'b0, 1'b0, {pe[51:12], 12'h000}, pe[3:1], t.va, 52'h0, 0));
      else void'(walk_nested({pe[51:12], 12'h000}, pe[3:1], t.va, g.s2_root, g.s2_depth));
    end
    path_entries.delete();
    foreach (walk_entries[i]) path_entries.push_back(walk_entries[i]);
  endfunction

  // one malformed entry on the path of a random target
  function automatic void corrupt_one(int id);
    bit [51:0] address;
    bit [63:0] e;
    int choice;
    if (targets[id].size() == 0) return;
    collect_path(id, targets[id][$urandom%targets[id].size()]);
    if (path_entries.size() == 0) return;
    address = path_entries[$urandom%path_entries.size()];
    e = read64(address);
    choice = $urandom % 7;
    case (choice)
      0: e[`SK_PTE_P] = 1'b0;
      1: e[3+$urandom%6] = 1'b1;
      2: e[52+$urandom%12] = 1'b1;
      3: e[`SK_PTE_NL_HI:`SK_PTE_NL_LO] = 3'd6 + $urandom % 2;
      4: e[`SK_PTE_R+$urandom%2] = 1'b0;
      5: e[12+$urandom%9] ^= 1'b1;
      default: e[`SK_PTE_ADDR_HI:`SK_PTE_ADDR_LO] = path_entries[0][51:12];
    endcase
    write64(address, e);
  endfunction

endpackage
