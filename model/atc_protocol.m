const
  NFUNC: 2;
  ACTIVE: 0;
  NREQ: 2;
  NTRQ: 2;
  NPRG: 1;
  NITAG: 2;
  NLINK: 2;
  NASKED: 2;
  NDMA: 2;
  NCHANGE: 2;

type
  func_t: 0..NFUNC-1;
  req_t: scalarset(NREQ);
  tag_t: scalarset(NTRQ);
  itag_t: scalarset(NITAG);
  group_t: 0..NPRG-1;
  link_t: 0..NLINK-1;
  fill_t: 0..NLINK;
  asked_t: 0..NASKED-1;
  version_t: 0..NCHANGE;
  epoch_t: 0..1;
  gen_t: 0..1;
  itags_t: array [itag_t] of boolean;
  perm_t: enum {P_NONE, P_READ, P_WRITE};
  -- unsupported request, completer abort and a malformed completion take
  -- one path in the block
  status_t: enum {S_SUCCESS, S_ERROR, S_CT};
  code_t: enum {C_SUCCESS, C_INVALID, C_FAILURE};
  kind_t: enum {M_CPL, M_DATA, M_INV, M_PRG};
  request_state_t: enum {R_FREE, R_LOOKUP, R_PARK, R_TRANS, R_PAGEWAIT, R_PAGE,
                         R_HIT, R_GAVE_UP, R_ABORT, R_READ};
  slot_state_t: enum {T_FREE, T_SENT, T_LATE, T_REPLAY};

  -- follow lists the earlier requests of the function that this one must
  -- leave after
  request_r: record
    st: request_state_t;
    func: func_t;
    write: boolean;
    follow: array [req_t] of boolean;
    paged: boolean;
    tag: tag_t;
    group: group_t;
    version: version_t;
    epoch: epoch_t;
    served: boolean;
  end;

  slot_r: record
    st: slot_state_t;
    func: func_t;
    nowrite: boolean;
    stale: boolean;
    joins: boolean;
    version: version_t;
    perm: perm_t;
  end;

  group_r: record
    open: boolean;
    func: func_t;
    write: boolean;
    gen: gen_t;
  end;

  entry_r: record
    valid: boolean;
    version: version_t;
    perm: perm_t;
  end;

  -- stray and late are checker fields. stray marks a message that answers
  -- no request, late a page response whose group has timed out
  message_r: record
    kind: kind_t;
    func: func_t;
    stray: boolean;
    tag: tag_t;
    status: status_t;
    version: version_t;
    perm: perm_t;
    req: req_t;
    itag: itag_t;
    gen: gen_t;
    code: code_t;
    same_pasid: boolean;
    late: boolean;
  end;

  question_r: record
    valid: boolean;
    func: func_t;
  end;

  page_request_r: record
    valid: boolean;
    func: func_t;
    gen: gen_t;
    late: boolean;
  end;

  invalidation_r: record
    busy: boolean;
    func: func_t;
    below: version_t;
  end;

var
  -- endpoint
  entry: array [func_t] of entry_r;
  request: array [req_t] of request_r;
  slot: array [tag_t] of slot_r;
  group: array [group_t] of group_r;
  stopped: array [func_t] of boolean;
  epoch: epoch_t;
  scanned: array [func_t] of itags_t;
  draining: array [func_t] of itags_t;

  -- link from the host, in send order
  link: array [link_t] of message_r;
  used: fill_t;

  -- host
  table: array [func_t] of entry_r;
  question: array [tag_t] of question_r;
  asked: array [asked_t] of page_request_r;
  invalidation: array [itag_t] of invalidation_r;
  -- versions below this one have had their invalidation completion
  reclaimed: array [func_t] of version_t;

  -- scenario
  dma_left: 0..NDMA;
  changes_left: 0..NCHANGE;
  strays_left: 0..1;
  clears_left: 0..1;
  resets_left: 0..1;

function allows(write: boolean; p: perm_t): boolean;
begin
  return p = P_WRITE | (!write & p = P_READ);
end;

function posted(k: kind_t): boolean;
begin
  return k = M_INV | k = M_PRG;
end;

function holds(r: req_t): boolean;
begin
  return request[r].st = R_HIT | request[r].st = R_READ;
end;

function free_to_leave(r: req_t): boolean;
begin
  return !exists q: req_t do request[r].follow[q] endexists;
end;

function waits_on(r: req_t; t: tag_t): boolean;
begin
  return request[r].st = R_TRANS & request[r].tag = t;
end;

function waits_on_group(r: req_t; g: group_t): boolean;
begin
  return request[r].st = R_PAGE & request[r].group = g;
end;

function joinable(t: tag_t; f: func_t; nowrite: boolean): boolean;
begin
  return (slot[t].st = T_SENT | slot[t].st = T_REPLAY) &
         slot[t].func = f & slot[t].nowrite = nowrite &
         !slot[t].stale & slot[t].joins;
end;

function group_joinable(g: group_t; f: func_t; write: boolean): boolean;
begin
  return group[g].open & group[g].func = f & (group[g].write | !write);
end;

function any(v: itags_t): boolean;
begin
  return exists i: itag_t do v[i] endexists;
end;

function draining_any(): boolean;
begin
  return exists f: func_t do any(draining[f]) endexists;
end;

-- a translation request is outstanding until its completion reaches the block
function outstanding(t: tag_t): boolean;
begin
  return question[t].valid |
         exists i: link_t do
           i < used & link[i].kind = M_CPL & !link[i].stray & link[i].tag = t
         endexists;
end;

function response_pending(f: func_t): boolean;
begin
  return (exists a: asked_t do asked[a].valid & asked[a].func = f endexists) |
         exists i: link_t do
           i < used & link[i].kind = M_PRG & !link[i].stray & link[i].func = f
         endexists;
end;

procedure clear_message(var m: message_r);
begin
  undefine m;
end;

procedure push(m: message_r);
begin
  if used = NLINK then error "link overflow"; endif;
  link[used] := m;
  used := used + 1;
end;

procedure pop(i: link_t);
begin
  for j: link_t do
    if j >= i & j + 1 < used then link[j] := link[j + 1]; endif;
  endfor;
  used := used - 1;
  clear_message(link[used]);
end;

-- requests
procedure free_request(r: req_t);
begin
  request[r].st := R_FREE;
  undefine request[r].func;
  undefine request[r].write;
  undefine request[r].paged;
  undefine request[r].tag;
  undefine request[r].group;
  undefine request[r].version;
  undefine request[r].epoch;
  undefine request[r].served;
  for q: req_t do
    request[r].follow[q] := false;
    request[q].follow[r] := false;
  endfor;
end;

procedure leave(r: req_t);
begin
  for q: req_t do request[q].follow[r] := false; endfor;
end;

procedure park(r: req_t; s: request_state_t);
begin
  request[r].st := s;
  undefine request[r].tag;
  undefine request[r].group;
  undefine request[r].version;
  undefine request[r].epoch;
  undefine request[r].served;
end;

procedure abort(r: req_t);
begin
  park(r, R_ABORT);
  undefine request[r].paged;
end;

procedure hold(r: req_t; v: version_t);
begin
  park(r, R_HIT);
  request[r].version := v;
  request[r].epoch := epoch;
end;

-- translation slots
procedure free_slot(t: tag_t);
begin
  slot[t].st := T_FREE;
  undefine slot[t].func;
  undefine slot[t].nowrite;
  undefine slot[t].stale;
  undefine slot[t].joins;
  undefine slot[t].version;
  undefine slot[t].perm;
end;

procedure send(t: tag_t);
begin
  if outstanding(t) then
    error "translation request on a tag whose last request is outstanding";
  endif;
  slot[t].st := T_SENT;
  slot[t].stale := false;
  slot[t].joins := true;
  undefine slot[t].version;
  undefine slot[t].perm;
  question[t].valid := true;
  question[t].func := slot[t].func;
end;

procedure abort_waiting(t: tag_t);
begin
  for r: req_t do
    if waits_on(r, t) then abort(r); endif;
  endfor;
end;

procedure lookup(r: req_t);
var
  f: func_t;
  nowrite: boolean;
  done: boolean;
begin
  f := request[r].func;
  nowrite := !request[r].write;
  if entry[f].valid & allows(request[r].write, entry[f].perm) then
    hold(r, entry[f].version);
    return;
  endif;

  done := false;
  for t: tag_t do
    if !done & joinable(t, f, nowrite) then
      park(r, R_TRANS);
      request[r].tag := t;
      done := true;
    endif;
  endfor;
  for t: tag_t do
    if !done & slot[t].st = T_FREE then
      slot[t].func := f;
      slot[t].nowrite := nowrite;
      send(t);
      park(r, R_TRANS);
      request[r].tag := t;
      done := true;
    endif;
  endfor;
  if !done then
    park(r, R_PARK);
  endif;
end;

-- page requests
procedure page_request(r: req_t);
var
  f: func_t;
  done: boolean;
begin
  f := request[r].func;
  done := false;
  for g: group_t do
    if !done & group_joinable(g, f, request[r].write) then
      park(r, R_PAGE);
      request[r].group := g;
      done := true;
    endif;
  endfor;
  for g: group_t do
    if !done & !group[g].open then
      if exists a: asked_t do !asked[a].valid endexists then
        group[g].open := true;
        group[g].gen := 1 - group[g].gen;
        group[g].func := f;
        group[g].write := request[r].write;
        for a: asked_t do
          if !done & !asked[a].valid then
            asked[a].valid := true;
            asked[a].func := f;
            asked[a].gen := group[g].gen;
            asked[a].late := false;
            done := true;
          endif;
        endfor;
        park(r, R_PAGE);
        request[r].group := g;
      else
        error "host holds more page requests than the model sizes for";
      endif;
    endif;
  endfor;
  if !done then
    park(r, R_PAGEWAIT);
  endif;
end;

-- access the translation does not allow
procedure deny(r: req_t);
begin
  if request[r].paged | stopped[request[r].func] then
    abort(r);
  else
    page_request(r);
  endif;
end;

procedure close_group(g: group_t);
begin
  group[g].open := false;
  undefine group[g].func;
  undefine group[g].write;
end;

-- translation completion at s_ats_cpl, after the link or from the
-- transaction layer
procedure receive_completion(m: message_r);
var
  t: tag_t;
  f: func_t;
begin
  t := m.tag;
  f := m.func;
  if !((slot[t].st = T_SENT | slot[t].st = T_LATE) & slot[t].func = f) then
    if !m.stray then
      error "completion for a request the block no longer waits for";
    endif;
    cover "stray completion dropped" true;
    return;
  endif;
  if m.stray then
    error "completion matched to a request it does not answer";
  endif;

  if slot[t].st = T_LATE then
    cover "completion after the translation timeout frees its slot" m.status != S_CT;
    free_slot(t);
  elsif slot[t].stale then
    cover "completion passed by an invalidation is discarded" true;
    send(t);
  elsif m.status = S_SUCCESS & m.perm != P_NONE then
    entry[f].valid := true;
    entry[f].version := m.version;
    entry[f].perm := m.perm;
    slot[t].st := T_REPLAY;
    slot[t].version := m.version;
    slot[t].perm := m.perm;
  elsif m.status = S_SUCCESS then
    for r: req_t do
      if waits_on(r, t) then deny(r); endif;
    endfor;
    free_slot(t);
  else
    abort_waiting(t);
    free_slot(t);
  endif;
end;

-- page request group response at s_prg
procedure receive_response(m: message_r);
var
  g: group_t;
  f: func_t;
begin
  f := m.func;
  g := 0;
  if !(group[g].open & group[g].func = f & group[g].gen = m.gen & m.same_pasid) then
    cover "late page response dropped" !m.stray;
    cover "page response for another PASID dropped" m.stray;
    return;
  endif;
  if m.stray | m.late then
    error "page response matched to a group it does not answer";
  endif;

  for r: req_t do
    if waits_on_group(r, g) then
      if m.code = C_SUCCESS then
        park(r, R_LOOKUP);
        request[r].paged := true;
      else
        abort(r);
      endif;
    endif;
  endfor;
  if m.code = C_SUCCESS then
    for t: tag_t do
      if (slot[t].st = T_SENT | slot[t].st = T_REPLAY) & slot[t].func = f then
        slot[t].joins := false;
      endif;
    endfor;
  endif;
  if m.code = C_FAILURE then
    stopped[f] := true;
  endif;
  close_group(g);
end;

-- invalidation completion at m_inv_cpl, seen by the host ahead of every
-- later posted write
procedure complete_invalidations(f: func_t; v: itags_t);
begin
  for i: itag_t do
    if v[i] then
      if !(invalidation[i].busy & invalidation[i].func = f) then
        error "invalidation completion for an ITag the host has not outstanding";
      endif;
      if invalidation[i].below > reclaimed[f] then
        reclaimed[f] := invalidation[i].below;
      endif;
      invalidation[i].busy := false;
      undefine invalidation[i].func;
      undefine invalidation[i].below;
    endif;
  endfor;
  for r: req_t do
    if request[r].st = R_READ then
      if request[r].func = f & request[r].version < reclaimed[f] then
        error "invalidation completion sent before the completion of a read it covers";
      endif;
    endif;
  endfor;
end;

procedure clear_itags(var v: itags_t);
begin
  for i: itag_t do v[i] := false; endfor;
end;

-- the queue adds no order at this level: a completion that arrives between
-- an invalidation and its scan acts as one that arrived before it
procedure scan(f: func_t; i: itag_t);
begin
  entry[f].valid := false;
  undefine entry[f].version;
  undefine entry[f].perm;
  for t: tag_t do
    if (slot[t].st = T_SENT | slot[t].st = T_REPLAY) & slot[t].func = f then
      slot[t].stale := true;
    endif;
  endfor;
  scanned[f][i] := true;
end;

procedure reset_endpoint();
begin
  for f: func_t do
    entry[f].valid := false;
    undefine entry[f].version;
    undefine entry[f].perm;
    stopped[f] := false;
    clear_itags(scanned[f]);
    clear_itags(draining[f]);
  endfor;
  for r: req_t do free_request(r); endfor;
  for t: tag_t do
    free_slot(t);
    question[t].valid := false;
    undefine question[t].func;
  endfor;
  for g: group_t do
    close_group(g);
    group[g].gen := 0;
  endfor;
  for a: asked_t do
    asked[a].valid := false;
    undefine asked[a].func;
    undefine asked[a].gen;
  endfor;
  epoch := 0;
  for i: link_t do clear_message(link[i]); endfor;
  used := 0;
end;

ruleset with_reset: boolean do
  startstate
  begin
    reset_endpoint();
    for f: func_t do
      table[f].valid := true;
      table[f].version := 0;
      table[f].perm := P_READ;
      reclaimed[f] := 0;
    endfor;
    for i: itag_t do
      invalidation[i].busy := false;
      undefine invalidation[i].func;
      undefine invalidation[i].below;
    endfor;
    -- the run with a reset has a shorter scenario
    if with_reset then
      resets_left := 1;
      dma_left := NDMA - 1;
      changes_left := NCHANGE - 1;
      strays_left := 0;
    else
      resets_left := 0;
      dma_left := NDMA;
      changes_left := NCHANGE;
      strays_left := 1;
    endif;
    clears_left := 1;
  end;
endruleset;

-- dma side
-- only one function issues requests; the other is there to be named by
-- misrouted completions
ruleset r: req_t; f: func_t; write: boolean do
  rule "dma request"
    dma_left > 0 & request[r].st = R_FREE & f = ACTIVE
  ==>
  begin
    dma_left := dma_left - 1;
    for q: req_t do
      request[r].follow[q] :=
        request[q].st != R_FREE & request[q].st != R_READ &
        request[q].func = f & (request[q].write | !write);
    endfor;
    request[r].st := R_LOOKUP;
    request[r].func := f;
    request[r].write := write;
    request[r].paged := false;
  end;
endruleset;

ruleset r: req_t do
  rule "lookup"
    request[r].st = R_LOOKUP
  ==>
  begin
    lookup(r);
  end;

  rule "request that gave up its translation looked up again"
    request[r].st = R_GAVE_UP & free_to_leave(r)
  ==>
  begin
    lookup(r);
  end;

  rule "parked request looked up again"
    request[r].st = R_PARK &
    exists t: tag_t do
      slot[t].st = T_FREE | joinable(t, request[r].func, !request[r].write)
    endexists
  ==>
  begin
    lookup(r);
  end;

  rule "replay"
    request[r].st = R_TRANS & slot[request[r].tag].st = T_REPLAY &
    !slot[request[r].tag].stale
  ==>
  var
    t: tag_t;
  begin
    t := request[r].tag;
    if allows(request[r].write, slot[t].perm) then
      hold(r, slot[t].version);
    else
      cover "replay denied goes to a page request" !request[r].paged;
      deny(r);
    endif;
    if !exists q: req_t do waits_on(q, t) endexists then
      free_slot(t);
    endif;
  end;

  rule "request waiting for a group slot retries"
    request[r].st = R_PAGEWAIT &
    (stopped[request[r].func] |
     exists g: group_t do
       !group[g].open | group_joinable(g, request[r].func, request[r].write)
     endexists)
  ==>
  begin
    deny(r);
  end;

  rule "forward"
    request[r].st = R_HIT & free_to_leave(r)
  ==>
  begin
    if request[r].version < reclaimed[request[r].func] then
      error "request forwarded with a translation after its invalidation completion";
    endif;
    cover "forward from the old epoch while draining"
      draining_any() & request[r].epoch != epoch;
    leave(r);
    if request[r].write then
      free_request(r);
    else
      request[r].st := R_READ;
      request[r].served := false;
    endif;
  end;

  rule "abort"
    request[r].st = R_ABORT & free_to_leave(r)
  ==>
  begin
    free_request(r);
  end;
endruleset;

-- translation slots
ruleset t: tag_t do
  rule "translation timeout"
    slot[t].st = T_SENT
  ==>
  begin
    abort_waiting(t);
    slot[t].st := T_LATE;
    undefine slot[t].nowrite;
    undefine slot[t].stale;
    undefine slot[t].joins;
  end;

  -- the completion has arrived, so the tag is free to ask again
  rule "stale slot asks again"
    slot[t].st = T_REPLAY & slot[t].stale
  ==>
  begin
    cover "invalidation between a fill and its replays" true;
    send(t);
  end;
endruleset;

-- page request groups
ruleset g: group_t do
  rule "page request timeout"
    group[g].open
  ==>
  begin
    for r: req_t do
      if waits_on_group(r, g) then abort(r); endif;
    endfor;
    for a: asked_t do
      if asked[a].valid & asked[a].func = group[g].func & asked[a].gen = group[g].gen then
        asked[a].late := true;
      endif;
    endfor;
    for i: link_t do
      if i < used & link[i].kind = M_PRG & !link[i].stray &
         link[i].func = group[g].func & link[i].gen = group[g].gen then
        link[i].late := true;
      endif;
    endfor;
    stopped[group[g].func] := true;
    close_group(g);
  end;
endruleset;

-- invalidation unit
-- a request that cannot leave yet gives up an old-epoch translation, so the
-- drain never waits behind a request that waits on the host
procedure flip();
begin
  for r: req_t do
    if request[r].st = R_HIT & request[r].epoch = epoch & !free_to_leave(r) then
      cover "flip takes a translation from a request that cannot leave" true;
      park(r, R_GAVE_UP);
    endif;
  endfor;
  epoch := 1 - epoch;
  draining := scanned;
  for f: func_t do clear_itags(scanned[f]); endfor;
end;

rule "drain ends"
  draining_any() &
  !exists r: req_t do holds(r) & request[r].epoch != epoch endexists
==>
begin
  for f: func_t do
    if any(draining[f]) then
      complete_invalidations(f, draining[f]);
      clear_itags(draining[f]);
    endif;
  endfor;
  if exists f: func_t do any(scanned[f]) endexists then
    flip();
  endif;
end;

-- link delivery: nothing passes a posted message sent before it
ruleset i: link_t do
  rule "message arrives"
    i < used & !exists j: link_t do j < i & posted(link[j].kind) endexists
  ==>
  var
    m: message_r;
  begin
    m := link[i];
    pop(i);
    switch m.kind
      case M_CPL:
        receive_completion(m);
      case M_DATA:
        if request[m.req].st != R_READ | !request[m.req].served then
          error "read completion for a request with no read outstanding";
        endif;
        cover "read completion arrives while draining" draining_any();
        free_request(m.req);
      case M_INV:
        if scanned[m.func][m.itag] | draining[m.func][m.itag] then
          error "invalidation with an ITag that is already outstanding";
        endif;
        cover "invalidation accepted while draining" draining_any();
        scan(m.func, m.itag);
        if !draining_any() then flip(); endif;
      case M_PRG:
        receive_response(m);
    endswitch;
  end;
endruleset;

-- host: translation agent
ruleset t: tag_t; s: status_t do
  rule "host answers a translation request"
    question[t].valid & used < NLINK & s != S_CT
  ==>
  var
    m: message_r;
    f: func_t;
  begin
    f := question[t].func;
    clear_message(m);
    m.kind := M_CPL;
    m.func := f;
    m.stray := false;
    m.tag := t;
    m.status := s;
    if s = S_SUCCESS then
      m.version := table[f].version;
      m.perm := table[f].perm;
    endif;
    push(m);
    question[t].valid := false;
    undefine question[t].func;
  end;
endruleset;

-- the transaction layer ends a request the host has not answered
ruleset t: tag_t do
  rule "completion timeout"
    question[t].valid
  ==>
  var
    m: message_r;
  begin
    clear_message(m);
    m.kind := M_CPL;
    m.func := question[t].func;
    m.stray := false;
    m.tag := t;
    m.status := S_CT;
    question[t].valid := false;
    undefine question[t].func;
    receive_completion(m);
  end;
endruleset;

-- a completion that answers nothing the block has outstanding under its tag
-- and function: a duplicate, an unknown tag, or one routed to the wrong
-- function
ruleset t: tag_t; f: func_t do
  rule "stray completion"
    strays_left > 0 & !(outstanding(t) & slot[t].func = f)
  ==>
  var
    m: message_r;
  begin
    strays_left := strays_left - 1;
    clear_message(m);
    m.kind := M_CPL;
    m.func := f;
    m.stray := true;
    m.tag := t;
    m.status := S_SUCCESS;
    m.version := table[f].version;
    m.perm := P_WRITE;
    receive_completion(m);
  end;
endruleset;

-- host: memory reads
ruleset r: req_t do
  rule "host returns read data"
    request[r].st = R_READ & !request[r].served & used < NLINK
  ==>
  var
    m: message_r;
  begin
    clear_message(m);
    m.kind := M_DATA;
    m.stray := false;
    m.req := r;
    push(m);
    request[r].served := true;
  end;
endruleset;

-- host: page request handling
ruleset a: asked_t; c: code_t do
  rule "host answers a page request"
    asked[a].valid & used < NLINK
  ==>
  var
    m: message_r;
  begin
    clear_message(m);
    m.kind := M_PRG;
    m.func := asked[a].func;
    m.stray := false;
    m.gen := asked[a].gen;
    m.code := c;
    m.same_pasid := true;
    m.late := asked[a].late;
    push(m);
    asked[a].valid := false;
    undefine asked[a].func;
    undefine asked[a].gen;
  end;
endruleset;

ruleset f: func_t; g: gen_t do
  rule "host answers with another PASID"
    strays_left > 0 & used < NLINK
  ==>
  var
    m: message_r;
  begin
    strays_left := strays_left - 1;
    clear_message(m);
    m.kind := M_PRG;
    m.func := f;
    m.stray := true;
    m.gen := g;
    m.code := C_SUCCESS;
    m.same_pasid := false;
    push(m);
  end;
endruleset;

-- host: page table changes; a new frame or less access needs an invalidation
function rank(p: perm_t): 0..2;
begin
  switch p
    case P_NONE: return 0;
    case P_READ: return 1;
    case P_WRITE: return 2;
  endswitch;
end;

function needs_invalidation(f: func_t; p: perm_t; fresh: boolean): boolean;
begin
  return table[f].perm != P_NONE & (fresh | rank(p) < rank(table[f].perm));
end;

ruleset f: func_t; p: perm_t; fresh: boolean; i: itag_t do
  rule "page table change"
    changes_left > 0 & f = ACTIVE & p != table[f].perm &
    (table[f].perm = P_NONE -> !fresh) &
    (needs_invalidation(f, p, fresh) -> !invalidation[i].busy & used < NLINK)
  ==>
  var
    m: message_r;
  begin
    changes_left := changes_left - 1;
    if needs_invalidation(f, p, fresh) then
      table[f].version := table[f].version + 1;
      invalidation[i].busy := true;
      invalidation[i].func := f;
      invalidation[i].below := table[f].version;
      clear_message(m);
      m.kind := M_INV;
      m.func := f;
      m.stray := false;
      m.itag := i;
      push(m);
    endif;
    table[f].perm := p;
  end;
endruleset;

-- software
ruleset f: func_t do
  rule "software clears PRI stopped"
    stopped[f] & clears_left > 0 & !response_pending(f)
  ==>
  begin
    clears_left := clears_left - 1;
    stopped[f] := false;
  end;
endruleset;

-- the transaction layer resets with the block; the host takes the reset as
-- the end of its outstanding invalidations
rule "reset"
  resets_left > 0
==>
begin
  cover "reset with requests in flight"
    exists r: req_t do request[r].st != R_FREE endexists;
  resets_left := 0;
  reset_endpoint();
  for i: itag_t do
    if invalidation[i].busy then
      if invalidation[i].below > reclaimed[invalidation[i].func] then
        reclaimed[invalidation[i].func] := invalidation[i].below;
      endif;
      invalidation[i].busy := false;
      undefine invalidation[i].func;
      undefine invalidation[i].below;
    endif;
  endfor;
end;

rule "scenario complete"
  used = 0 &
  forall r: req_t do request[r].st = R_FREE endforall &
  forall t: tag_t do slot[t].st = T_FREE endforall &
  forall i: itag_t do !invalidation[i].busy endforall
==>
begin
end;

invariant "no translation is held after its invalidation completion"
  forall f: func_t do
    (entry[f].valid -> entry[f].version >= reclaimed[f])
  endforall &
  forall r: req_t do
    holds(r) -> request[r].version >= reclaimed[request[r].func]
  endforall &
  forall t: tag_t do
    (slot[t].st = T_REPLAY & !slot[t].stale) -> slot[t].version >= reclaimed[slot[t].func]
  endforall;

invariant "a drain waits only on requests free to leave and on forwarded reads"
  draining_any() ->
    forall r: req_t do
      (request[r].st = R_HIT & request[r].epoch != epoch) -> free_to_leave(r)
    endforall;

invariant "a waiting request names a live slot or group"
  forall r: req_t do
    (request[r].st = R_TRANS ->
       (slot[request[r].tag].st = T_SENT | slot[request[r].tag].st = T_REPLAY) &
       slot[request[r].tag].func = request[r].func) &
    (request[r].st = R_PAGE ->
       group[request[r].group].open & group[request[r].group].func = request[r].func)
  endforall;

invariant "a sent slot has its request outstanding"
  forall t: tag_t do
    (slot[t].st = T_SENT | slot[t].st = T_LATE) = outstanding(t)
  endforall;
