-- message-level model of walks, fills, invalidation windows, epochs, fences,
-- completion waits and ATS invalidations
const
  NSLOT: 3;
  NWALK: 2;
  NPAGE: 2;
  NITAG: 2;
  NEPOCH: 4;
  NREQUEST: 3;

type
  slot_t: scalarset(NSLOT);
  walk_t: scalarset(NWALK);
  page_t: 0..NPAGE-1;
  itag_t: 0..NITAG-1;
  epoch_t: 0..NEPOCH-1;
  count_t: 0..NSLOT;
  frame_t: enum {F0, F1, F2};
  kind_t: enum {K_DMA, K_ATS, K_TR};
  sstate_t: enum {S_FREE, S_LOOK, S_LOOK2, S_WAITW, S_WAITANY, S_RESP, S_REL};
  wstate_t: enum {W_IDLE, W_READ, W_DONE, W_FILL};
  cstate_t: enum {C_IDLE, C_SCAN, C_CLOSE, C_ATS_FENCE, C_ATS_SEND, C_CW_ATS,
                  C_CW_FENCE, C_CW_STORE};
  fstate_t: enum {F_IDLE, F_ADV, F_WAIT};

  slot_r: record
    st: sstate_t;
    kind: kind_t;
    page: page_t;
    ep: epoch_t;
    stale: boolean;
    w: walk_t;
    frame: frame_t;
    hit: boolean;
  end;

  walk_r: record
    st: wstate_t;
    page: page_t;
    stale: boolean;
    frame: frame_t;
  end;

  entry_r: record
    valid: boolean;
    frame: frame_t;
  end;

var
  pte: array [page_t] of frame_t;
  iotlb: array [page_t] of entry_r;
  utlb: array [page_t] of entry_r;
  atc: array [page_t] of entry_r;
  slot: array [slot_t] of slot_r;
  walker: array [walk_t] of walk_r;
  window: boolean;
  epoch: epoch_t;
  inflight: array [epoch_t] of count_t;
  unreleased: array [epoch_t] of count_t;
  fence: fstate_t;
  fence_dma: boolean;
  cmd: cstate_t;
  pc: 0..6;
  requests_left: 0..NREQUEST;
  reclaimed: boolean;
  timed_out: boolean;
  next_itag: itag_t;
  outstanding: array [itag_t] of boolean;
  quarantined: array [itag_t] of boolean;
  inv_to_device: array [itag_t] of boolean;
  completion: array [itag_t] of boolean;

procedure free_slot(s: slot_t);
begin
  slot[s].st := S_FREE;
  undefine slot[s].kind;
  undefine slot[s].page;
  undefine slot[s].ep;
  undefine slot[s].stale;
  undefine slot[s].w;
  undefine slot[s].frame;
  undefine slot[s].hit;
end;

procedure free_walker(w: walk_t);
begin
  walker[w].st := W_IDLE;
  undefine walker[w].page;
  undefine walker[w].stale;
  undefine walker[w].frame;
end;

procedure answer(s: slot_t; f: frame_t);
begin
  slot[s].st := S_RESP;
  slot[s].frame := f;
  undefine slot[s].w;
  undefine slot[s].hit;
end;

-- a fence may complete once every epoch but the current one has drained
function drained(dma: boolean): boolean;
begin
  for e: epoch_t do
    if e != epoch then
      if inflight[e] != 0 then return false; endif;
      if dma & unreleased[e] != 0 then return false; endif;
    endif;
  endfor;
  return true;
end;

-- a miss joins a walker of its page that is not stale, or takes its result
-- until its fill has passed
function joinable(w: walk_t; p: page_t): boolean;
begin
  return walker[w].st != W_IDLE & walker[w].page = p & !walker[w].stale;
end;

function itag_free(i: itag_t): boolean;
begin
  return !outstanding[i] & !quarantined[i];
end;

startstate
begin
  pte[0] := F0;
  pte[1] := F2;
  for p: page_t do
    iotlb[p].valid := false;
    undefine iotlb[p].frame;
    utlb[p].valid := false;
    undefine utlb[p].frame;
    atc[p].valid := false;
    undefine atc[p].frame;
  endfor;
  for s: slot_t do free_slot(s); endfor;
  for w: walk_t do free_walker(w); endfor;
  window := false;
  epoch := 0;
  for e: epoch_t do inflight[e] := 0; unreleased[e] := 0; endfor;
  fence := F_IDLE;
  undefine fence_dma;
  cmd := C_IDLE;
  pc := 0;
  requests_left := NREQUEST;
  reclaimed := false;
  timed_out := false;
  next_itag := 0;
  for i: itag_t do
    outstanding[i] := false;
    quarantined[i] := false;
    inv_to_device[i] := false;
    completion[i] := false;
  endfor;
end;

-- root complex: a DMA or ATS request, or a translated request from the ATC
ruleset s: slot_t; p: page_t; k: kind_t do
  rule "request"
    slot[s].st = S_FREE & (k != K_TR | atc[p].valid) & requests_left > 0
  ==>
  begin
    requests_left := requests_left - 1;
    slot[s].kind := k;
    slot[s].page := p;
    slot[s].ep := epoch;
    inflight[epoch] := inflight[epoch] + 1;
    if k = K_TR then
      slot[s].stale := false;
      slot[s].st := S_RESP;
      slot[s].frame := atc[p].frame;
    else
      slot[s].stale := window;
      slot[s].st := S_LOOK;
    endif;
  end;
endruleset;

-- lookup: micro-TLB first, then the IOTLB read
ruleset s: slot_t do
  rule "lookup read"
    slot[s].st = S_LOOK
  ==>
  begin
    alias p: slot[s].page do
      if utlb[p].valid then
        answer(s, utlb[p].frame);
      else
        slot[s].hit := iotlb[p].valid;
        if iotlb[p].valid then slot[s].frame := iotlb[p].frame; endif;
        slot[s].st := S_LOOK2;
      endif;
    endalias;
  end;

  rule "lookup hit"
    slot[s].st = S_LOOK2 & slot[s].hit
  ==>
  begin
    if !slot[s].stale then
      utlb[slot[s].page].valid := true;
      utlb[slot[s].page].frame := slot[s].frame;
    endif;
    answer(s, slot[s].frame);
  end;

  ruleset w: walk_t do
    rule "lookup joins walker"
      slot[s].st = S_LOOK2 & !slot[s].hit & joinable(w, slot[s].page)
    ==>
    begin
      if walker[w].st = W_READ then
        slot[s].st := S_WAITW;
        slot[s].w := w;
        undefine slot[s].hit;
        undefine slot[s].frame;
      else
        answer(s, walker[w].frame);
      endif;
    end;

    rule "lookup starts walker"
      slot[s].st = S_LOOK2 & !slot[s].hit & walker[w].st = W_IDLE &
      forall v: walk_t do !joinable(v, slot[s].page) endforall
    ==>
    begin
      walker[w].st := W_READ;
      walker[w].page := slot[s].page;
      walker[w].stale := slot[s].stale | window;
      slot[s].st := S_WAITW;
      slot[s].w := w;
      undefine slot[s].hit;
      undefine slot[s].frame;
    end;
  endruleset;

  rule "lookup waits for a walker"
    slot[s].st = S_LOOK2 & !slot[s].hit &
    forall v: walk_t do !joinable(v, slot[s].page) & walker[v].st != W_IDLE endforall
  ==>
  begin
    slot[s].st := S_WAITANY;
    undefine slot[s].hit;
    undefine slot[s].frame;
  end;
endruleset;

-- walker: one table read, delivery, then the fill through the pipeline
ruleset w: walk_t do
  rule "walk read"
    walker[w].st = W_READ
  ==>
  begin
    walker[w].frame := pte[walker[w].page];
    walker[w].st := W_DONE;
  end;

  rule "walk deliver"
    walker[w].st = W_DONE
  ==>
  begin
    for s: slot_t do
      if slot[s].st = S_WAITW & slot[s].w = w then
        answer(s, walker[w].frame);
      endif;
    endfor;
    walker[w].st := W_FILL;
  end;

  rule "walk fill"
    walker[w].st = W_FILL
  ==>
  begin
    if !walker[w].stale then
      iotlb[walker[w].page].valid := true;
      iotlb[walker[w].page].frame := walker[w].frame;
      utlb[walker[w].page].valid := true;
      utlb[walker[w].page].frame := walker[w].frame;
    endif;
    free_walker(w);
  end;
endruleset;

-- a free walker goes to a waiting miss, which replays its lookup
ruleset s: slot_t do
  rule "waiting miss replays"
    slot[s].st = S_WAITANY & exists w: walk_t do walker[w].st = W_IDLE endexists
  ==>
  begin
    slot[s].st := S_LOOK;
    slot[s].stale := window;
  end;
endruleset;

-- response and release
ruleset s: slot_t do
  rule "response"
    slot[s].st = S_RESP
  ==>
  begin
    if reclaimed & slot[s].frame = F0 & !(slot[s].kind = K_TR & timed_out) then
      error "response uses a mapping invalidated before a finished completion wait";
    endif;
    inflight[slot[s].ep] := inflight[slot[s].ep] - 1;
    if slot[s].kind = K_ATS then
      atc[slot[s].page].valid := true;
      atc[slot[s].page].frame := slot[s].frame;
      free_slot(s);
    else
      unreleased[slot[s].ep] := unreleased[slot[s].ep] + 1;
      slot[s].st := S_REL;
    endif;
  end;

  rule "release"
    slot[s].st = S_REL
  ==>
  begin
    unreleased[slot[s].ep] := unreleased[slot[s].ep] - 1;
    free_slot(s);
  end;
endruleset;

-- fences
rule "fence advance"
  fence = F_ADV & inflight[(epoch + 1) % NEPOCH] = 0 & unreleased[(epoch + 1) % NEPOCH] = 0
==>
begin
  epoch := (epoch + 1) % NEPOCH;
  fence := F_WAIT;
end;

-- software: one table change, then the command ring
rule "table change"
  pc = 0
==>
begin
  pte[0] := F1;
  pc := 1;
end;

rule "invalidate pages"
  cmd = C_IDLE & pc = 1
==>
begin
  window := true;
  for w: walk_t do
    if walker[w].st != W_IDLE then walker[w].stale := true; endif;
  endfor;
  for s: slot_t do
    if slot[s].st = S_LOOK | slot[s].st = S_LOOK2 then slot[s].stale := true; endif;
  endfor;
  cmd := C_SCAN;
end;

rule "scan"
  cmd = C_SCAN
==>
begin
  iotlb[0].valid := false;
  undefine iotlb[0].frame;
  utlb[0].valid := false;
  undefine utlb[0].frame;
  cmd := C_CLOSE;
end;

rule "window close"
  cmd = C_CLOSE
==>
begin
  window := false;
  cmd := C_IDLE;
  pc := 2;
end;

rule "invalidate iotlb pages"
  cmd = C_IDLE & (pc = 2 | pc = 4) & fence = F_IDLE
==>
begin
  fence := F_ADV;
  fence_dma := false;
  cmd := C_ATS_FENCE;
end;

rule "ats fence done"
  cmd = C_ATS_FENCE & fence = F_WAIT & drained(false)
==>
begin
  fence := F_IDLE;
  undefine fence_dma;
  cmd := C_ATS_SEND;
end;

rule "ats send"
  cmd = C_ATS_SEND & itag_free(next_itag)
==>
begin
  outstanding[next_itag] := true;
  inv_to_device[next_itag] := true;
  next_itag := (next_itag + 1) % NITAG;
  cmd := C_IDLE;
  pc := pc + 1;
end;

rule "completion wait"
  cmd = C_IDLE & (pc = 3 | pc = 5)
==>
begin
  cmd := C_CW_ATS;
end;

rule "completion wait ats drained"
  cmd = C_CW_ATS & forall i: itag_t do !outstanding[i] endforall & fence = F_IDLE
==>
begin
  fence := F_ADV;
  fence_dma := true;
  cmd := C_CW_FENCE;
end;

rule "completion wait fence done"
  cmd = C_CW_FENCE & fence = F_WAIT & drained(true)
==>
begin
  fence := F_IDLE;
  undefine fence_dma;
  cmd := C_CW_STORE;
end;

rule "completion wait store"
  cmd = C_CW_STORE
==>
begin
  for s: slot_t do
    if slot[s].st = S_REL & slot[s].frame = F0 & !(slot[s].kind = K_TR & timed_out) then
      error "DMA to an invalidated frame is not visible before the completion wait ends";
    endif;
  endfor;
  reclaimed := true;
  cmd := C_IDLE;
  pc := pc + 1;
end;

-- device: answers an ATS invalidation, answers it late, or never
ruleset i: itag_t do
  rule "device completes"
    inv_to_device[i]
  ==>
  begin
    atc[0].valid := false;
    undefine atc[0].frame;
    inv_to_device[i] := false;
    completion[i] := true;
  end;

  rule "device drops"
    inv_to_device[i]
  ==>
  begin
    inv_to_device[i] := false;
  end;

  rule "completion arrives"
    completion[i]
  ==>
  begin
    completion[i] := false;
    if outstanding[i] then
      outstanding[i] := false;
    elsif quarantined[i] then
      quarantined[i] := false;
    endif;
  end;

  rule "timeout"
    outstanding[i]
  ==>
  begin
    outstanding[i] := false;
    quarantined[i] := true;
    timed_out := true;
  end;

  -- a device that answers at all answers within four timeout periods
  rule "quarantine ends"
    quarantined[i] & !inv_to_device[i] & !completion[i]
  ==>
  begin
    quarantined[i] := false;
  end;
endruleset;

-- the scenario ends with every request answered and released, every walker
-- idle and the command ring done; anything else with no rule left is a deadlock
rule "scenario complete"
  pc = 6 & requests_left = 0 & cmd = C_IDLE & fence = F_IDLE &
  forall s: slot_t do slot[s].st = S_FREE endforall &
  forall w: walk_t do walker[w].st = W_IDLE endforall
==>
begin
end;

invariant "no stale entry after a completion wait"
  reclaimed -> ((!iotlb[0].valid | iotlb[0].frame != F0) & (!utlb[0].valid | utlb[0].frame != F0));

invariant "epoch counters within bounds"
  forall e: epoch_t do inflight[e] + unreleased[e] <= NSLOT endforall;

invariant "a waiting slot names a busy walker"
  forall s: slot_t do
    slot[s].st = S_WAITW -> walker[slot[s].w].st = W_READ | walker[slot[s].w].st = W_DONE
  endforall;
