-- lookup pipeline, cycle by cycle
const
  NSLOT: 3;
  NWALK: 2;
  NPAGE: 2;
  NSCAN: 2;
  FILL_PASSED: 4;

type
  slot_t: scalarset(NSLOT);
  walk_t: scalarset(NWALK);
  stream_t: scalarset(2);
  page_t: 0..NPAGE-1;
  age_t: 0..NSLOT-1;
  count_t: 0..NSLOT;
  stage_t: 1..6;
  scan_t: 0..NSCAN;
  frame_t: enum {F0, F1, F2, FAULT};
  op_t: enum {OP_NONE, OP_LOOKUP, OP_FILL, OP_SCAN, OP_ANSWER};
  answer_t: enum {A_START, A_JOIN, A_RESULT, A_WAIT};
  sstate_t: enum {S_FREE, S_PIPE, S_WALK, S_WAIT, S_REPLAY, S_PARK, S_QUEUE};
  wstate_t: enum {W_IDLE, W_RSV, W_READ, W_CLOSE, W_DELIVER, W_HOLD, W_OFF};
  phase_t: enum {P_IDLE, P_CHANGED, P_WINDOW, P_DONE};

  entry_r: record
    valid: boolean;
    page: page_t;
    frame: frame_t;
  end;

  shadow_r: record
    valid: boolean;
    frame: frame_t;
  end;

  ram_r: record
    page: page_t;
    frame: frame_t;
  end;

  -- stage 6 holds the walk answer, which reaches the slot a cycle after the
  -- request
  op_r: record
    op: op_t;
    slot: slot_t;
    fresh: boolean;
    rsv: boolean;
    walker: walk_t;
    page: page_t;
    stale: boolean;
    overlap: boolean;
    seen: shadow_r;
    micro_hit: boolean;
    tag: page_t;
    data: frame_t;
    iotlb_hit: boolean;
    answer: answer_t;
    frame: frame_t;
  end;

  slot_r: record
    st: sstate_t;
    stream: stream_t;
    page: page_t;
    age: age_t;
    pred: slot_t;
    pred_wait: boolean;
    walker: walk_t;
    result: page_t;
  end;

  walker_r: record
    st: wstate_t;
    page: page_t;
    frame: frame_t;
    stale: boolean;
    overlap: boolean;
    slot: slot_t;
    queued: boolean;
    joined: array [slot_t] of boolean;
  end;

var
  pte: array [page_t] of frame_t;
  phase: phase_t;
  window: boolean;
  scans_left: scan_t;
  last_scan: boolean;
  ready: boolean;
  pipe: array [stage_t] of op_r;
  slot: array [slot_t] of slot_r;
  walker: array [walk_t] of walker_r;
  micro: entry_r;
  iotlb_valid: boolean;
  iotlb: ram_r;
  hold_valid: boolean;
  hold_walker: walk_t;
  queue_valid: boolean;
  queue_slot: slot_t;
  shadow: array [page_t] of shadow_r;
  input: record
    request: boolean;
    stream: stream_t;
    page: page_t;
    rsp_ready: boolean;
    returned: boolean;
    walker: walk_t;
    start: boolean;
  end;

procedure clear_op(var o: op_r);
begin
  o.op := OP_NONE;
  undefine o.slot;
  undefine o.fresh;
  undefine o.rsv;
  undefine o.walker;
  undefine o.page;
  undefine o.stale;
  undefine o.overlap;
  undefine o.seen;
  undefine o.micro_hit;
  undefine o.tag;
  undefine o.data;
  undefine o.iotlb_hit;
  undefine o.answer;
  undefine o.frame;
end;

procedure free_slot(s: slot_t);
begin
  slot[s].st := S_FREE;
  undefine slot[s].stream;
  undefine slot[s].page;
  undefine slot[s].age;
  undefine slot[s].pred;
  undefine slot[s].pred_wait;
  undefine slot[s].walker;
  undefine slot[s].result;
end;

procedure free_walker(w: walk_t);
begin
  walker[w].st := W_IDLE;
  undefine walker[w].page;
  undefine walker[w].frame;
  undefine walker[w].stale;
  undefine walker[w].overlap;
  undefine walker[w].slot;
  undefine walker[w].queued;
  for s: slot_t do walker[w].joined[s] := false; endfor;
end;

-- a response keeps only the page its translation belongs to
function page_of(f: frame_t): page_t;
begin
  if f = F0 | f = F1 then return 0; else return 1; endif;
end;

procedure park(s: slot_t; f: frame_t);
begin
  slot[s].st := S_PARK;
  slot[s].result := page_of(f);
  undefine slot[s].walker;
end;

function busy(w: walker_r): boolean;
begin
  return w.st = W_READ | w.st = W_CLOSE | w.st = W_DELIVER | w.st = W_HOLD;
end;

function occupied(s: slot_r): boolean;
begin
  return s.st != S_FREE;
end;

procedure reset();
begin
  pte[0] := F0;
  pte[1] := F2;
  phase := P_IDLE;
  window := false;
  scans_left := 0;
  last_scan := false;
  ready := true;
  for k: stage_t do clear_op(pipe[k]); endfor;
  for s: slot_t do free_slot(s); endfor;
  for w: walk_t do free_walker(w); endfor;
  micro.valid := false;
  undefine micro.page;
  undefine micro.frame;
  iotlb_valid := false;
  undefine iotlb;
  hold_valid := false;
  undefine hold_walker;
  queue_valid := false;
  undefine queue_slot;
  for p: page_t do
    shadow[p].valid := false;
    undefine shadow[p].frame;
  endfor;
  undefine input;
end;

startstate "two walkers"
begin
  reset();
end;

-- a waiting miss and a new miss meet at three slots only with one walker
-- that frees right after it delivers, so the second start state parks the
-- other walker for good, makes page 1 fault and changes no table
startstate "one walker"
var
  done: boolean;
begin
  reset();
  pte[1] := FAULT;
  done := false;
  for w: walk_t do
    if !done then
      walker[w].st := W_OFF;
      done := true;
    endif;
  endfor;
end;

-- one clock cycle, every decision taken on the registers as they were at
-- its start
procedure cycle();
var
  was_slot: array [slot_t] of slot_r;
  was_walker: array [walk_t] of walker_r;
  was_queue: boolean;
  was_valid: boolean;
  was_window: boolean;
  was_hold: boolean;
  next: array [stage_t] of op_r;
  micro_written: boolean;
  micro_next: entry_r;
  copy: boolean;
  has3, has5: boolean;
  slot3, slot5: slot_t;
  frame3, frame5: frame_t;
  stale_now: boolean;
  done: boolean;
  chosen: walk_t;
  pushed: boolean;
  push_slot: slot_t;
  best: slot_t;
  found: boolean;
  waiting: boolean;
  granted: boolean;
  free_count: count_t;
  in_flight: count_t;
  released: array [walk_t] of boolean;
  receivers: array [slot_t] of boolean;
begin
  was_slot := slot;
  was_walker := walker;
  was_valid := iotlb_valid;
  was_window := window;
  was_hold := hold_valid;
  was_queue := queue_valid;
  micro_written := false;
  micro_next := micro;
  copy := false;
  has3 := false;
  has5 := false;
  pushed := false;
  for w: walk_t do released[w] := false; endfor;
  clear_op(next[1]);
  clear_op(next[6]);

  -- response port
  if queue_valid & input.rsp_ready then
    alias s: queue_slot do
      for t: slot_t do
        if t != s & occupied(was_slot[t]) & was_slot[t].stream = was_slot[s].stream &
           was_slot[t].age < was_slot[s].age then
          error "response out of stream order";
        endif;
      endfor;
      if was_slot[s].result != was_slot[s].page then
        error "response carries another page's translation";
      endif;
      for t: slot_t do
        if occupied(slot[t]) & t != s & slot[t].age > slot[s].age then
          slot[t].age := slot[t].age - 1;
        endif;
      endfor;
      free_slot(s);
    endalias;
    queue_valid := false;
    undefine queue_slot;
  endif;

  -- walker read return, close and delivery
  for w: walk_t do
    alias ww: was_walker[w] do
      if ww.st = W_READ & input.returned & input.walker = w then
        walker[w].frame := pte[ww.page];
        walker[w].st := W_CLOSE;
      elsif ww.st = W_CLOSE then
        walker[w].st := W_DELIVER;
      elsif ww.st = W_DELIVER then
        for s: slot_t do
          receivers[s] := was_slot[s].st = S_WALK & was_slot[s].walker = w;
          if receivers[s] != ww.joined[s] then
            error "walk result does not reach exactly the slots that joined";
          endif;
          if receivers[s] then
            if was_slot[s].page != ww.page then
              error "walk result delivered to a slot of another page";
            endif;
            park(s, ww.frame);
          endif;
        endfor;
        if ww.stale | was_window then
          cover "stale walker delivers" exists s: slot_t do receivers[s] endexists;
          free_walker(w);
        elsif ww.frame = FAULT then
          free_walker(w);
        else
          walker[w].st := W_HOLD;
          walker[w].queued := false;
          for s: slot_t do walker[w].joined[s] := false; endfor;
        endif;
      endif;
    endalias;
  endfor;

  -- held fill, dropped when stale
  if was_hold then
    if walker[hold_walker].stale | was_window then
      cover "held fill dropped" true;
      free_walker(hold_walker);
      hold_valid := false;
      undefine hold_walker;
    endif;
  endif;
  for w: walk_t do
    if was_walker[w].st = W_HOLD & !was_walker[w].queued &
       (was_walker[w].stale | was_window) then
      free_walker(w);
    endif;
  endfor;

  -- cycle 6 walk answer
  if pipe[6].op = OP_ANSWER then
    alias o: pipe[6] do
      switch o.answer
        case A_START, A_JOIN:
          slot[o.slot].st := S_WALK;
          slot[o.slot].walker := o.walker;
        case A_RESULT:
          park(o.slot, o.frame);
        case A_WAIT:
          slot[o.slot].st := S_WAIT;
      endswitch;
    endalias;
  endif;

  -- cycle 5 IOTLB hit, micro-TLB copy or walk request
  if pipe[5].op = OP_LOOKUP then
    alias o: pipe[5] do
      stale_now := o.stale | was_window;
      if o.micro_hit then
        if o.rsv then released[o.walker] := true; endif;
      elsif o.iotlb_hit then
        if o.rsv then released[o.walker] := true; endif;
        if !o.seen.valid | o.seen.frame != o.data then
          error "IOTLB hit does not match the changes that entered before the lookup";
        endif;
        has5 := true;
        slot5 := o.slot;
        frame5 := o.data;
        if !stale_now then
          if o.overlap & !was_window then
            error "micro-TLB copy that overlapped a window lands after it closed";
          endif;
          copy := true;
          cover "micro-TLB copy" true;
          micro_next.valid := true;
          micro_next.page := o.page;
          micro_next.frame := o.data;
        endif;
      else
        next[6].op := OP_ANSWER;
        next[6].slot := o.slot;
        done := false;

        -- join an open walker of the page
        for w: walk_t do
          if !done & was_walker[w].st = W_READ & was_walker[w].page = o.page &
             !(was_walker[w].stale | was_window) then
            done := true;
            next[6].answer := A_JOIN;
            next[6].walker := w;
            cover "miss joins a walker" true;
            walker[w].joined[o.slot] := true;
          endif;
        endfor;

        -- take the result of a walker that has closed
        for w: walk_t do
          if !done & (was_walker[w].st = W_CLOSE | was_walker[w].st = W_DELIVER |
                      was_walker[w].st = W_HOLD) &
             was_walker[w].page = o.page & !(was_walker[w].stale | was_window) then
            done := true;
            next[6].answer := A_RESULT;
            next[6].frame := was_walker[w].frame;
            cover "miss takes the result in the closing cycle" was_walker[w].st = W_CLOSE;
            cover "miss takes the result after delivery" was_walker[w].st = W_HOLD;
          endif;
        endfor;

        if done & o.rsv then
          released[o.walker] := true;
        endif;

        -- start the reserved walker, or a free one when no older miss waits
        if !done then
          if o.rsv then
            chosen := o.walker;
            done := true;
            cover "replay starts its reserved walker" true;
          else
            -- a WAIT answer still on its way to the slot counts as a waiting miss
            found := exists t: slot_t do was_slot[t].st = S_WAIT endexists |
                     (pipe[6].op = OP_ANSWER & pipe[6].answer = A_WAIT);
            for w: walk_t do
              if !done & !found & was_walker[w].st = W_IDLE then
                chosen := w;
                done := true;
              endif;
            endfor;
            if done then
              for t: slot_t do
                if occupied(was_slot[t]) & was_slot[t].age < was_slot[o.slot].age &
                   (was_slot[t].st = S_WAIT |
                    (pipe[6].op = OP_ANSWER & pipe[6].answer = A_WAIT &
                     pipe[6].slot = t)) then
                  error "a newer miss takes a walker that an older miss waits for";
                endif;
              endfor;
            endif;
          endif;
          if done then
            if !stale_now &
               ((iotlb_valid & iotlb.page = o.page) |
                exists k: stage_t do
                  pipe[k].op = OP_FILL & pipe[k].page = o.page
                endexists) then
              error "second walk of a page whose fill has not passed cycle 4";
            endif;
            next[6].answer := A_START;
            next[6].walker := chosen;
            walker[chosen].st := W_READ;
            walker[chosen].page := o.page;
            walker[chosen].stale := stale_now;
            walker[chosen].overlap := o.overlap | was_window;
            undefine walker[chosen].slot;
            for t: slot_t do walker[chosen].joined[t] := false; endfor;
            walker[chosen].joined[o.slot] := true;
          else
            next[6].answer := A_WAIT;
            cover "miss waits beside a free walker"
              exists w: walk_t do was_walker[w].st = W_IDLE endexists;
          endif;
        endif;
      endif;
    endalias;
  endif;

  -- fill has passed cycle 4
  if pipe[FILL_PASSED].op = OP_FILL then
    free_walker(pipe[FILL_PASSED].walker);
  endif;

  -- cycle 4 tag compare and scan clear
  if pipe[4].op = OP_LOOKUP then
    next[5] := pipe[4];
    if !pipe[4].micro_hit then
      next[5].iotlb_hit := was_valid & !isundefined(pipe[4].tag) &
                           pipe[4].tag = pipe[4].page;
    endif;
    undefine next[5].tag;
  elsif pipe[4].op = OP_SCAN then
    next[5] := pipe[4];
    if was_valid & !isundefined(pipe[4].tag) & pipe[4].tag = pipe[4].page then
      iotlb_valid := false;
    endif;
    undefine next[5].tag;
  else
    next[5] := pipe[4];
  endif;

  -- cycle 3 micro-TLB data select, IOTLB read or fill write
  next[4] := pipe[3];
  if pipe[3].op = OP_LOOKUP then
    alias o: pipe[3] do
      if o.micro_hit then
        if !o.seen.valid | o.seen.frame != micro.frame then
          error "micro-TLB hit does not match the changes that entered before the lookup";
        endif;
        has3 := true;
        slot3 := o.slot;
        frame3 := micro.frame;
        if o.rsv then
          clear_op(next[4]);
          next[4].op := OP_LOOKUP;
          next[4].rsv := true;
          next[4].walker := o.walker;
          next[4].micro_hit := true;
          next[4].stale := o.stale;
          next[4].overlap := o.overlap;
        else
          clear_op(next[4]);
        endif;
      else
        if !isundefined(iotlb.page) then
          next[4].tag := iotlb.page;
          next[4].data := iotlb.frame;
        endif;
      endif;
    endalias;
  elsif pipe[3].op = OP_SCAN then
    if !isundefined(iotlb.page) then
      next[4].tag := iotlb.page;
    endif;
  elsif pipe[3].op = OP_FILL then
    if pipe[3].overlap & !was_window then
      error "fill that overlapped a window lands in the IOTLB after it closed";
    endif;
    iotlb.page := pipe[3].page;
    iotlb.frame := pipe[3].data;
    iotlb_valid := true;
  endif;

  -- cycle 2
  next[3] := pipe[2];

  -- cycle 1 stream link, micro-TLB compare, fill write or scan clear
  next[2] := pipe[1];
  if pipe[1].op = OP_LOOKUP then
    alias o: pipe[1] do
      if o.fresh then
        found := false;
        for t: slot_t do
          if t != o.slot & occupied(was_slot[t]) &
             was_slot[t].stream = was_slot[o.slot].stream then
            if !found then
              best := t;
              found := true;
            elsif was_slot[t].age > was_slot[best].age then
              best := t;
            endif;
          endif;
        endfor;
        if found & was_slot[best].st != S_QUEUE then
          slot[o.slot].pred := best;
          slot[o.slot].pred_wait := true;
        else
          slot[o.slot].pred_wait := false;
        endif;
      endif;
      next[2].micro_hit := micro.valid & micro.page = o.page;
      undefine next[2].fresh;
    endalias;
  elsif pipe[1].op = OP_FILL then
    if pipe[1].overlap & !was_window then
      error "fill that overlapped a window lands in the micro-TLB after it closed";
    endif;
    micro_written := true;
    micro_next.valid := true;
    micro_next.page := pipe[1].page;
    micro_next.frame := pipe[1].data;
  elsif pipe[1].op = OP_SCAN then
    if micro.valid & micro.page = pipe[1].page then
      micro_written := true;
      micro_next.valid := false;
      undefine micro_next.page;
      undefine micro_next.frame;
    endif;
  endif;

  -- a micro-TLB write ends the hit of a lookup that compared before it
  if micro_written | copy then
    cover "micro-TLB write ends a hit"
      (next[2].op = OP_LOOKUP & next[2].micro_hit) |
      (next[3].op = OP_LOOKUP & next[3].micro_hit);
    if next[2].op = OP_LOOKUP then next[2].micro_hit := false; endif;
    if next[3].op = OP_LOOKUP then next[3].micro_hit := false; endif;
  endif;
  micro := micro_next;

  -- response queue takes parked results oldest first, then cycle 5, then cycle 3
  if !was_queue then
    found := false;
    for t: slot_t do
      if was_slot[t].st = S_PARK & !was_slot[t].pred_wait then
        if !found then
          best := t;
          found := true;
        elsif was_slot[t].age < was_slot[best].age then
          best := t;
        endif;
      endif;
    endfor;
    if found then
      pushed := true;
      push_slot := best;
    elsif has5 & !was_slot[slot5].pred_wait then
      pushed := true;
      push_slot := slot5;
      slot[slot5].result := page_of(frame5);
      has5 := false;
    elsif has3 & !was_slot[slot3].pred_wait then
      pushed := true;
      push_slot := slot3;
      slot[slot3].result := page_of(frame3);
      has3 := false;
    endif;
  endif;
  cover "result parks at a full queue" (has5 | has3) & was_queue;
  cover "result parks behind its predecessor"
    (has5 & was_slot[slot5].pred_wait) | (has3 & was_slot[slot3].pred_wait);
  cover "hits at cycles 3 and 5 meet" has5 & has3 & !was_queue;
  if has5 then park(slot5, frame5); endif;
  if has3 then park(slot3, frame3); endif;
  if pushed then
    queue_valid := true;
    queue_slot := push_slot;
    slot[push_slot].st := S_QUEUE;
    undefine slot[push_slot].walker;
    for t: slot_t do
      if occupied(slot[t]) & !isundefined(slot[t].pred) then
        if slot[t].pred = push_slot then
          slot[t].pred_wait := false;
          undefine slot[t].pred;
        endif;
      endif;
    endfor;
  endif;

  -- entry arbiter
  waiting := input.request | exists t: slot_t do was_slot[t].st = S_REPLAY endexists;
  granted := false;
  if ready & input.request then
    found := false;
    for t: slot_t do
      if !found & was_slot[t].st = S_FREE then
        best := t;
        found := true;
      endif;
    endfor;
    if !found then error "request accepted without a free slot"; endif;
    in_flight := 0;
    for t: slot_t do
      if occupied(slot[t]) then in_flight := in_flight + 1; endif;
    endfor;
    slot[best].st := S_PIPE;
    slot[best].stream := input.stream;
    slot[best].page := input.page;
    slot[best].age := in_flight;
    next[1].op := OP_LOOKUP;
    next[1].slot := best;
    next[1].fresh := true;
    next[1].rsv := false;
    next[1].page := input.page;
    next[1].stale := false;
    next[1].overlap := false;
    next[1].seen := shadow[input.page];
  elsif was_hold & hold_valid & !was_window then
    alias w: hold_walker do
      next[1].op := OP_FILL;
      next[1].walker := w;
      next[1].page := walker[w].page;
      next[1].data := walker[w].frame;
      next[1].overlap := walker[w].overlap;
      shadow[walker[w].page].valid := true;
      shadow[walker[w].page].frame := walker[w].frame;
    endalias;
    hold_valid := false;
    undefine hold_walker;
  elsif scans_left > 0 & !(last_scan & waiting) then
    granted := true;
    next[1].op := OP_SCAN;
    next[1].page := NSCAN - scans_left;
    shadow[NSCAN - scans_left].valid := false;
    undefine shadow[NSCAN - scans_left].frame;
    scans_left := scans_left - 1;
  else
    found := false;
    for t: slot_t do
      if was_slot[t].st = S_REPLAY then
        if !found then
          best := t;
          found := true;
        elsif was_slot[t].age < was_slot[best].age then
          best := t;
        endif;
      endif;
    endfor;
    if found then
      next[1].op := OP_LOOKUP;
      next[1].slot := best;
      next[1].fresh := false;
      next[1].rsv := true;
      next[1].walker := was_slot[best].walker;
      next[1].page := was_slot[best].page;
      next[1].stale := false;
      next[1].overlap := false;
      next[1].seen := shadow[was_slot[best].page];
      slot[best].st := S_PIPE;
      undefine slot[best].walker;
    endif;
  endif;
  cover "scan step waits for a request" scans_left > 0 & last_scan & waiting & !granted;
  last_scan := granted;

  -- fill holding register takes one delivered walker
  if !was_hold then
    done := false;
    for w: walk_t do
      if !done & walker[w].st = W_HOLD & was_walker[w].st = W_HOLD & !walker[w].queued then
        done := true;
        hold_valid := true;
        hold_walker := w;
        walker[w].queued := true;
      endif;
    endfor;
  endif;

  -- reservations that a replay did not need
  for w: walk_t do
    if released[w] then free_walker(w); endif;
  endfor;

  -- a free walker goes to the oldest waiting miss
  for w: walk_t do
    if walker[w].st = W_IDLE then
      found := false;
      for t: slot_t do
        if slot[t].st = S_WAIT then
          if !found then
            best := t;
            found := true;
          elsif slot[t].age < slot[best].age then
            best := t;
          endif;
        endif;
      endfor;
      if found then
        slot[best].st := S_REPLAY;
        slot[best].walker := w;
        walker[w].st := W_RSV;
        walker[w].slot := best;
      endif;
    endif;
  endfor;

  -- stale marks of every carrier active in a window cycle
  if was_window then
    for w: walk_t do
      if busy(walker[w]) then
        walker[w].stale := true;
        walker[w].overlap := true;
      endif;
    endfor;
    for k := 2 to 5 do
      if next[k].op = OP_LOOKUP then
        next[k].stale := true;
        next[k].overlap := true;
      elsif next[k].op = OP_FILL then
        next[k].overlap := true;
      endif;
    endfor;
  endif;

  -- invalidation window
  if was_window & pipe[5].op = OP_SCAN & scans_left = 0 &
     forall k: stage_t do k = 5 | k = 6 | pipe[k].op != OP_SCAN endforall &
     next[1].op != OP_SCAN then
    window := false;
    phase := P_DONE;
    cover "window closes with a walker busy" exists w: walk_t do busy(walker[w]) endexists;
  endif;
  if input.start then
    cover "window opens with a fill in the pipeline"
      exists k: stage_t do next[k].op = OP_FILL endexists;
    window := true;
    scans_left := NSCAN;
    phase := P_WINDOW;
  endif;

  pipe := next;

  -- registered ready
  free_count := 0;
  for t: slot_t do
    if slot[t].st = S_FREE then free_count := free_count + 1; endif;
  endfor;
  ready := free_count > 0 &
           !(exists t: slot_t do slot[t].st = S_REPLAY endexists) &
           !hold_valid & !(scans_left > 0 & !last_scan);
end;

-- environment choices of one cycle
ruleset rsp: boolean; start: boolean do
  rule "cycle"
    (rsp | queue_valid) & (!start | (phase = P_CHANGED & !window))
  ==>
  begin
    input.request := false;
    input.rsp_ready := rsp;
    input.returned := false;
    input.start := start;
    cycle();
    undefine input;
  end;

  ruleset st: stream_t; p: page_t do
    rule "cycle with a request"
      (rsp | queue_valid) & (!start | (phase = P_CHANGED & !window)) &
      phase != P_DONE & (ready | (scans_left > 0 & last_scan))
    ==>
    begin
      input.request := true;
      input.stream := st;
      input.page := p;
      input.rsp_ready := rsp;
      input.returned := false;
      input.start := start;
      cycle();
      undefine input;
    end;

    ruleset w: walk_t do
      rule "cycle with a request and a read return"
        (rsp | queue_valid) & (!start | (phase = P_CHANGED & !window)) &
        phase != P_DONE & (ready | (scans_left > 0 & last_scan)) & walker[w].st = W_READ
      ==>
      begin
        input.request := true;
        input.stream := st;
        input.page := p;
        input.rsp_ready := rsp;
        input.returned := true;
        input.walker := w;
        input.start := start;
        cycle();
        undefine input;
      end;
    endruleset;
  endruleset;

  ruleset w: walk_t do
    rule "cycle with a read return"
      (rsp | queue_valid) & (!start | (phase = P_CHANGED & !window)) & walker[w].st = W_READ
    ==>
    begin
      input.request := false;
      input.rsp_ready := rsp;
      input.returned := true;
      input.walker := w;
      input.start := start;
      cycle();
      undefine input;
    end;
  endruleset;
endruleset;

-- software changes page 0 before it invalidates every page
rule "table change"
  phase = P_IDLE & forall w: walk_t do walker[w].st != W_OFF endforall
==>
begin
  pte[0] := F1;
  phase := P_CHANGED;
end;

-- once the window has closed and the pipeline has drained, the scenario
-- starts again from empty TLBs
rule "restart"
  phase = P_DONE & !queue_valid & !hold_valid &
  forall s: slot_t do slot[s].st = S_FREE endforall &
  forall w: walk_t do walker[w].st = W_IDLE | walker[w].st = W_OFF endforall &
  forall k: stage_t do pipe[k].op = OP_NONE endforall
==>
begin
  pte[0] := F0;
  phase := P_IDLE;
  micro.valid := false;
  undefine micro.page;
  undefine micro.frame;
  iotlb_valid := false;
  undefine iotlb;
  for p: page_t do
    shadow[p].valid := false;
    undefine shadow[p].frame;
  endfor;
end;

invariant "TLB entries agree with the tables once the window has closed"
  phase = P_DONE ->
    ((!micro.valid | micro.frame = pte[micro.page]) &
     (!iotlb_valid | iotlb.frame = pte[iotlb.page]));

invariant "a walking slot names a walker that will deliver"
  forall s: slot_t do
    slot[s].st = S_WALK ->
      (walker[slot[s].walker].st = W_READ | walker[slot[s].walker].st = W_CLOSE |
       walker[slot[s].walker].st = W_DELIVER)
  endforall;

invariant "no second walk of a page while the first can be joined or taken"
  forall v: walk_t do forall w: walk_t do
    (v != w & busy(walker[v]) & busy(walker[w]) & !walker[v].stale & !walker[w].stale) ->
      walker[v].page != walker[w].page
  endforall endforall;

liveness "every request can be answered"
  forall s: slot_t do slot[s].st = S_FREE endforall;
