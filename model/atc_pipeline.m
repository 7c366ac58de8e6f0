const
  NSLOT: 2;
  NTRQ: 2;
  NPAGE: 2;
  NWAY: 2;
  NQUEUE: 1;
  NREQUEST: 3;
  NINVAL: 2;

type
  slot_t: scalarset(NSLOT);
  trq_t: scalarset(NTRQ);
  page_t: scalarset(NPAGE);
  way_t: 0..NWAY-1;
  queue_t: 0..NQUEUE-1;
  stage_t: 1..3;
  epoch_t: 0..1;
  version_t: 0..NINVAL;
  op_t: enum {OP_NONE, OP_LOOKUP, OP_REPLAY, OP_FILL, OP_SCAN};
  slot_state_t: enum {S_FREE, S_PIPE, S_PARK, S_WAIT, S_HOLD, S_ABORT, S_RETRY, S_READ};
  trq_state_t: enum {T_FREE, T_ASKED, T_DONE, T_OFF};
  fill_state_t: enum {F_NONE, F_PIPE, F_PASSED};
  queue_state_t: enum {Q_FREE, Q_WAIT, Q_SCAN, Q_ISSUED, Q_DRAIN};
  overflow_t: enum {O_NONE, O_PENDING, O_ISSUED};
  batch_t: enum {B_NONE, B_SCAN, B_FLIP};
  grant_t: enum {G_NONE, G_FILL, G_SCAN, G_REPLAY, G_RELOOKUP, G_NEW};

  -- version is a checker field: the host's mapping of the page counts up at
  -- every invalidation it sends
  way_r: record
    valid: boolean;
    page: page_t;
    write: boolean;
    version: version_t;
  end;

  op_r: record
    op: op_t;
    slot: slot_t;
    trq: trq_t;
    hit: boolean;
    version: version_t;
    epoch: epoch_t;
    way: way_t;
    dropped: boolean;
    page: page_t;
    every: boolean;
    matched: array [way_t] of boolean;
    last: boolean;
  end;

  slot_r: record
    st: slot_state_t;
    write: boolean;
    page: page_t;
    trq: trq_t;
    version: version_t;
    epoch: epoch_t;
    after: array [slot_t] of boolean;
  end;

  trq_r: record
    st: trq_state_t;
    page: page_t;
    write: boolean;
    stale: boolean;
    answered: boolean;
    success: boolean;
    version: version_t;
    fill: fill_state_t;
    waiting: array [slot_t] of boolean;
  end;

  queue_r: record
    st: queue_state_t;
    page: page_t;
  end;

var
  host: array [page_t] of version_t;
  done: array [page_t] of version_t;
  cache: array [way_t] of way_r;
  victim: way_t;
  pipe: array [stage_t] of op_r;
  slot: array [slot_t] of slot_r;
  trq: array [trq_t] of trq_r;
  queue: array [queue_t] of queue_r;
  overflow_next: boolean;
  overflow_scan: overflow_t;
  overflow_drain: boolean;
  batch: batch_t;
  floor_scan: array [page_t] of version_t;
  floor_drain: array [page_t] of version_t;
  epoch: epoch_t;
  draining: boolean;
  hold: boolean;
  requests: 0..NREQUEST;
  invalidations: 0..NINVAL;
  input: record
    grant: grant_t;
    slot: slot_t;
    trq: trq_t;
    write: boolean;
    page: page_t;
  end;

procedure clear_op(var o: op_r);
begin
  o.op := OP_NONE;
  undefine o.slot;
  undefine o.trq;
  undefine o.hit;
  undefine o.version;
  undefine o.epoch;
  undefine o.way;
  undefine o.dropped;
  undefine o.page;
  undefine o.every;
  undefine o.matched;
  undefine o.last;
end;

procedure clear_way(w: way_t);
begin
  cache[w].valid := false;
  undefine cache[w].page;
  undefine cache[w].write;
  undefine cache[w].version;
end;

procedure free_slot(s: slot_t);
begin
  slot[s].st := S_FREE;
  undefine slot[s].write;
  undefine slot[s].page;
  undefine slot[s].trq;
  undefine slot[s].version;
  undefine slot[s].epoch;
  for t: slot_t do slot[s].after[t] := false; endfor;
end;

procedure free_trq(t: trq_t);
begin
  trq[t].st := T_FREE;
  undefine trq[t].page;
  undefine trq[t].write;
  undefine trq[t].stale;
  undefine trq[t].answered;
  undefine trq[t].success;
  undefine trq[t].version;
  undefine trq[t].fill;
  for s: slot_t do trq[t].waiting[s] := false; endfor;
end;

procedure ask(t: trq_t);
begin
  trq[t].st := T_ASKED;
  trq[t].stale := false;
  trq[t].answered := false;
  undefine trq[t].success;
  undefine trq[t].version;
  undefine trq[t].fill;
end;

-- stream order
function free_to_leave(s: slot_t): boolean;
begin
  return forall t: slot_t do !slot[s].after[t] endforall;
end;

function in_streams(s: slot_t): boolean;
begin
  return slot[s].st != S_FREE & slot[s].st != S_READ;
end;

procedure leave(s: slot_t);
begin
  for t: slot_t do slot[t].after[s] := false; endfor;
end;

-- invalidation bookkeeping
function pending(): boolean;
begin
  return overflow_next | overflow_scan != O_NONE | overflow_drain |
         exists q: queue_t do queue[q].st != Q_FREE endexists;
end;

function scan_pending(): boolean;
begin
  return batch = B_SCAN &
         (overflow_scan = O_PENDING |
          exists q: queue_t do queue[q].st = Q_SCAN endexists);
end;

-- hits in cycles 2 and 3 carry the epoch they took in cycle 1
function drained(): boolean;
begin
  return forall s: slot_t do
           !((slot[s].st = S_HOLD | slot[s].st = S_READ) & slot[s].epoch != epoch)
         endforall &
         forall k: stage_t do
           !(k >= 2 & (pipe[k].op = OP_LOOKUP | pipe[k].op = OP_REPLAY) &
             pipe[k].hit & pipe[k].epoch != epoch)
         endforall;
end;

-- arbiter candidates
function fill_ready(t: trq_t): boolean;
begin
  return trq[t].st = T_DONE & trq[t].fill = F_NONE & !trq[t].stale;
end;

function replay_ready(s: slot_t): boolean;
begin
  return slot[s].st = S_WAIT & trq[slot[s].trq].st = T_DONE &
         !trq[slot[s].trq].stale & trq[slot[s].trq].fill != F_NONE;
end;

-- a request that gave up its translation is looked up again once it heads
-- its streams
function relookup_ready(s: slot_t): boolean;
begin
  return slot[s].st = S_PARK | (slot[s].st = S_RETRY & free_to_leave(s));
end;

function winner(offer: boolean): grant_t;
var
  after_fill: boolean;
  lookups: boolean;
begin
  if pipe[2].op = OP_FILL then return G_NONE; endif;
  after_fill := pipe[1].op = OP_FILL;
  lookups := offer | exists s: slot_t do replay_ready(s) | relookup_ready(s) endexists;
  if !after_fill & exists t: trq_t do fill_ready(t) endexists then return G_FILL; endif;
  if !after_fill & scan_pending() & !(pipe[1].op = OP_SCAN & lookups) then
    return G_SCAN;
  endif;
  if exists s: slot_t do replay_ready(s) endexists then return G_REPLAY; endif;
  if exists s: slot_t do relookup_ready(s) endexists then return G_RELOOKUP; endif;
  if offer then return G_NEW; endif;
  return G_NONE;
end;

function trq_settles(t: trq_t; entering: boolean): boolean;
begin
  return trq[t].st = T_DONE & trq[t].fill != F_PIPE & !entering &
         (trq[t].stale | !exists s: slot_t do trq[t].waiting[s] endexists);
end;

function moving(): boolean;
begin
  return exists k: stage_t do pipe[k].op != OP_NONE endexists |
         exists t: trq_t do trq_settles(t, false) endexists |
         (batch = B_NONE & (overflow_next |
                            exists q: queue_t do queue[q].st = Q_WAIT endexists)) |
         (batch = B_FLIP & !draining);
end;

function quiet(): boolean;
begin
  return forall s: slot_t do slot[s].st = S_FREE endforall &
         forall t: trq_t do trq[t].st = T_FREE | trq[t].st = T_OFF endforall &
         forall k: stage_t do pipe[k].op = OP_NONE endforall &
         !pending() & batch = B_NONE & !draining;
end;

-- result to the slot in cycle 3
procedure result(s: slot_t; v: version_t; e: epoch_t);
begin
  -- an operation that was past cycle 1 at the flip escaped its give-up, so
  -- it gives up here
  if e != epoch & !free_to_leave(s) then
    cover "result of the old epoch gives up after the flip" true;
    slot[s].st := S_RETRY;
  else
    slot[s].st := S_HOLD;
    slot[s].version := v;
    slot[s].epoch := e;
  endif;
end;

procedure miss(s: slot_t);
var
  done_here: boolean;
begin
  done_here := false;
  for t: trq_t do
    if !done_here & trq[t].st = T_ASKED & !trq[t].stale & trq[t].page = slot[s].page &
       trq[t].write = slot[s].write then
      trq[t].waiting[s] := true;
      slot[s].st := S_WAIT;
      slot[s].trq := t;
      done_here := true;
    endif;
  endfor;
  for t: trq_t do
    if !done_here & trq[t].st = T_FREE then
      cover "miss takes a second slot for its page"
        exists u: trq_t do
          (trq[u].st = T_ASKED | trq[u].st = T_DONE) & trq[u].page = slot[s].page &
          trq[u].write = slot[s].write
        endexists;
      trq[t].page := slot[s].page;
      trq[t].write := slot[s].write;
      ask(t);
      trq[t].waiting[s] := true;
      slot[s].st := S_WAIT;
      slot[s].trq := t;
      done_here := true;
    endif;
  endfor;
  if !done_here then
    cover "miss parks" true;
    slot[s].st := S_PARK;
  endif;
end;

procedure flip();
var
  old: epoch_t;
begin
  old := epoch;
  epoch := 1 - epoch;
  draining := true;
  batch := B_NONE;
  for q: queue_t do
    if queue[q].st = Q_ISSUED then queue[q].st := Q_DRAIN; endif;
  endfor;
  overflow_drain := overflow_scan != O_NONE;
  overflow_scan := O_NONE;
  floor_drain := floor_scan;
  for p: page_t do floor_scan[p] := 0; endfor;

  -- give-up
  for s: slot_t do
    if slot[s].st = S_HOLD & slot[s].epoch = old & !free_to_leave(s) then
      cover "request gives up its translation at the flip" true;
      slot[s].st := S_RETRY;
      undefine slot[s].version;
      undefine slot[s].epoch;
    endif;
  endfor;
end;

procedure form_batch();
var
  touched: array [page_t] of boolean;
begin
  for p: page_t do touched[p] := overflow_next; endfor;
  for q: queue_t do
    if queue[q].st = Q_WAIT then
      queue[q].st := Q_SCAN;
      touched[queue[q].page] := true;
    endif;
  endfor;
  if overflow_next then
    overflow_scan := O_PENDING;
    overflow_next := false;
  endif;
  for p: page_t do
    if touched[p] then floor_scan[p] := host[p]; else floor_scan[p] := 0; endif;
  endfor;
  batch := B_SCAN;
end;

procedure clock();
var
  was_trq: array [trq_t] of trq_r;
  was_cache: array [way_t] of way_r;
  next: array [stage_t] of op_r;
  found: boolean;
  s: slot_t;
  t: trq_t;
  w: way_t;
begin
  was_trq := trq;
  was_cache := cache;
  for k: stage_t do clear_op(next[k]); endfor;

  -- cycle 3
  alias o: pipe[3] do
    switch o.op
      case OP_LOOKUP, OP_REPLAY:
        if slot[o.slot].st != S_PIPE then error "result for a slot that is not in the pipeline"; endif;
        if o.hit then
          result(o.slot, o.version, o.epoch);
        else
          miss(o.slot);
        endif;
      case OP_FILL:
        alias f: was_trq[o.trq] do
          if !o.dropped & !f.stale then
            if o.version < done[f.page] then
              error "a completion that a finished invalidation passed fills the cache";
            endif;
            if cache[o.way].valid & cache[o.way].page != f.page then
              victim := (o.way + 1) % NWAY;
            endif;
            cache[o.way].valid := true;
            cache[o.way].page := f.page;
            cache[o.way].write := f.write;
            cache[o.way].version := o.version;
          else
            cover "fill stopped by its stale bit in cycle 3" !o.dropped;
          endif;
        endalias;
        trq[o.trq].fill := F_PASSED;
    endswitch;
  endalias;

  -- cycle 2
  next[3] := pipe[2];
  alias o: pipe[2] do
    if o.op = OP_SCAN then
      for v: way_t do
        if o.matched[v] then clear_way(v); endif;
      endfor;
      for u: trq_t do
        if (was_trq[u].st = T_ASKED | was_trq[u].st = T_DONE) & (o.every | was_trq[u].page = o.page) then
          cover "stale mark between a fill and its replays"
            was_trq[u].st = T_DONE & was_trq[u].fill != F_NONE &
            exists r: slot_t do was_trq[u].waiting[r] endexists;
          cover "stale mark with the completion on its way"
            was_trq[u].st = T_ASKED & was_trq[u].answered;
          trq[u].stale := true;
        endif;
      endfor;
      if o.last then batch := B_FLIP; endif;
      clear_op(next[3]);
    endif;
  endalias;

  -- cycle 1
  next[2] := pipe[1];
  alias o: pipe[1] do
    switch o.op
      case OP_LOOKUP:
        s := o.slot;
        next[2].hit := false;
        for v: way_t do
          if was_cache[v].valid & was_cache[v].page = slot[s].page &
             (!slot[s].write | was_cache[v].write) then
            next[2].hit := true;
            next[2].version := was_cache[v].version;
            next[2].epoch := epoch;
          endif;
        endfor;
      case OP_REPLAY:
        s := o.slot;
        if was_trq[o.trq].stale then
          cover "replay finds its slot stale" true;
          slot[s].st := S_WAIT;
          slot[s].trq := o.trq;
          trq[o.trq].waiting[s] := true;
          clear_op(next[2]);
        else
          next[2].epoch := epoch;
          undefine next[2].trq;
        endif;
      case OP_FILL:
        -- a dropped fill still holds its hole
        next[2].dropped := was_trq[o.trq].stale;
        if !next[2].dropped then
          found := false;
          for v: way_t do
            if !found & was_cache[v].valid & was_cache[v].page = was_trq[o.trq].page then
              next[2].way := v;
              found := true;
            endif;
          endfor;
          for v: way_t do
            if !found & !was_cache[v].valid then
              next[2].way := v;
              found := true;
            endif;
          endfor;
          if !found then next[2].way := victim; endif;
        endif;
      case OP_SCAN:
        for v: way_t do
          next[2].matched[v] := was_cache[v].valid &
                              (o.every | was_cache[v].page = o.page);
        endfor;
    endswitch;
  endalias;

  -- cycle 0, entry arbiter
  switch input.grant
    case G_FILL:
      t := input.trq;
      next[1].op := OP_FILL;
      next[1].trq := t;
      next[1].version := trq[t].version;
      trq[t].fill := F_PIPE;
    case G_SCAN:
      next[1].op := OP_SCAN;
      found := false;
      for q: queue_t do
        if !found & queue[q].st = Q_SCAN then
          queue[q].st := Q_ISSUED;
          next[1].page := queue[q].page;
          next[1].every := false;
          found := true;
        endif;
      endfor;
      if !found then
        overflow_scan := O_ISSUED;
        next[1].every := true;
      endif;
      next[1].last := !scan_pending();
    case G_REPLAY:
      s := input.slot;
      t := slot[s].trq;
      trq[t].waiting[s] := false;
      slot[s].st := S_PIPE;
      undefine slot[s].trq;
      next[1].op := OP_REPLAY;
      next[1].slot := s;
      next[1].trq := t;
      next[1].hit := true;
      next[1].version := trq[t].version;
    case G_RELOOKUP:
      s := input.slot;
      slot[s].st := S_PIPE;
      next[1].op := OP_LOOKUP;
      next[1].slot := s;
    case G_NEW:
      s := input.slot;
      for u: slot_t do
        slot[s].after[u] := in_streams(u) & (slot[u].write | !input.write);
      endfor;
      slot[s].st := S_PIPE;
      slot[s].write := input.write;
      slot[s].page := input.page;
      requests := requests - 1;
      next[1].op := OP_LOOKUP;
      next[1].slot := s;
  endswitch;

  -- translation slots ask again or close once no fill or replay can still
  -- read their stale bit
  for u: trq_t do
    if trq_settles(u, next[1].op = OP_REPLAY & next[1].trq = u) then
      if !exists r: slot_t do trq[u].waiting[r] endexists then
        free_trq(u);
      else
        cover "stale slot asks again after its fill" trq[u].fill = F_PASSED;
        ask(u);
      endif;
    endif;
  endfor;

  -- flip, then the next batch
  if batch = B_FLIP & !draining then
    flip();
  endif;
  if batch = B_NONE &
     (overflow_next | exists q: queue_t do queue[q].st = Q_WAIT endexists) then
    form_batch();
  endif;

  pipe := next;
end;

-- one start state per host behaviour, and each with a translation slot
-- switched off, so that two request slots can find no translation slot free
ruleset h: boolean; narrow: boolean do
  startstate
  var
    off: boolean;
  begin
    for p: page_t do
      host[p] := 0;
      done[p] := 0;
      floor_scan[p] := 0;
      floor_drain[p] := 0;
    endfor;
    for w: way_t do clear_way(w); endfor;
    victim := 0;
    for k: stage_t do clear_op(pipe[k]); endfor;
    for s: slot_t do free_slot(s); endfor;
    off := narrow;
    for t: trq_t do
      free_trq(t);
      if off then
        trq[t].st := T_OFF;
        off := false;
      endif;
    endfor;
    for q: queue_t do
      queue[q].st := Q_FREE;
      undefine queue[q].page;
    endfor;
    overflow_next := false;
    overflow_scan := O_NONE;
    overflow_drain := false;
    batch := B_NONE;
    epoch := 0;
    draining := false;
    hold := h;
    requests := NREQUEST;
    invalidations := NINVAL;
    undefine input;
  end;
endruleset;

-- clocks, one per arbiter decision
rule "clock"
  moving() & winner(false) = G_NONE
==>
begin
  input.grant := G_NONE;
  clock();
  undefine input;
end;

rule "clock with a scan"
  winner(false) = G_SCAN
==>
begin
  input.grant := G_SCAN;
  clock();
  undefine input;
end;

ruleset t: trq_t do
  rule "clock with a fill"
    winner(false) = G_FILL & fill_ready(t)
  ==>
  begin
    input.grant := G_FILL;
    input.trq := t;
    clock();
    undefine input;
  end;
endruleset;

ruleset s: slot_t do
  rule "clock with a replay"
    winner(false) = G_REPLAY & replay_ready(s)
  ==>
  begin
    input.grant := G_REPLAY;
    input.slot := s;
    clock();
    undefine input;
  end;

  rule "clock with a re-lookup"
    winner(false) = G_RELOOKUP & relookup_ready(s)
  ==>
  begin
    input.grant := G_RELOOKUP;
    input.slot := s;
    clock();
    undefine input;
  end;
endruleset;

ruleset s: slot_t; write: boolean; p: page_t do
  rule "clock with a request"
    requests > 0 & slot[s].st = S_FREE & winner(true) = G_NEW
  ==>
  begin
    input.grant := G_NEW;
    input.slot := s;
    input.write := write;
    input.page := p;
    clock();
    undefine input;
  end;
endruleset;

-- host: the mapping changes, then the invalidation is sent and always taken
ruleset p: page_t do
  rule "invalidation"
    invalidations > 0
  ==>
  var
    taken: boolean;
  begin
    host[p] := host[p] + 1;
    invalidations := invalidations - 1;
    taken := false;
    for q: queue_t do
      if !taken & queue[q].st = Q_FREE then
        queue[q].st := Q_WAIT;
        queue[q].page := p;
        taken := true;
      endif;
    endfor;
    if !taken then
      cover "invalidation goes to the overflow vector while a drain waits" draining;
      overflow_next := true;
    endif;
  end;
endruleset;

-- a holding host answers nothing while one of its invalidations is open
ruleset t: trq_t; ok: boolean do
  rule "translation answered"
    trq[t].st = T_ASKED & !trq[t].answered & !(hold & pending())
  ==>
  begin
    trq[t].answered := true;
    trq[t].success := ok;
    if ok then trq[t].version := host[trq[t].page]; endif;
  end;
endruleset;

ruleset t: trq_t do
  rule "translation completion"
    trq[t].st = T_ASKED & trq[t].answered & !(hold & pending())
  ==>
  begin
    if trq[t].stale then
      cover "stale slot discards a completion the invalidation passed"
        trq[t].success & trq[t].version < host[trq[t].page];
      ask(t);
    elsif trq[t].success then
      trq[t].st := T_DONE;
      trq[t].fill := F_NONE;
      undefine trq[t].success;
    else
      for s: slot_t do
        if trq[t].waiting[s] then
          slot[s].st := S_ABORT;
          undefine slot[s].trq;
        endif;
      endfor;
      free_trq(t);
    endif;
  end;
endruleset;

-- request ports
ruleset s: slot_t do
  rule "m_dma handshake"
    slot[s].st = S_HOLD & free_to_leave(s)
  ==>
  begin
    if slot[s].version < done[slot[s].page] then
      error "request forwarded with a translation that a completed invalidation removed";
    endif;
    leave(s);
    if slot[s].write then
      free_slot(s);
    else
      slot[s].st := S_READ;
    endif;
  end;

  rule "m_abort handshake"
    slot[s].st = S_ABORT & free_to_leave(s)
  ==>
  begin
    leave(s);
    free_slot(s);
  end;

  rule "s_cpl"
    slot[s].st = S_READ
  ==>
  begin
    cover "read completion ends a drain" draining & slot[s].epoch != epoch;
    free_slot(s);
  end;
endruleset;

rule "invalidation completion"
  draining & drained()
==>
begin
  for s: slot_t do
    if slot[s].st = S_READ then
      if slot[s].version < floor_drain[slot[s].page] then
        error "completion sent before the s_cpl of a read that used a translation it removed";
      endif;
    endif;
  endfor;
  for p: page_t do
    if floor_drain[p] > done[p] then done[p] := floor_drain[p]; endif;
    floor_drain[p] := 0;
  endfor;
  for q: queue_t do
    if queue[q].st = Q_DRAIN then
      queue[q].st := Q_FREE;
      undefine queue[q].page;
    endif;
  endfor;
  overflow_drain := false;
  draining := false;
end;

rule "scenario complete"
  quiet()
==>
begin
end;

invariant "no cached translation that a completed invalidation removed"
  forall w: way_t do
    cache[w].valid -> cache[w].version >= done[cache[w].page]
  endforall;

invariant "no page cached twice"
  forall v: way_t do forall w: way_t do
    (v != w & cache[v].valid & cache[w].valid) -> cache[v].page != cache[w].page
  endforall endforall;

invariant "a waiting request is on exactly its translation slot's list"
  forall s: slot_t do forall t: trq_t do
    trq[t].waiting[s] = (slot[s].st = S_WAIT & slot[s].trq = t)
  endforall endforall;

invariant "a request in the pipeline has an operation there"
  forall s: slot_t do
    (slot[s].st = S_PIPE) =
      (exists k: stage_t do
         (pipe[k].op = OP_LOOKUP | pipe[k].op = OP_REPLAY) & pipe[k].slot = s
       endexists)
  endforall;

invariant "an asking translation slot has no fill or replay in the pipeline"
  forall t: trq_t do
    trq[t].st = T_ASKED ->
      forall k: stage_t do
        !((pipe[k].op = OP_FILL | (pipe[k].op = OP_REPLAY & k = 1)) & pipe[k].trq = t)
      endforall
  endforall;

-- checked with the holding host only, which sends no completion while an
-- invalidation is open, so every path to quiet completes the invalidations
-- without one. with both hosts the run took about four minutes
liveness "every request, translation slot and invalidation ends"
  !hold | quiet();
