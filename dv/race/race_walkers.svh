// random walker contention over nested domains, one domain per requester

typedef struct {
  bit [15:0] rid;
  int group;
  bit [19:0] pasid;
  bit [63:0] va;
  bit [51:0] leaf;
  bit [51:0] data_gpa[2];
  bit [51:0] stage1_entries[$];
} contention_chain_t;

typedef struct {
  int walker;
  bit [47:0] line;
  longint ar;
  longint r;
} contention_read_t;

typedef struct {
  bit [15:0] rid;
  int chain;
  int target;
  longint accept;
  longint response;
} contention_request_t;

typedef struct {
  int walker;
  int chain;
  int rid;
  bit owned;
  longint start;
  longint finish;
  longint previous_finish;
  int reads;
} contention_walk_t;

typedef struct {
  int walk;
  longint from;
  longint to;
} contention_gap_t;

// a miss needs this long from acceptance to wait for a walker, and a context
// read of its requester this close before acceptance may still be in flight
localparam int CONTENTION_SETTLE = 64;
localparam int CONTENTION_FETCH_MARGIN = 400;
localparam int CONTENTION_LIGHT_LIMIT = 2;
localparam int CONTENTION_HEAVY_LIMIT = 12;

contention_chain_t contention_chains[$];
int contention_chain_of[bit [78:0]];
int contention_owner[bit [47:0]];
bit contention_path[int][bit [47:0]];
int contention_path_reads[int];
int contention_rid_group[int];
bit contention_heavy[int];
bit [47:0] contention_entry_line[int];

// walk steps of each chain and target (key 2 * chain + target, target 1 for
// the hole), merged over every image by position in the walk
bit contention_step[int][int][bit [47:0]];
int contention_steps[int];
bit contention_step_end[int][int];
int contention_start_limit[int];
int contention_first_step[bit [47:0]][int];

contention_read_t contention_reads[$];
int contention_open[8];
longint contention_context[bit [47:0]][$];
contention_request_t contention_requests[$];
int contention_tag_request[1024];
int contention_sent[int];
int contention_answered[int];
bit contention_on;

// a chain's page and its hole differ only in the level-1 index
function automatic bit [78:0] contention_key(bit [15:0] rid, bit [19:0] pasid, bit [63:0] va);
  return {rid, pasid, va[63:21]};
endfunction

// walker, context, request and response monitor
always @(posedge clk) begin
  if (!rst_n) begin
    foreach (contention_open[i]) contention_open[i] = -1;
  end else if (contention_on) begin
    if (arvalid && arready && arid < 8) begin
      contention_open[arid] = contention_reads.size();
      contention_reads.push_back('{int'(arid), araddr[51:4], cycle, -1});
    end
    if (arvalid && arready && arid >= 8 && arid < 12)
      contention_context[araddr[51:4]].push_back(cycle);
    if (rvalid && rready && rlast && rid < 8 && contention_open[rid] >= 0) begin
      contention_reads[contention_open[rid]].r = cycle;
      contention_open[rid] = -1;
    end
    if (s_req_valid && s_req_ready) begin
      bit [19:0] pasid;
      bit [78:0] key;
      int chain;
      pasid = s_req_pasid_valid ? s_req_pasid : 20'h0;
      key = contention_key(s_req_rid, pasid, s_req_addr);
      chain = contention_chain_of.exists(key) ? contention_chain_of[key] : -1;
      contention_tag_request[s_req_tag] = contention_requests.size();
      contention_requests.push_back('{s_req_rid, chain, int'(s_req_addr[12]), cycle, -1});
    end
    if (m_rsp_valid && m_rsp_ready) begin
      int index;
      index = contention_tag_request[m_rsp_tag];
      contention_requests[index].response = cycle;
      contention_answered[contention_requests[index].rid]++;
    end
  end
end

// tables

// Every chain gets its own stage-1 tables below a root entry in a line of its
// own, and its data pages have stage-2 leaves in lines of their own. Stage-2
// tables above those leaves are shared by the chains of a domain, and the
// stage-2 leaves of two tables of one chain can share a line, which a nested
// walk then reads twice.
function automatic int contention_build_chain(int group, bit [15:0] rid, int pasid,
                                              bit [51:0] root, int depth, int index);
  group_t g;
  contention_chain_t c;
  bit [51:0] base;
  g = groups[group];
  c.rid = rid;
  c.group = group;
  c.pasid = 20'(pasid);
  c.va = '0;
  for (int level = 1; level < depth; level++)
    c.va |= 64'(1 + $urandom % 511) << level_shift(level);
  c.va[12] = 1'b0;
  c.va |= 64'(2 * index + 2) << level_shift(depth);
  c.data_gpa[0] = 52'h10_0000_0000 + 52'((pasid * 64 + index) * 2) * 52'h1000;
  c.data_gpa[1] = c.data_gpa[0] + 52'h20_0000;
  foreach (c.data_gpa[i])
    if (!map_page(1'b0, 52'h0, 0, g.s2_root, g.s2_depth, {12'h0, c.data_gpa[i]}, random_pa(), 1,
                  1'b1, pick(90), 0))
      $fatal(1, "data page %h of domain %0d already mapped", c.data_gpa[i], g.domain);

  base = root;
  for (int level = depth; level >= 1; level--) begin
    bit [51:0] address;
    address = entry_spa(1'b1, g.s2_root, g.s2_depth, base, va_index(c.va, level));
    c.stage1_entries.push_back(address);
    if (level == 1) begin
      write64(address, make_pte(1'b1, 1'b1, pick(92), 0, c.data_gpa[0]));
      c.leaf = address;
    end else begin
      bit [51:0] next;
      next = alloc_table(1'b1, g.s2_root, g.s2_depth);
      write64(address, make_pte(1'b1, 1'b1, 1'b1, level - 1, next));
      base = next;
    end
  end
  contention_chain_of[contention_key(rid, c.pasid, c.va)] = contention_chains.size();
  contention_chains.push_back(c);
  return contention_chains.size() - 1;
endfunction

function automatic void contention_build_domain(int group, bit [15:0] rid, int chains, int pasids);
  group_t g;
  g.mode = `SK_MODE_NESTED;
  g.domain = 16'(200 + group);
  g.s2_root = alloc_frame();
  g.s2_depth = 4 + $urandom % 3;
  g.pt_size = (pasids > 1) ? 1 : 0;
  g.pt_ptr = alloc_frame();
  g.pasids = pasids;
  groups[group] = g;
  for (int pasid = 0; pasid < pasids; pasid++) begin
    bit [51:0] root;
    bit [51:0] address;
    int depth;
    depth = 4 + $urandom % 3;
    root = alloc_table(1'b1, g.s2_root, g.s2_depth);
    address = g.pt_ptr + 52'(pasid * 16);
    mem[address[51:4]] = make_pasid_entry(1'b1, depth, root);
    for (int index = 0; index < chains; index++)
      void'(contention_build_chain(group, rid, pasid, root, depth, index));
  end
  write_dte(rid, group_dte(group, 1'b1, 1'b1, 1'b1));
  contention_rid_group[rid] = group;
  begin
    bit [51:0] address;
    address = dt_base + {rid, 5'b0};
    contention_entry_line[rid] = address[51:4];
  end
endfunction

function automatic bit [51:0] contention_data_leaf(contention_chain_t c, bit [51:0] gpa);
  group_t g;
  g = groups[c.group];
  walk_entries.delete();
  void'(walk_stage(1'b1, 1'b0, g.s2_root, g.s2_depth, {12'h0, gpa}, 52'h0, 0));
  return walk_entries[walk_entries.size()-1];
endfunction

// one entry of the chain's own lines made faulty or given a read error
function automatic void contention_spoil(int index, bit read_error);
  contention_chain_t c;
  bit [51:0] address;
  bit [63:0] e;
  int choice;
  c = contention_chains[index];
  choice = $urandom % (c.stage1_entries.size() + 1);
  if (choice == c.stage1_entries.size()) address = contention_data_leaf(c, c.data_gpa[0]);
  else address = c.stage1_entries[choice];
  if (read_error) begin
    error_line[address[51:4]] = 1'b1;
    return;
  end
  e = read64(address);
  case ($urandom % 3)
    0: e[`SK_PTE_P] = 1'b0;
    1: e[3+$urandom%6] = 1'b1;
    default: e[`SK_PTE_NL_HI:`SK_PTE_NL_LO] = 3'd7;
  endcase
  write64(address, e);
endfunction

function automatic bit [63:0] contention_hole(bit [63:0] va);
  return va | (64'h1 << 12);
endfunction

// A walk may begin at any step up to the stage-1 leaf, because the walk cache
// holds table pointers of both stages and can skip any of the reads above it.
function automatic void contention_add_steps(int key, bit [47:0] leaf_line);
  int limit;
  if (walk_entries.size() == 0) return;
  limit = walk_entries.size() - 1;
  foreach (walk_entries[j]) begin
    bit [47:0] line;
    line = walk_entries[j][51:4];
    contention_step[key][j][line] = 1'b1;
    if (!contention_first_step.exists(line) || !contention_first_step[line].exists(key) ||
        contention_first_step[line][key] > j)
      contention_first_step[line][key] = j;
    if (line == leaf_line && j < limit) limit = j;
  end
  contention_step_end[key][walk_entries.size()-1] = 1'b1;
  if (!contention_steps.exists(key) || contention_steps[key] < walk_entries.size())
    contention_steps[key] = walk_entries.size();
  if (!contention_start_limit.exists(key) || contention_start_limit[key] < limit)
    contention_start_limit[key] = limit;
endfunction

// lines of every chain's walks on the current image, added to those of the
// earlier images; a line read by two chains is shared
function automatic void contention_add_paths();
  foreach (contention_chains[i]) begin
    contention_chain_t c;
    group_t g;
    bit [127:0] entry;
    bit [63:0] targets_of_chain[2];
    c = contention_chains[i];
    g = groups[c.group];
    entry = read_line(g.pt_ptr + {c.pasid, 4'h0});
    targets_of_chain[0] = c.va;
    targets_of_chain[1] = contention_hole(c.va);
    foreach (targets_of_chain[t]) begin
      walk_entries.delete();
      void'(walk_nested({entry[`SK_PASID_ROOT_HI:`SK_PASID_ROOT_LO], 12'h000},
                        entry[`SK_PASID_DEPTH_HI:`SK_PASID_DEPTH_LO], targets_of_chain[t],
                        g.s2_root, g.s2_depth));
      if (!contention_path_reads.exists(i) || walk_entries.size() > contention_path_reads[i])
        contention_path_reads[i] = walk_entries.size();
      foreach (walk_entries[j]) contention_path[i][walk_entries[j][51:4]] = 1'b1;
      contention_add_steps(2 * i + t, c.leaf[51:4]);
    end
    foreach (c.data_gpa[d]) begin
      walk_entries.delete();
      void'(walk_stage(1'b1, 1'b0, g.s2_root, g.s2_depth, {12'h0, c.data_gpa[d]}, 52'h0, 0));
      foreach (walk_entries[j]) contention_path[i][walk_entries[j][51:4]] = 1'b1;
    end
  end
  contention_owner.delete();
  foreach (contention_path[i, line]) begin
    if (!contention_owner.exists(line)) contention_owner[line] = i;
    else if (contention_owner[line] != i) contention_owner[line] = -1;
  end
endfunction

// traffic and table changes

task automatic contention_request(bit [15:0] rid);
  contention_chain_t c;
  int chain_count;
  int index;
  bit [63:0] va;
  bit pasid_valid;
  int len;
  chain_count = 0;
  foreach (contention_chains[i]) if (contention_chains[i].rid == rid) chain_count++;
  index = $urandom % chain_count;
  foreach (contention_chains[i])
    if (contention_chains[i].rid == rid) begin
      if (index == 0) c = contention_chains[i];
      index--;
    end
  va = chance(contention_heavy[rid] ? 15 : 30) ? contention_hole(c.va) : c.va;
  va[11:0] = ($urandom % 512) * 8;
  len = 8 * (1 + $urandom % 8);
  pasid_valid = (c.pasid != 0) || chance(50);
  contention_sent[rid]++;
  send(rid, pasid_valid, c.pasid, va, len, chance(40), chance(20) ? `SK_KIND_ATS :
       `SK_KIND_UNTRANSLATED);
endtask

task automatic contention_change(ref bit [127:0] commands[$]);
  contention_chain_t c;
  group_t g;
  bit [63:0] e;
  c = contention_chains[$urandom%contention_chains.size()];
  g = groups[c.group];
  if (chance(60)) begin
    e = read64(c.leaf);
    case ($urandom % 3)
      0: e[`SK_PTE_W_BIT] = !e[`SK_PTE_W_BIT];
      1: e[`SK_PTE_P] = !e[`SK_PTE_P];
      default: begin
        bit [51:0] gpa;
        gpa = ({e[`SK_PTE_ADDR_HI:`SK_PTE_ADDR_LO], 12'h0} == c.data_gpa[0]) ? c.data_gpa[1] :
            c.data_gpa[0];
        e[`SK_PTE_ADDR_HI:`SK_PTE_ADDR_LO] = gpa[51:12];
      end
    endcase
    write64(c.leaf, e);
    if (chance(20)) commands.push_back(cmd_inv_pages(g.domain, 0, chance(30), c.pasid, 1, 0, 0));
    else begin
      int size;
      size = chance(50) ? 12 : 21 + 9 * ($urandom % 2);
      commands.push_back(cmd_inv_pages(g.domain, 0, chance(30), c.pasid, 0,
                                       c.va & ~((64'h1 << size) - 1), size));
    end
  end else begin
    bit [51:0] gpa;
    bit [51:0] address;
    e = read64(c.leaf);
    gpa = {e[`SK_PTE_ADDR_HI:`SK_PTE_ADDR_LO], 12'h0};
    address = contention_data_leaf(c, gpa);
    e = read64(address);
    if (chance(50)) e[`SK_PTE_W_BIT] = !e[`SK_PTE_W_BIT];
    else begin
      bit [51:0] pa;
      pa = random_pa();
      e[`SK_PTE_ADDR_HI:`SK_PTE_ADDR_LO] = pa[51:12];
    end
    write64(address, e);
    commands.push_back(cmd_inv_pages(g.domain, 1, 0, 0, chance(20), {12'h0, gpa}, 12));
  end
endtask

// walks seen on the walker IDs

int contention_key_requests[int][$];

// a request of the key accepted before from and not answered before at
function automatic bit contention_alive(int key, longint from, longint at);
  int list[$];
  if (!contention_key_requests.exists(key)) return 1'b0;
  list = contention_key_requests[key];
  foreach (list[k]) begin
    contention_request_t q;
    q = contention_requests[list[k]];
    if (q.accept < from && (q.response < 0 || q.response >= at)) return 1'b1;
  end
  return 1'b0;
endfunction

function automatic int contention_next_step(int key, int position, bit [47:0] line);
  for (int q = position + 1; q < contention_steps[key]; q++)
    if (contention_step[key].exists(q) && contention_step[key][q].exists(line)) return q;
  return -1;
endfunction

function automatic contention_walk_t contention_close(int walker, int run[$], int at[int],
                                                     bit owned, longint previous);
  contention_walk_t w;
  w.walker = walker;
  w.chain = -1;
  w.rid = -1;
  w.owned = owned;
  foreach (at[key]) begin
    int rid;
    rid = contention_chains[key / 2].rid;
    if (w.chain < 0) begin
      w.chain = key / 2;
      w.rid = rid;
    end else begin
      if (w.chain != key / 2) w.chain = -2;
      if (w.rid != rid) w.rid = -2;
    end
  end
  if (w.chain < 0) w.chain = -1;
  if (w.rid < 0) w.rid = -1;
  w.start = contention_reads[run[0]].ar;
  w.finish = contention_reads[run[$]].r;
  w.previous_finish = previous;
  w.reads = run.size();
  return w;
endfunction

// Each read either continues the walk in progress, at a later step of a chain
// and target that still has a request from before the walk began, or begins
// a walk for an outstanding request at a step no deeper than the stage-1 leaf.
// A read that can do both after a step at which the walk may have ended is
// kept in the walk, and the cycles between are recorded as a gap, in which
// the walker may have been free.
function automatic void contention_walks(ref contention_walk_t walks[$],
                                         ref contention_gap_t gaps[$], ref int unknown_reads);
  walks.delete();
  gaps.delete();
  unknown_reads = 0;
  contention_key_requests.delete();
  foreach (contention_requests[k])
    if (contention_requests[k].chain >= 0)
      contention_key_requests[2 * contention_requests[k].chain + contention_requests[k].target]
          .push_back(k);

  for (int walker = 0; walker < 8; walker++) begin
    int run[$];
    int at[int];
    bit owned;
    longint previous;
    previous = -1;
    owned = 1'b0;
    foreach (contention_reads[i]) begin
      contention_read_t r;
      int next[int];
      int fresh[int];
      int starts[int];
      bit may_end;
      r = contention_reads[i];
      if (r.walker != walker) continue;
      if (!contention_first_step.exists(r.line)) begin
        unknown_reads++;
        if (unknown_reads <= 5)
          fail($sformatf("walker %0d read line %h at cycle %0d, which no walk of any image reads",
                         walker, {r.line, 4'h0}, r.ar));
        continue;
      end

      may_end = 1'b0;
      foreach (at[key]) begin
        int q;
        if (contention_step_end[key].exists(at[key])) may_end = 1'b1;
        if (owned && !contention_alive(key, contention_reads[run[0]].ar, r.ar)) continue;
        q = contention_next_step(key, at[key], r.line);
        if (q >= 0) next[key] = q;
      end

      starts = contention_first_step[r.line];
      foreach (starts[key])
        if (starts[key] <= contention_start_limit[key] && contention_alive(key, r.ar, r.ar))
          fresh[key] = starts[key];

      if (next.num() > 0) begin
        if (may_end && fresh.num() > 0) begin
          contention_gap_t gap;
          gap.walk = walks.size();
          gap.from = contention_reads[run[$]].r;
          gap.to = r.ar;
          gaps.push_back(gap);
        end
        at = next;
      end else begin
        if (run.size() > 0) begin
          walks.push_back(contention_close(walker, run, at, owned, previous));
          previous = walks[$].finish;
        end
        run.delete();
        owned = fresh.num() > 0;
        if (owned) at = fresh;
        else at = contention_first_step[r.line];
      end
      run.push_back(i);
    end
    if (run.size() > 0) walks.push_back(contention_close(walker, run, at, owned, previous));
  end
endfunction

function automatic bit contention_context_between(bit [47:0] line, longint from, longint to);
  longint reads[$];
  if (!contention_context.exists(line)) return 1'b0;
  reads = contention_context[line];
  foreach (reads[i]) if (reads[i] >= from - CONTENTION_FETCH_MARGIN && reads[i] <= to) return 1'b1;
  return 1'b0;
endfunction

// A request surely waits for a walker from CONTENTION_SETTLE cycles after its
// acceptance until the walker that later walks its chain frees from its
// previous walk, when nothing else can serve it: no other request or walk of
// its chain around, and no context read of its requester that it could be
// waiting on. The interval is [from, to), empty when from >= to.
function automatic void contention_wait_interval(int index, contention_walk_t walks[$],
                                                 int chain_walks[$], int chain_requests[$],
                                                 output longint from, output longint to);
  contention_request_t q;
  int first;
  group_t g;
  bit [51:0] pasid_address;
  from = 0;
  to = 0;
  q = contention_requests[index];
  if (q.chain < 0 || q.response < 0) return;
  first = -1;
  foreach (chain_walks[i]) begin
    int w;
    w = chain_walks[i];
    if (walks[w].start > q.accept && (first < 0 || walks[w].start < walks[first].start)) first = w;
  end
  if (first < 0 || walks[first].start > q.response || walks[first].previous_finish < 0) return;
  foreach (chain_walks[i]) begin
    int w;
    w = chain_walks[i];
    if (w != first && walks[w].start < walks[first].start && walks[w].finish > q.accept - 20)
      return;
  end
  foreach (chain_requests[i]) begin
    int k;
    k = chain_requests[i];
    if (k != index && contention_requests[k].accept < walks[first].start &&
        (contention_requests[k].response < 0 || contention_requests[k].response > q.accept))
      return;
  end
  g = groups[contention_rid_group[q.rid]];
  pasid_address = g.pt_ptr + {contention_chains[q.chain].pasid, 4'h0};
  if (contention_context_between(contention_entry_line[q.rid], q.accept, walks[first].start) ||
      contention_context_between(pasid_address[51:4], q.accept, walks[first].start))
    return;
  from = q.accept + CONTENTION_SETTLE;
  to = walks[first].previous_finish;
endfunction

// What the ports do not show: when a walker is reserved for a request (only a
// bound from the end of its previous walk to its first read), walkers that
// are free, and requests that wait inside the block. A walker counts as held
// only from its first read to its last read return, and a request as waiting
// only over the interval above, so the checks below see a subset of the
// cases the rules cover. A limit window is skipped when its walk has no
// outstanding request or when the count of held walkers reaches four only
// with walks that have a gap in the window.
task automatic contention_check();
  contention_walk_t walks[$];
  int chain_walks[int][$];
  int chain_requests[int][$];
  int rid_walks[int][$];
  int waiters[$];
  longint wait_from[int];
  longint wait_to[int];
  contention_gap_t gaps[$];
  int walk_gaps[int][$];
  int unknown_reads;
  int orphan_walks;
  int vague_walks;
  int limit_cases;
  int limit_near;
  int limit_failures;
  int limit_skipped;
  int order_cases;
  int longest;
  contention_walks(walks, gaps, unknown_reads);
  orphan_walks = 0;
  vague_walks = 0;
  foreach (walks[w]) begin
    if (!walks[w].owned) begin
      orphan_walks++;
      if (orphan_walks <= 5)
        fail($sformatf("walker %0d began a walk at cycle %0d that no outstanding request can own",
                       walks[w].walker, walks[w].start));
    end
    if (walks[w].chain < 0) vague_walks++;
    if (walks[w].chain >= 0) chain_walks[walks[w].chain].push_back(w);
    if (walks[w].rid >= 0) rid_walks[walks[w].rid].push_back(w);
  end
  foreach (gaps[g]) walk_gaps[gaps[g].walk].push_back(g);
  foreach (contention_requests[k])
    if (contention_requests[k].chain >= 0)
      chain_requests[contention_requests[k].chain].push_back(k);
  foreach (contention_requests[k]) begin
    longint from;
    longint to;
    int chain;
    int no_walks[$];
    int no_requests[$];
    chain = contention_requests[k].chain;
    if (chain < 0) continue;
    if (chain_walks.exists(chain))
      contention_wait_interval(k, walks, chain_walks[chain], chain_requests[chain], from, to);
    else contention_wait_interval(k, walks, no_walks, no_requests, from, to);
    // a walk that no single chain owns may have served this request
    foreach (walks[w])
      if (walks[w].chain < 0 && walks[w].rid == contention_requests[k].rid &&
          walks[w].start > contention_requests[k].accept &&
          walks[w].start < contention_requests[k].response)
        from = to;
    if (from < to) begin
      waiters.push_back(k);
      wait_from[k] = from;
      wait_to[k] = to;
    end
  end

  // walk lengths, and every read of a chain's own lines while it had a request
  longest = 0;
  foreach (walks[w]) begin
    if (walks[w].reads > longest) longest = walks[w].reads;
    if (walks[w].reads > 48)
      fail($sformatf("walker %0d made %0d table reads in one walk from cycle %0d",
                     walks[w].walker, walks[w].reads, walks[w].start));
    else if (walks[w].chain >= 0 && walks[w].reads > contention_path_reads[walks[w].chain])
      fail($sformatf(
           "walker %0d made %0d reads in a walk of chain %0d from cycle %0d, its path has %0d",
           walks[w].walker, walks[w].reads, walks[w].chain, walks[w].start,
           contention_path_reads[walks[w].chain]));
  end
  foreach (contention_reads[i]) begin
    int owner;
    bit wanted;
    if (!contention_owner.exists(contention_reads[i].line)) continue;
    owner = contention_owner[contention_reads[i].line];
    if (owner < 0) continue;
    wanted = 1'b0;
    if (chain_requests.exists(owner)) begin
      int list[$];
      list = chain_requests[owner];
      foreach (list[j]) begin
        contention_request_t q;
        q = contention_requests[list[j]];
        if (q.accept <= contention_reads[i].ar &&
            (q.response < 0 || q.response >= contention_reads[i].ar))
          wanted = 1'b1;
      end
    end
    if (!wanted)
      fail($sformatf("walker %0d read %h at cycle %0d with no request of its chain outstanding",
                     contention_reads[i].walker, {contention_reads[i].line, 4'h0},
                     contention_reads[i].ar));
  end

  // a fifth walker for a requester while another requester's miss waits
  limit_cases = 0;
  limit_near = 0;
  limit_failures = 0;
  limit_skipped = 0;
  foreach (walks[w]) begin
    bit [15:0] rid;
    longint t0;
    longint t1;
    int held;
    int unsure;
    int waiting;
    if (walks[w].previous_finish < 0) continue;
    if (walks[w].rid < 0) begin
      limit_skipped++;
      continue;
    end
    rid = 16'(walks[w].rid);
    t0 = walks[w].previous_finish;
    t1 = walks[w].start;
    waiting = -1;
    foreach (waiters[i]) begin
      int k;
      k = waiters[i];
      if (waiting < 0 && contention_requests[k].rid != rid && wait_from[k] <= t0 && wait_to[k] > t1)
        waiting = k;
    end
    if (waiting < 0) continue;
    if (!walks[w].owned) begin
      limit_skipped++;
      continue;
    end

    // a walk with a gap in the window may have been free in it
    held = 0;
    unsure = 0;
    begin
      int list[$];
      list = rid_walks[rid];
      foreach (list[i]) begin
        int h;
        bit gap;
        h = list[i];
        if (h == w || walks[h].start > t0 || walks[h].finish < t1) continue;
        gap = 1'b0;
        if (walk_gaps.exists(h)) begin
          int marks[$];
          marks = walk_gaps[h];
          foreach (marks[g]) if (gaps[marks[g]].from <= t1 && gaps[marks[g]].to >= t0) gap = 1'b1;
        end
        if (gap || !walks[h].owned) unsure++;
        else held++;
      end
    end
    if (held < 4 && held + unsure >= 4) begin
      limit_skipped++;
      continue;
    end
    limit_cases++;
    if (held >= 3) limit_near++;
    if (held >= 4) limit_failures++;
    if (held >= 4 && limit_failures <= 10)
      fail({$sformatf("RID %0d got walker %0d between cycles %0d and %0d holding %0d others, ",
                      rid, walks[w].walker, t0, t1, held),
            $sformatf("while request %0d of RID %0d, accepted at %0d, waited past %0d", waiting,
                      contention_requests[waiting].rid, contention_requests[waiting].accept,
                      wait_to[waiting])});
  end

  if (limit_failures > 10)
    fail($sformatf("%0d more walks given to a RID that held four walkers while another RID waited",
                   limit_failures - 10));

  // a walker for younger requests while an older miss of a light requester waits
  order_cases = 0;
  foreach (walks[w]) begin
    longint t0;
    longint t1;
    longint oldest;
    int older;
    bit counted;
    if (walks[w].previous_finish < 0 || !chain_requests.exists(walks[w].chain)) continue;
    t0 = walks[w].previous_finish;
    t1 = walks[w].start;
    oldest = -1;
    begin
      int list[$];
      list = chain_requests[walks[w].chain];
      foreach (list[j]) begin
        contention_request_t q;
        q = contention_requests[list[j]];
        if (q.accept < t1 && (q.response < 0 || q.response >= t1) &&
            (oldest < 0 || q.accept < oldest))
          oldest = q.accept;
      end
    end
    if (oldest < 0) continue;
    older = -1;
    counted = 1'b0;
    foreach (waiters[i]) begin
      int k;
      k = waiters[i];
      if (contention_heavy[contention_requests[k].rid] || wait_from[k] > t0 || wait_to[k] <= t1)
        continue;
      if (!counted) order_cases++;
      counted = 1'b1;
      if (contention_requests[k].accept < oldest && older < 0) older = k;
    end
    if (older >= 0)
      fail({$sformatf("walker %0d started a walk of RID %0d at cycle %0d for requests from %0d, ",
                      walks[w].walker, walks[w].rid, t1, oldest),
            $sformatf("while older request %0d of RID %0d, accepted at %0d, waited past %0d", older,
                      contention_requests[older].rid, contention_requests[older].accept,
                      wait_to[older])});
  end

  $display("FIGURE walker_contention walks %0d, longest %0d reads, waiting requests %0d",
           walks.size(), longest, waiters.size());
  $display("FIGURE walker_contention limit windows %0d, %0d with three others held", limit_cases,
           limit_near);
  $display("FIGURE walker_contention limit windows skipped %0d, walk gaps %0d, shared walks %0d",
           limit_skipped, gaps.size(), vague_walks);
  $display("FIGURE walker_contention order windows %0d", order_cases);
  if (limit_cases < 10 || order_cases < 10)
    fail($sformatf("walker checks applied to %0d limit and %0d order windows, fewer than 10",
                   limit_cases, order_cases));
endtask

task automatic test_walker_contention_random();
  bit [15:0] rids[$];
  int group;
  start_block(64);
  harness.rc.check_enable = 0;
  contention_chains.delete();
  contention_chain_of.delete();
  contention_path.delete();
  contention_path_reads.delete();

  // four heavy requesters with two PASIDs each, sixteen light ones
  group = 0;
  for (int rid = 1; rid <= 20; rid++) begin
    bit heavy;
    heavy = rid <= 4;
    contention_build_domain(group, 16'(rid), heavy ? 20 : 8, heavy ? 2 : 1);
    contention_heavy[rid] = heavy;
    contention_sent[rid] = 0;
    contention_answered[rid] = 0;
    rids.push_back(16'(rid));
    group++;
  end
  foreach (contention_chains[i]) begin
    if (chance(10)) contention_spoil(i, 1'b0);
    else if (chance(6)) contention_spoil(i, 1'b1);
  end
  contention_add_paths();
  mem_stall_percent = 5;
  contention_on = 1'b1;

  for (int round = 0; round < 18; round++) begin
    longint round_end;
    bit [127:0] commands[$];
    round_end = cycle + 2000 + $urandom % 2500;

    // heavy requesters open each round with a burst of misses
    foreach (rids[i])
      if (contention_heavy[rids[i]])
        while (contention_sent[rids[i]] - contention_answered[rids[i]] < CONTENTION_HEAVY_LIMIT)
          contention_request(rids[i]);
    while (cycle < round_end) begin
      foreach (rids[i]) begin
        int outstanding;
        outstanding = contention_sent[rids[i]] - contention_answered[rids[i]];
        if (contention_heavy[rids[i]]) begin
          if (outstanding < CONTENTION_HEAVY_LIMIT && chance(8)) contention_request(rids[i]);
        end else if (outstanding < CONTENTION_LIGHT_LIMIT && chance(2)) contention_request(rids[i]);
      end
      @(posedge clk);
    end

    // table changes, and heavy domains flushed so that their pages miss again
    begin_change();
    repeat (1 + $urandom % 3) contention_change(commands);
    end_change();
    if (chance(30)) begin
      bit [15:0] rid;
      rid = rids[$urandom%rids.size()];
      begin_change();
      write_dte(rid, group_dte(contention_rid_group[rid], chance(85), chance(80), chance(85)));
      end_change();
      commands.push_back(cmd_inv_device(rid));
    end
    foreach (rids[i])
      if (chance(contention_heavy[rids[i]] ? 60 : 40))
        commands.push_back(cmd_inv_pages(groups[contention_rid_group[rids[i]]].domain, 0, 1, 0, 1,
                                         0, 0));
    contention_add_paths();
    cmd_then_wait(commands);
    if (chance(50)) wait_completions();
  end
  finish_test();
  $display("FIGURE walker_contention cycles %0d, requests %0d", cycle, contention_requests.size());
  contention_on = 1'b0;
  mem_stall_percent = 0;
  contention_check();
endtask
