const
  NSLOT: 3;
  NFETCH: 1;
  NWAY: 2;
  NPOST: 4;
  NMSI: 3;
  THRESHOLD: 2;
  OWNER: 0;

type
  slot_t: scalarset(NSLOT);
  fetch_t: scalarset(NFETCH);
  way_t: scalarset(NWAY);
  post_t: scalarset(NPOST);
  handle_t: 0..1;
  rid_t: 0..1;
  epoch_t: 0..1;
  stage_t: 1..4;
  count_t: 0..NMSI;
  strike_t: 0..THRESHOLD;
  entry_t: enum {E_POST_A, E_POST_B, E_REMAP, E_ABSENT};
  op_t: enum {OP_NONE, OP_LOOKUP, OP_REPLAY, OP_FILL, OP_INVALIDATE, OP_FLIP};
  result_t: enum {R_MISS, R_DELIVER, R_POST, R_FAULT};
  slot_state_t: enum {S_FREE, S_PIPE, S_WAIT, S_PARK};
  fetch_state_t: enum {F_IDLE, F_READ, F_FILL, F_FILLING, F_REPLAY};
  post_state_t: enum {P_FREE, P_WAIT, P_FIRST, P_SECOND};
  command_t: enum {C_IDLE, C_INVALIDATE, C_FLIP, C_DRAIN};
  grant_t: enum {G_NONE, G_COMMAND, G_FILL, G_REPLAY, G_RELOOKUP, G_NEW};

  op_r: record
    op: op_t;
    slot: slot_t;
    fetch: fetch_t;
    handle: handle_t;
    every: boolean;
    hit: boolean;
    way: way_t;
    cached: boolean;
    data: entry_t;
    failed: boolean;
    result: result_t;
    removed: boolean;
    alloc: boolean;
  end;

  -- passed holds the slots replayed by the fetch since this one began to
  -- wait. round robin by slot number never replays such a slot again before
  -- this one, and the model lets a replay take any other waiting slot
  slot_r: record
    st: slot_state_t;
    rid: rid_t;
    handle: handle_t;
    fetch: fetch_t;
    used: boolean;
    epoch: epoch_t;
    passed: array [slot_t] of boolean;
  end;

  -- removed is a checker flag, not design state. a matching invalidation
  -- sets it once the read is issued, and the next read clears it
  fetch_r: record
    st: fetch_state_t;
    handle: handle_t;
    stale: boolean;
    data: entry_t;
    failed: boolean;
    waiting: array [slot_t] of boolean;
    removed: boolean;
  end;

  read_r: record
    out: boolean;
    sample: entry_t;
  end;

  tag_r: record
    valid: boolean;
    handle: handle_t;
    bad: boolean;
  end;

  post_r: record
    st: post_state_t;
    descriptor: entry_t;
    epoch: epoch_t;
    count: count_t;
  end;

var
  memory: array [handle_t] of entry_t;
  tag: array [way_t] of tag_r;
  ram: array [way_t] of entry_t;
  pipe: array [stage_t] of op_r;
  slot: array [slot_t] of slot_r;
  fetch: array [fetch_t] of fetch_r;
  -- cycle of the last re-lookup, 0 once it has left cycle 4
  relook: 0..4;
  read: array [fetch_t] of read_r;
  post: array [post_t] of post_r;
  delivery: array [epoch_t] of count_t;
  epoch: epoch_t;
  inflight: array [epoch_t] of count_t;
  strikes: array [rid_t] of strike_t;
  contained: array [rid_t] of boolean;
  containment_logs: array [rid_t] of 0..2;
  command: command_t;
  every: boolean;
  old_epoch: epoch_t;
  program: 0..3;
  changed: handle_t;
  dead: entry_t;
  freed: boolean;
  budget: count_t;
  accepted: count_t;
  ended: count_t;
  input: record
    grant: grant_t;
    slot: slot_t;
    fetch: fetch_t;
    rid: rid_t;
    handle: handle_t;
  end;

procedure clear_op(var o: op_r);
begin
  o.op := OP_NONE;
  undefine o.slot;
  undefine o.fetch;
  undefine o.handle;
  undefine o.every;
  undefine o.hit;
  undefine o.way;
  undefine o.cached;
  undefine o.data;
  undefine o.failed;
  undefine o.result;
  undefine o.removed;
  undefine o.alloc;
end;

procedure free_slot(s: slot_t);
begin
  slot[s].st := S_FREE;
  undefine slot[s].rid;
  undefine slot[s].handle;
  undefine slot[s].fetch;
  undefine slot[s].used;
  undefine slot[s].epoch;
  undefine slot[s].passed;
end;

procedure free_fetch(f: fetch_t);
begin
  fetch[f].st := F_IDLE;
  undefine fetch[f].handle;
  undefine fetch[f].stale;
  undefine fetch[f].data;
  undefine fetch[f].failed;
  for s: slot_t do fetch[f].waiting[s] := false; endfor;
  undefine fetch[f].removed;
end;

procedure free_post(p: post_t);
begin
  post[p].st := P_FREE;
  undefine post[p].descriptor;
  undefine post[p].epoch;
  undefine post[p].count;
end;

procedure issue_read(f: fetch_t);
begin
  if read[f].out then
    error "second entry read while one is outstanding";
  endif;
  read[f].out := true;
  read[f].sample := memory[fetch[f].handle];
  fetch[f].st := F_READ;
  fetch[f].stale := false;
  undefine fetch[f].data;
  undefine fetch[f].failed;
  fetch[f].removed := false;
end;

-- interrupt ends
procedure finish(s: slot_t);
begin
  if slot[s].used then
    inflight[slot[s].epoch] := inflight[slot[s].epoch] - 1;
  endif;
  ended := ended + 1;
  free_slot(s);
end;

procedure use_entry(s: slot_t);
begin
  slot[s].used := true;
  slot[s].epoch := epoch;
  inflight[epoch] := inflight[epoch] + 1;
end;

procedure wait_on(s: slot_t; f: fetch_t);
begin
  slot[s].st := S_WAIT;
  slot[s].fetch := f;
  fetch[f].waiting[s] := true;
  for t: slot_t do slot[s].passed[t] := false; endfor;
end;

procedure strike(r: rid_t);
begin
  if strikes[r] < THRESHOLD then
    strikes[r] := strikes[r] + 1;
    if strikes[r] = THRESHOLD then
      contained[r] := true;
      containment_logs[r] := containment_logs[r] + 1;
    endif;
  endif;
end;

procedure posting(d: entry_t; e: epoch_t);
var
  done: boolean;
begin
  done := false;
  for p: post_t do
    if !done & post[p].st = P_WAIT & post[p].descriptor = d & post[p].epoch = e then
      post[p].count := post[p].count + 1;
      done := true;
    endif;
  endfor;
  for p: post_t do
    if !done & post[p].st = P_FREE then
      post[p].st := P_WAIT;
      post[p].descriptor := d;
      post[p].epoch := e;
      post[p].count := 1;
      done := true;
    endif;
  endfor;
  if !done then error "posting buffer full"; endif;
end;

function open_for(h: handle_t; f: fetch_r): boolean;
begin
  return f.st != F_IDLE & f.handle = h;
end;

function joinable(f: fetch_r): boolean;
begin
  return f.st = F_READ | f.st = F_FILL;
end;

function fill_ready(f: fetch_t): boolean;
begin
  return fetch[f].st = F_FILL & !fetch[f].stale;
end;

function replay_ready(s: slot_t): boolean;
begin
  return slot[s].st = S_WAIT & fetch[slot[s].fetch].st = F_REPLAY &
         !fetch[slot[s].fetch].stale &
         !exists t: slot_t do fetch[slot[s].fetch].waiting[t] & slot[t].passed[s] endexists;
end;

function winner(): grant_t;
begin
  if command = C_INVALIDATE | command = C_FLIP then return G_COMMAND; endif;
  if exists f: fetch_t do fill_ready(f) endexists then return G_FILL; endif;
  if exists s: slot_t do replay_ready(s) endexists then return G_REPLAY; endif;
  if relook = 0 & exists s: slot_t do slot[s].st = S_PARK endexists &
     exists f: fetch_t do fetch[f].st = F_IDLE endexists then
    return G_RELOOKUP;
  endif;
  return G_NONE;
end;

function busy(): boolean;
begin
  return command = C_INVALIDATE | command = C_FLIP |
         exists k: stage_t do pipe[k].op != OP_NONE endexists |
         exists s: slot_t do slot[s].st != S_FREE endexists |
         exists f: fetch_t do fetch[f].st != F_IDLE endexists;
end;

-- a clock that would change nothing is not taken
function moving(): boolean;
begin
  return winner() != G_NONE | relook != 0 |
         exists k: stage_t do pipe[k].op != OP_NONE endexists |
         exists f: fetch_t do
           (fetch[f].st = F_FILL | fetch[f].st = F_REPLAY) &
           (fetch[f].stale | !exists s: slot_t do fetch[f].waiting[s] endexists)
         endexists;
end;

function quiet(): boolean;
begin
  return !busy() & command = C_IDLE &
         forall p: post_t do post[p].st = P_FREE endforall &
         forall e: epoch_t do delivery[e] = 0 endforall;
end;

-- accounting
function live(): 0..3 * NMSI;
var
  n: 0..3 * NMSI;
begin
  n := delivery[0] + delivery[1];
  for s: slot_t do
    if slot[s].st != S_FREE then n := n + 1; endif;
  endfor;
  for p: post_t do
    if post[p].st != P_FREE then n := n + post[p].count; endif;
  endfor;
  return n;
end;

function using(e: epoch_t): 0..3 * NMSI;
var
  n: 0..3 * NMSI;
begin
  n := delivery[e];
  for s: slot_t do
    if slot[s].st != S_FREE then
      if slot[s].used then
        if slot[s].epoch = e then n := n + 1; endif;
      endif;
    endif;
  endfor;
  for p: post_t do
    if post[p].st != P_FREE then
      if post[p].epoch = e then n := n + post[p].count; endif;
    endif;
  endfor;
  return n;
end;

function operations(s: slot_t): 0..4;
var
  n: 0..4;
begin
  n := 0;
  for k: stage_t do
    if pipe[k].op = OP_LOOKUP | pipe[k].op = OP_REPLAY then
      if pipe[k].slot = s then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

-- miss at cycle 4 joins, fetches or parks. alloc was sampled in cycle 3,
-- where the design decides
procedure miss(s: slot_t; was_fetch: array [fetch_t] of fetch_r; alloc: boolean;
               was_parked: boolean);
var
  same: boolean;
  done: boolean;
begin
  same := false;
  done := false;
  for f: fetch_t do
    if open_for(slot[s].handle, was_fetch[f]) then
      same := true;
      if alloc | joinable(was_fetch[f]) then
        cover "miss joins an open fetch" true;
        cover "miss joins a fetch that is replaying" was_fetch[f].st = F_REPLAY;
        wait_on(s, f);
        done := true;
      else
        cover "miss parks rather than join a replaying fetch" true;
      endif;
    endif;
  endfor;
  for f: fetch_t do
    if !done & !same & alloc & was_fetch[f].st = F_IDLE then
      if relook != 4 & was_parked then
        error "a new miss takes a fetch engine while a slot is parked";
      endif;
      fetch[f].handle := slot[s].handle;
      for t: slot_t do fetch[f].waiting[t] := false; endfor;
      issue_read(f);
      wait_on(s, f);
      done := true;
    endif;
  endfor;
  if !done then
    if relook = 4 then error "a slot parks twice"; endif;
    cover "miss parks" true;
    cover "miss parks with a fetch engine free"
      exists f: fetch_t do was_fetch[f].st = F_IDLE endexists;
    slot[s].st := S_PARK;
  endif;
end;

-- a faulting entry may replace only another faulting entry
procedure fill_tag(o: op_r; var n: op_r);
var
  done: boolean;
begin
  if exists w: way_t do tag[w].valid & tag[w].handle = o.handle endexists then
    error "fill of a handle that is already cached";
  endif;
  done := false;
  for w: way_t do
    if !done & !tag[w].valid then
      n.way := w;
      done := true;
    endif;
  endfor;
  for w: way_t do
    if !done & (o.data != E_ABSENT | tag[w].bad) then
      n.way := w;
      done := true;
    endif;
  endfor;
  n.cached := done;
  if done then
    tag[n.way].valid := true;
    tag[n.way].handle := o.handle;
    tag[n.way].bad := o.data = E_ABSENT;
  endif;
end;

procedure clock();
var
  was_fetch: array [fetch_t] of fetch_r;
  was_contained: array [rid_t] of boolean;
  was_parked: boolean;
  hold: boolean;
  next: array [stage_t] of op_r;
  done: boolean;
  s: slot_t;
  f: fetch_t;
begin
  was_fetch := fetch;
  was_contained := contained;
  was_parked := exists t: slot_t do slot[t].st = S_PARK endexists;
  for k: stage_t do clear_op(next[k]); endfor;

  -- cycle 4 result
  if pipe[4].op = OP_LOOKUP | pipe[4].op = OP_REPLAY then
    s := pipe[4].slot;
    if slot[s].st != S_PIPE then error "result for a slot that is not in the pipeline"; endif;
    switch pipe[4].result
      case R_FAULT:
        if pipe[4].op = OP_REPLAY then strike(slot[s].rid); endif;
        finish(s);
      case R_DELIVER:
        delivery[slot[s].epoch] := delivery[slot[s].epoch] + 1;
        free_slot(s);
      case R_POST:
        posting(pipe[4].data, slot[s].epoch);
        free_slot(s);
      case R_MISS:
        miss(s, was_fetch, pipe[4].alloc, was_parked);
    endswitch;
  endif;

  -- engines are held for parked slots from their PARK result until their
  -- re-lookup has left cycle 4, except for the re-lookup itself in cycle 3
  hold := relook != 0 | exists t: slot_t do slot[t].st = S_PARK endexists;

  -- cycle 3 checks
  next[4] := pipe[3];
  if pipe[3].op = OP_LOOKUP | pipe[3].op = OP_REPLAY then
    alias o: pipe[3] do
      if o.op = OP_LOOKUP & !o.hit then
        next[4].result := R_MISS;
      elsif o.op = OP_REPLAY & o.failed then
        next[4].result := R_FAULT;
      elsif o.data = E_ABSENT | slot[o.slot].rid != OWNER then
        next[4].result := R_FAULT;
      elsif o.data = E_REMAP then
        next[4].result := R_DELIVER;
      else
        next[4].result := R_POST;
      endif;
      undefine next[4].hit;
      undefine next[4].failed;
      if next[4].result = R_MISS | next[4].result = R_FAULT then
        undefine next[4].data;
      endif;
      if next[4].result = R_MISS then
        next[4].alloc := relook = 3 | !hold;
      endif;
    endalias;
  endif;

  -- cycle 2 ram
  next[3] := pipe[2];
  if pipe[2].op = OP_LOOKUP & pipe[2].hit then
    next[3].data := ram[pipe[2].way];
    undefine next[3].way;
  elsif pipe[2].op = OP_FILL then
    if pipe[2].cached then
      if tag[pipe[2].way].valid then
        ram[pipe[2].way] := pipe[2].data;
      else
        undefine ram[pipe[2].way];
      endif;
    endif;
    clear_op(next[3]);
  endif;

  -- cycle 1 tags, containment, invalidation, flip
  next[2] := pipe[1];
  alias o: pipe[1] do
    switch o.op
      case OP_LOOKUP:
        if slot[o.slot].st != S_PIPE then error "lookup for a slot that is not in the pipeline"; endif;
        if was_contained[slot[o.slot].rid] then
          finish(o.slot);
          clear_op(next[2]);
        else
          next[2].hit := false;
          for w: way_t do
            if tag[w].valid & tag[w].handle = o.handle then
              next[2].hit := true;
              next[2].way := w;
            endif;
          endfor;
          if next[2].hit then use_entry(o.slot); endif;
        endif;
      case OP_REPLAY:
        if slot[o.slot].st != S_PIPE then error "replay for a slot that is not in the pipeline"; endif;
        if was_contained[slot[o.slot].rid] then
          cover "contained replay dropped" true;
          finish(o.slot);
          clear_op(next[2]);
        elsif fetch[o.fetch].stale then
          -- stale is tested here and not at entry, because an invalidation
          -- one stage ahead marks it in the cycle the replay is granted
          cover "replay sent back by a stale mark" true;
          wait_on(o.slot, o.fetch);
          clear_op(next[2]);
        else
          if o.removed then
            error "replay carries an entry that an invalidation ahead of it removed";
          endif;
          use_entry(o.slot);
        endif;
      case OP_FILL:
        if fetch[o.fetch].st != F_FILLING then error "fill for a fetch that is not filling"; endif;
        if fetch[o.fetch].stale then
          cover "fill dropped by a stale mark" true;
          fetch[o.fetch].st := F_FILL;
          clear_op(next[2]);
        else
          if o.removed then
            error "fill of an entry that an invalidation ahead of it removed";
          endif;
          fetch[o.fetch].st := F_REPLAY;
          fill_tag(o, next[2]);
        endif;
      case OP_INVALIDATE:
        for w: way_t do
          if tag[w].valid & (o.every | tag[w].handle = o.handle) then
            tag[w].valid := false;
            undefine tag[w].handle;
            undefine tag[w].bad;
            undefine ram[w];
          endif;
        endfor;
        for g: fetch_t do
          if fetch[g].st != F_IDLE & (o.every | fetch[g].handle = o.handle) then
            cover "stale mark after the fill with replays left"
              fetch[g].st = F_REPLAY & exists t: slot_t do fetch[g].waiting[t] endexists;
            fetch[g].stale := true;
            fetch[g].removed := true;
          endif;
        endfor;
      case OP_FLIP:
        epoch := 1 - epoch;
    endswitch;
  endalias;

  if next[2].op = OP_LOOKUP | next[2].op = OP_REPLAY then
    undefine next[2].handle;
    undefine next[2].fetch;
    undefine next[2].removed;
  elsif next[2].op = OP_INVALIDATE | next[2].op = OP_FLIP then
    clear_op(next[2]);
  endif;

  -- cycle 0 entry arbiter
  if relook = 4 then
    relook := 0;
  elsif relook != 0 then
    relook := relook + 1;
  endif;

  switch input.grant
    case G_COMMAND:
      if command = C_INVALIDATE then
        next[1].op := OP_INVALIDATE;
        next[1].every := every;
        if !every then next[1].handle := changed; endif;
        command := C_IDLE;
        undefine every;
      else
        next[1].op := OP_FLIP;
        old_epoch := epoch;
        command := C_DRAIN;
      endif;
    case G_FILL:
      f := input.fetch;
      next[1].op := OP_FILL;
      next[1].fetch := f;
      next[1].handle := fetch[f].handle;
      next[1].data := fetch[f].data;
      next[1].removed := fetch[f].removed;
      fetch[f].st := F_FILLING;
    case G_REPLAY:
      s := input.slot;
      f := slot[s].fetch;
      cover "replay held back for a slot that waits longer"
        exists t: slot_t do exists u: slot_t do
          fetch[f].waiting[t] & fetch[f].waiting[u] & slot[t].passed[u]
        endexists endexists;
      fetch[f].waiting[s] := false;
      for t: slot_t do
        if fetch[f].waiting[t] then slot[t].passed[s] := true; endif;
      endfor;
      slot[s].st := S_PIPE;
      undefine slot[s].fetch;
      undefine slot[s].passed;
      next[1].op := OP_REPLAY;
      next[1].slot := s;
      next[1].fetch := f;
      next[1].handle := slot[s].handle;
      next[1].failed := fetch[f].failed;
      if !fetch[f].failed then next[1].data := fetch[f].data; endif;
      next[1].removed := fetch[f].removed;
    case G_RELOOKUP:
      s := input.slot;
      relook := 1;
      slot[s].st := S_PIPE;
      next[1].op := OP_LOOKUP;
      next[1].slot := s;
      next[1].handle := slot[s].handle;
    case G_NEW:
      done := false;
      for t: slot_t do
        if !done & slot[t].st = S_FREE then
          s := t;
          done := true;
        endif;
      endfor;
      slot[s].st := S_PIPE;
      slot[s].rid := input.rid;
      slot[s].handle := input.handle;
      slot[s].used := false;
      budget := budget - 1;
      accepted := accepted + 1;
      next[1].op := OP_LOOKUP;
      next[1].slot := s;
      next[1].handle := input.handle;
  endswitch;

  -- fetch engines close or read again
  -- a replay on its way to cycle 1 must still see the stale bit, so the
  -- read waits for it
  for g: fetch_t do
    if (fetch[g].st = F_FILL | fetch[g].st = F_REPLAY) &
       !(next[1].op = OP_REPLAY & next[1].fetch = g) then
      if !exists t: slot_t do fetch[g].waiting[t] endexists then
        free_fetch(g);
      elsif fetch[g].stale then
        issue_read(g);
      endif;
    endif;
  endfor;

  pipe := next;
end;

startstate
begin
  memory[0] := E_POST_A;
  memory[1] := E_REMAP;
  for w: way_t do
    tag[w].valid := false;
    undefine tag[w].handle;
    undefine tag[w].bad;
    undefine ram[w];
  endfor;
  for k: stage_t do clear_op(pipe[k]); endfor;
  for s: slot_t do free_slot(s); endfor;
  for f: fetch_t do
    free_fetch(f);
    read[f].out := false;
    undefine read[f].sample;
  endfor;
  relook := 0;
  for p: post_t do free_post(p); endfor;
  for e: epoch_t do
    delivery[e] := 0;
    inflight[e] := 0;
  endfor;
  epoch := 0;
  for r: rid_t do
    strikes[r] := 0;
    contained[r] := false;
    containment_logs[r] := 0;
  endfor;
  command := C_IDLE;
  undefine every;
  undefine old_epoch;
  program := 0;
  undefine changed;
  undefine dead;
  freed := false;
  budget := NMSI;
  accepted := 0;
  ended := 0;
  undefine input;
end;

-- clocks, one per arbiter decision
rule "clock"
  moving() & winner() = G_NONE
==>
begin
  input.grant := G_NONE;
  clock();
  undefine input;
end;

rule "clock with a command"
  winner() = G_COMMAND
==>
begin
  input.grant := G_COMMAND;
  clock();
  undefine input;
end;

ruleset f: fetch_t do
  rule "clock with a fill"
    winner() = G_FILL & fill_ready(f)
  ==>
  begin
    input.grant := G_FILL;
    input.fetch := f;
    clock();
    undefine input;
  end;
endruleset;

ruleset s: slot_t do
  rule "clock with a replay"
    winner() = G_REPLAY & replay_ready(s)
  ==>
  begin
    input.grant := G_REPLAY;
    input.slot := s;
    clock();
    undefine input;
  end;

  rule "clock with a re-lookup"
    winner() = G_RELOOKUP & slot[s].st = S_PARK
  ==>
  begin
    input.grant := G_RELOOKUP;
    input.slot := s;
    clock();
    undefine input;
  end;
endruleset;

ruleset r: rid_t; h: handle_t do
  rule "clock with an interrupt"
    winner() = G_NONE & budget > 0 & exists s: slot_t do slot[s].st = S_FREE endexists
  ==>
  begin
    input.grant := G_NEW;
    input.rid := r;
    input.handle := h;
    clock();
    undefine input;
  end;
endruleset;

-- memory reads, either value when the entry changed under the read
ruleset f: fetch_t; latest: boolean; failing: boolean do
  rule "entry read returns"
    read[f].out & (!latest | read[f].sample != memory[fetch[f].handle]) & !(latest & failing)
  ==>
  var
    value: entry_t;
  begin
    if fetch[f].st != F_READ then error "entry read response for a fetch that is not reading"; endif;
    if latest then value := memory[fetch[f].handle]; else value := read[f].sample; endif;
    read[f].out := false;
    undefine read[f].sample;
    if fetch[f].stale then
      issue_read(f);
    elsif failing then
      cover "read error shared by coalesced slots"
        exists t: slot_t do exists u: slot_t do
          t != u & fetch[f].waiting[t] & fetch[f].waiting[u]
        endexists endexists;
      fetch[f].st := F_REPLAY;
      fetch[f].failed := true;
    else
      fetch[f].st := F_FILL;
      fetch[f].failed := false;
      fetch[f].data := value;
    endif;
  end;
endruleset;

-- posting engines
ruleset p: post_t do
  rule "first atomic issued"
    post[p].st = P_WAIT &
    !exists q: post_t do
      q != p & (post[q].st = P_FIRST | post[q].st = P_SECOND) &
      post[q].descriptor = post[p].descriptor
    endexists
  ==>
  begin
    if freed & post[p].descriptor = dead then
      error "atomic issued to a descriptor freed after a completion wait";
    endif;
    post[p].st := P_FIRST;
  end;

  rule "first atomic response"
    post[p].st = P_FIRST
  ==>
  begin
    if freed & post[p].descriptor = dead then
      error "second atomic issued to a descriptor freed after a completion wait";
    endif;
    post[p].st := P_SECOND;
  end;

  rule "second atomic response"
    post[p].st = P_SECOND
  ==>
  begin
    cover "completion wait waits for a posting to the old descriptor"
      command = C_DRAIN & post[p].descriptor = dead & post[p].epoch = old_epoch;
    inflight[post[p].epoch] := inflight[post[p].epoch] - post[p].count;
    ended := ended + post[p].count;
    free_post(p);
  end;
endruleset;

-- interrupt port
ruleset e: epoch_t do
  rule "delivery handshake"
    delivery[e] > 0
  ==>
  begin
    if freed & dead = E_REMAP then
      error "delivery uses an entry invalidated before a finished completion wait";
    endif;
    delivery[e] := delivery[e] - 1;
    inflight[e] := inflight[e] - 1;
    ended := ended + 1;
  end;
endruleset;

-- containment window and release
rule "window end"
  exists r: rid_t do strikes[r] > 0 & strikes[r] < THRESHOLD endexists
==>
begin
  for r: rid_t do
    if strikes[r] < THRESHOLD then strikes[r] := 0; endif;
  endfor;
end;

ruleset r: rid_t do
  rule "release device"
    contained[r]
  ==>
  begin
    contained[r] := false;
    strikes[r] := 0;
    containment_logs[r] := 0;
  end;
endruleset;

-- software change, invalidation and completion wait
ruleset h: handle_t; v: entry_t do
  rule "entry change"
    program = 0 & ((h = 0 & v = E_POST_B) | (h = 1 & v = E_ABSENT))
  ==>
  begin
    dead := memory[h];
    changed := h;
    memory[h] := v;
    program := 1;
  end;
endruleset;

ruleset all: boolean do
  rule "invalidation queued"
    program = 1 & command = C_IDLE
  ==>
  begin
    every := all;
    command := C_INVALIDATE;
    program := 2;
  end;
endruleset;

rule "completion wait queued"
  program = 2 & command = C_IDLE
==>
begin
  command := C_FLIP;
  program := 3;
end;

rule "completion wait finishes"
  command = C_DRAIN & epoch != old_epoch & inflight[old_epoch] = 0
==>
begin
  command := C_IDLE;
  undefine old_epoch;
  freed := true;
end;

rule "scenario complete"
  freed & budget = 0 & quiet()
==>
begin
end;

invariant "nothing holds an entry invalidated before a finished completion wait"
  freed ->
    (forall w: way_t do
       !(tag[w].valid & tag[w].handle = changed &
         !(pipe[2].op = OP_FILL & pipe[2].cached & pipe[2].way = w) & ram[w] = dead)
     endforall &
     forall k: stage_t do
       !((pipe[k].op = OP_REPLAY | (pipe[k].op = OP_FILL & k <= 2) |
          (pipe[k].op = OP_LOOKUP & k >= 3)) & !isundefined(pipe[k].data) &
         pipe[k].data = dead)
     endforall &
     forall f: fetch_t do
       !((fetch[f].st = F_FILL | fetch[f].st = F_FILLING | fetch[f].st = F_REPLAY) &
         !fetch[f].stale & !isundefined(fetch[f].data) & fetch[f].data = dead)
     endforall &
     forall p: post_t do post[p].st = P_FREE | post[p].descriptor != dead endforall &
     (dead = E_REMAP -> delivery[0] = 0 & delivery[1] = 0));

invariant "every accepted interrupt is counted once"
  accepted = ended + live();

invariant "epoch counts match the interrupts that used an entry"
  forall e: epoch_t do inflight[e] = using(e) endforall;

invariant "a waiting slot is on exactly its fetch's list"
  forall s: slot_t do forall f: fetch_t do
    fetch[f].waiting[s] = (slot[s].st = S_WAIT & slot[s].fetch = f)
  endforall endforall;

invariant "a slot in the pipeline has exactly one operation"
  forall s: slot_t do
    (slot[s].st = S_PIPE) = (operations(s) = 1)
  endforall;

invariant "one open fetch per handle"
  forall f: fetch_t do forall g: fetch_t do
    (f != g & fetch[f].st != F_IDLE & fetch[g].st != F_IDLE) -> fetch[f].handle != fetch[g].handle
  endforall endforall;

invariant "one containment fault per containment"
  forall r: rid_t do containment_logs[r] <= 1 endforall;

liveness "every interrupt ends and every engine frees"
  quiet();
