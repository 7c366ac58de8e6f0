const
  NENGINE: 2;
  NBUF: 2;
  NVEC: 2;
  NWORD: 2;
  NINT: 3;

type
  engine_t: scalarset(NENGINE);
  vec_t: 0..NVEC-1;
  word_t: 0..NWORD-1;
  nv_t: scalarset(2);
  ndst_t: scalarset(2);
  entry_t: 0..NBUF-1;
  fill_t: 0..NBUF;
  count_t: 0..NINT;
  token_t: 1..NINT;
  bits_t: array [vec_t] of boolean;
  estate_t: enum {E_IDLE, E_TAKEN, E_STORE, E_LOAD};
  request_t: enum {R_NONE, R_STORE, R_LOAD};
  response_t: enum {P_NONE, P_STORE_OKAY, P_STORE_SLVERR, P_LOAD_OKAY, P_LOAD_SLVERR};
  cstate_t: enum {C_IDLE, C_CLEAR, C_SWAP};
  hstate_t: enum {H_IDLE, H_SUPPRESSED, H_RESUMED, H_MOVED, H_RETARGETED};

  control_r: record
    on: boolean;
    sn: boolean;
    nv: nv_t;
    ndst: ndst_t;
  end;

  -- carry, carry_urgent and tokens are bookkeeping for the checks only
  posting_r: record
    word: word_t;
    bits: bits_t;
    urgent: boolean;
    carry: bits_t;
    carry_urgent: boolean;
    tokens: token_t;
  end;

  engine_r: record
    st: estate_t;
    post: posting_r;
    fresh: bits_t;
  end;

  -- one AXI ID per engine
  channel_r: record
    req: request_t;
    req_word: word_t;
    req_bits: bits_t;
    rsp: response_t;
    rsp_old: control_r;
  end;

var
  split: boolean;
  limit: fill_t;
  pending: bits_t;
  control: control_r;
  buffer: array [entry_t] of posting_r;
  waiting: fill_t;
  held: boolean;
  held_vec: vec_t;
  held_urgent: boolean;
  engine: array [engine_t] of engine_r;
  channel: array [engine_t] of channel_r;
  notes: array [nv_t] of array [ndst_t] of count_t;
  kick: boolean;
  cpu: cstate_t;
  cpu_word: word_t;
  vcpu_nv: nv_t;
  vcpu_ndst: ndst_t;
  hv: hstate_t;
  arrivals_left: count_t;
  preempts_left: 0..1;
  migrations_left: 0..1;
  errors_left: 0..1;
  owed: bits_t;
  open: count_t;
  rises: count_t;

function word_of(v: vec_t): word_t;
begin
  if split then return v; else return 0; endif;
end;

function last_word(): word_t;
begin
  if split then return NWORD-1; else return 0; endif;
end;

function in_flight(w: word_t): boolean;
begin
  return exists e: engine_t do
    (engine[e].st = E_STORE | engine[e].st = E_LOAD) & engine[e].post.word = w
  endexists;
end;

function notify(old: control_r; urgent: boolean): boolean;
begin
  return (!old.on & !old.sn) | (urgent & old.sn);
end;

procedure clear_entry(i: entry_t);
begin
  undefine buffer[i];
end;

procedure free_engine(e: engine_t);
begin
  engine[e].st := E_IDLE;
  undefine engine[e].post;
  undefine engine[e].fresh;
end;

procedure new_posting(var p: posting_r; v: vec_t; u: boolean);
begin
  p.word := word_of(v);
  for x: vec_t do
    p.bits[x] := x = v;
    p.carry[x] := x = v;
  endfor;
  p.urgent := u;
  p.carry_urgent := u;
  p.tokens := 1;
end;

procedure merge(var p: posting_r; v: vec_t; u: boolean);
begin
  p.bits[v] := true;
  p.urgent := p.urgent | u;
  p.carry[v] := true;
  p.carry_urgent := p.carry_urgent | u;
  p.tokens := p.tokens + 1;
end;

function accepts_merge(e: engine_t): boolean;
begin
  return engine[e].st = E_TAKEN;
end;

-- a posting that has not issued its first atomic, waiting or in an engine
function can_merge(v: vec_t): boolean;
begin
  return (exists i: entry_t do i < waiting & buffer[i].word = word_of(v) endexists) |
         (exists e: engine_t do accepts_merge(e) & engine[e].post.word = word_of(v) endexists);
end;

function can_enter(v: vec_t): boolean;
begin
  return can_merge(v) | waiting < limit;
end;

procedure enter(v: vec_t; u: boolean);
var
  done: boolean;
begin
  done := false;
  for i: entry_t do
    if !done & i < waiting & buffer[i].word = word_of(v) then
      cover "merge into a waiting posting" true;
      merge(buffer[i], v, u);
      done := true;
    endif;
  endfor;
  for e: engine_t do
    if !done & accepts_merge(e) & engine[e].post.word = word_of(v) then
      if engine[e].st != E_TAKEN then
        error "merge into a posting that has issued its first atomic";
      endif;
      cover "merge into a posting an engine has taken" true;
      merge(engine[e].post, v, u);
      done := true;
    endif;
  endfor;
  if !done then
    new_posting(buffer[waiting], v, u);
    waiting := waiting + 1;
  endif;
end;

-- the end of a posting, with or without a fault
procedure finish(e: engine_t; fault: boolean);
begin
  if fault then
    for v: vec_t do
      if engine[e].fresh[v] then owed[v] := false; endif;
    endfor;
  endif;
  open := open - engine[e].post.tokens;
  free_engine(e);
end;

procedure idle_channel(e: engine_t);
begin
  channel[e].req := R_NONE;
  undefine channel[e].req_word;
  undefine channel[e].req_bits;
  channel[e].rsp := P_NONE;
  undefine channel[e].rsp_old;
end;

ruleset two_words: boolean; size: 1..NBUF; n: nv_t; d: ndst_t do
  startstate
  begin
    split := two_words;
    limit := size;
    for v: vec_t do
      pending[v] := false;
      owed[v] := false;
    endfor;
    control.on := false;
    control.sn := false;
    control.nv := n;
    control.ndst := d;
    for i: entry_t do clear_entry(i); endfor;
    waiting := 0;
    held := false;
    undefine held_vec;
    undefine held_urgent;
    for e: engine_t do
      free_engine(e);
      idle_channel(e);
    endfor;
    for x: nv_t do
      for y: ndst_t do notes[x][y] := 0; endfor;
    endfor;
    kick := false;
    cpu := C_IDLE;
    undefine cpu_word;
    vcpu_nv := n;
    vcpu_ndst := d;
    hv := H_IDLE;
    arrivals_left := NINT;
    preempts_left := 1;
    migrations_left := 1;
    errors_left := 1;
    open := 0;
    rises := 0;
  end;
endruleset;

-- posted interrupts from the lookup pipeline
ruleset v: vec_t; u: boolean do
  rule "interrupt arrives"
    arrivals_left > 0 & !held
  ==>
  begin
    arrivals_left := arrivals_left - 1;
    open := open + 1;
    if can_enter(v) then
      enter(v, u);
    else
      cover "interrupt held at a full buffer" true;
      held := true;
      held_vec := v;
      held_urgent := u;
    endif;
  end;
endruleset;

rule "held interrupt enters"
  held & can_enter(held_vec)
==>
begin
  enter(held_vec, held_urgent);
  held := false;
  undefine held_vec;
  undefine held_urgent;
end;

-- engines
ruleset e: engine_t do
  rule "engine takes a posting"
    engine[e].st = E_IDLE &
    exists i: entry_t do i < waiting & !in_flight(buffer[i].word) endexists
  ==>
  var
    chosen: entry_t;
    found: boolean;
  begin
    found := false;
    for i: entry_t do
      if !found & i < waiting & !in_flight(buffer[i].word) then
        chosen := i;
        found := true;
      endif;
    endfor;
    cover "engine passes over a busy word" chosen > 0;
    engine[e].st := E_TAKEN;
    engine[e].post := buffer[chosen];
    for i: entry_t do
      if i >= chosen & i + 1 < waiting then buffer[i] := buffer[i + 1]; endif;
    endfor;
    waiting := waiting - 1;
    clear_entry(waiting);
  end;

  rule "engine issues the pending store"
    engine[e].st = E_TAKEN
  ==>
  begin
    if in_flight(engine[e].post.word) then
      error "second posting for a descriptor word in flight";
    endif;
    channel[e].req := R_STORE;
    channel[e].req_word := engine[e].post.word;
    channel[e].req_bits := engine[e].post.bits;
    engine[e].st := E_STORE;
    undefine engine[e].post.bits;
    for v: vec_t do engine[e].fresh[v] := false; endfor;
  end;

  -- response path: the engine checks that it waits for what arrives
  rule "response reaches the engine"
    channel[e].rsp != P_NONE
  ==>
  var
    old: control_r;
    sends: boolean;
  begin
    switch channel[e].rsp
      case P_STORE_OKAY:
        if engine[e].st != E_STORE then error "store response for an engine not waiting"; endif;
        channel[e].rsp := P_NONE;
        channel[e].req := R_LOAD;
        engine[e].st := E_LOAD;
      case P_STORE_SLVERR:
        if engine[e].st != E_STORE then error "store error for an engine not waiting"; endif;
        idle_channel(e);
        finish(e, true);
      case P_LOAD_OKAY:
        if engine[e].st != E_LOAD then error "load response for an engine not waiting"; endif;
        old := channel[e].rsp_old;
        idle_channel(e);
        sends := notify(old, engine[e].post.urgent);
        if engine[e].post.carry_urgent & old.sn & !sends then
          error "urgent posting under SN sends no notification";
        endif;
        cover "urgent notification with ON already set" sends & old.on;
        if sends then
          if !(engine[e].post.carry_urgent & old.sn) then
            if rises = 0 then
              error "second notification for one change of ON from clear to set";
            endif;
            rises := rises - 1;
          endif;
          notes[old.nv][old.ndst] := notes[old.nv][old.ndst] + 1;
        endif;
        finish(e, false);
      case P_LOAD_SLVERR:
        if engine[e].st != E_LOAD then error "load error for an engine not waiting"; endif;
        idle_channel(e);
        finish(e, true);
    endswitch;
  end;
endruleset;

-- memory: requests are carried out in any order, and the response
-- travels back with any delay
ruleset e: engine_t do
  rule "memory performs the atomic"
    channel[e].req != R_NONE & channel[e].rsp = P_NONE
  ==>
  begin
    if channel[e].req = R_STORE then
      for v: vec_t do
        if word_of(v) = channel[e].req_word & channel[e].req_bits[v] then
          pending[v] := true;
        endif;
        if engine[e].post.carry[v] then
          engine[e].fresh[v] := !owed[v];
          owed[v] := true;
        endif;
      endfor;
      channel[e].rsp := P_STORE_OKAY;
    else
      channel[e].rsp_old := control;
      if !control.on then rises := rises + 1; endif;
      control.on := true;
      channel[e].rsp := P_LOAD_OKAY;
    endif;
    channel[e].req := R_NONE;
    undefine channel[e].req_word;
    undefine channel[e].req_bits;
  end;

  -- a slave error leaves the descriptor unchanged
  rule "memory answers SLVERR"
    channel[e].req != R_NONE & channel[e].rsp = P_NONE & errors_left > 0
  ==>
  begin
    errors_left := errors_left - 1;
    cover "slave error on the load" channel[e].req = R_LOAD;
    if channel[e].req = R_STORE then
      channel[e].rsp := P_STORE_SLVERR;
    else
      channel[e].rsp := P_LOAD_SLVERR;
    endif;
    channel[e].req := R_NONE;
    undefine channel[e].req_word;
    undefine channel[e].req_bits;
  end;
endruleset;

-- interrupt fabric: a notification for a destination or vector that the
-- vcpu has left is taken by the host and dropped
ruleset n: nv_t; d: ndst_t do
  rule "notification delivered"
    notes[n][d] > 0
  ==>
  begin
    notes[n][d] := notes[n][d] - 1;
    if n = vcpu_nv & d = vcpu_ndst then
      kick := true;
    else
      cover "notification to a place the vcpu left" true;
    endif;
  end;
endruleset;

-- guest consumer
rule "cpu takes the notification"
  cpu = C_IDLE & kick
==>
begin
  kick := false;
  cpu := C_CLEAR;
end;

rule "cpu clears ON"
  cpu = C_CLEAR
==>
begin
  control.on := false;
  cpu := C_SWAP;
  cpu_word := 0;
end;

rule "cpu swaps a pending word with zero"
  cpu = C_SWAP
==>
begin
  for v: vec_t do
    if word_of(v) = cpu_word then
      if pending[v] then
        cover "cpu takes a bit before its posting ends" in_flight(cpu_word);
        owed[v] := false;
      endif;
      pending[v] := false;
    endif;
  endfor;
  if cpu_word = last_word() then
    cpu := C_IDLE;
    undefine cpu_word;
  else
    cpu_word := cpu_word + 1;
  endif;
end;

-- hypervisor, each compare-and-swap loop taken as one atomic step
rule "hypervisor sets SN"
  hv = H_IDLE & preempts_left > 0
==>
begin
  preempts_left := preempts_left - 1;
  control.sn := true;
  hv := H_SUPPRESSED;
end;

rule "hypervisor clears SN"
  hv = H_SUPPRESSED
==>
begin
  control.sn := false;
  hv := H_RESUMED;
end;

ruleset n: nv_t; d: ndst_t do
  rule "hypervisor moves the vcpu"
    hv = H_IDLE & migrations_left > 0 & d != vcpu_ndst
  ==>
  begin
    migrations_left := migrations_left - 1;
    vcpu_nv := n;
    vcpu_ndst := d;
    hv := H_MOVED;
  end;
endruleset;

rule "hypervisor changes NV and NDST"
  hv = H_MOVED
==>
begin
  control.nv := vcpu_nv;
  control.ndst := vcpu_ndst;
  hv := H_RETARGETED;
end;

-- ON set here may stand for a notification that went to the old
-- destination or was suppressed, so it is taken as one
rule "hypervisor reads ON"
  hv = H_RESUMED | hv = H_RETARGETED
==>
begin
  if control.on then
    cover "hypervisor self-notifies after a migration" hv = H_RETARGETED;
    cover "hypervisor self-notifies after clearing SN" hv = H_RESUMED;
    kick := true;
  endif;
  hv := H_IDLE;
end;

function cpu_will_read(w: word_t): boolean;
begin
  return cpu = C_CLEAR | (cpu = C_SWAP & cpu_word <= w);
end;

-- a load answered but not yet at its engine carries a notification too
function notification_coming(): boolean;
begin
  return notes[vcpu_nv][vcpu_ndst] > 0 |
         exists e: engine_t do
           channel[e].rsp = P_LOAD_OKAY &
           notify(channel[e].rsp_old, engine[e].post.urgent) &
           channel[e].rsp_old.nv = vcpu_nv & channel[e].rsp_old.ndst = vcpu_ndst
         endexists;
end;

function noticed(w: word_t): boolean;
begin
  return cpu_will_read(w) | kick |
         (control.on & (control.sn | hv = H_MOVED | hv = H_RETARGETED |
                        hv = H_RESUMED | notification_coming()));
end;

function quiet(): boolean;
begin
  return arrivals_left = 0 & !held & waiting = 0 &
         forall e: engine_t do engine[e].st = E_IDLE & channel[e].req = R_NONE &
                               channel[e].rsp = P_NONE endforall &
         forall n: nv_t do forall d: ndst_t do notes[n][d] = 0 endforall endforall &
         !kick & cpu = C_IDLE & hv = H_IDLE;
end;

rule "scenario complete"
  quiet()
==>
begin
end;

invariant "no posted vector is lost"
  forall v: vec_t do
    owed[v] & !in_flight(word_of(v)) -> noticed(word_of(v))
  endforall;

invariant "a stored vector stays pending until the cpu takes it"
  forall v: vec_t do owed[v] -> pending[v] endforall;

invariant "one posting per descriptor word in flight"
  forall e: engine_t do forall f: engine_t do
    e != f & (engine[e].st = E_STORE | engine[e].st = E_LOAD) &
    (engine[f].st = E_STORE | engine[f].st = E_LOAD) ->
    engine[e].post.word != engine[f].post.word
  endforall endforall;

invariant "one posting per descriptor word open to merges"
  forall e: engine_t do
    engine[e].st = E_TAKEN ->
    !exists i: entry_t do i < waiting & buffer[i].word = engine[e].post.word endexists
  endforall &
  forall i: entry_t do forall j: entry_t do
    i < j & j < waiting -> buffer[i].word != buffer[j].word
  endforall endforall;

invariant "every interrupt ends"
  quiet() -> open = 0 & forall v: vec_t do !owed[v] endforall;
