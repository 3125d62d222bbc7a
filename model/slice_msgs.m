-- Two partitions with one requester each, two line addresses, one data line
-- in one cluster that REASSIGN moves between the partitions, two MSHRs and one
-- writeback-buffer entry.
-- A line holds two one-bit bytes so partial writes and the fill merge show.
-- Every commit, fill, install, victim read, memory step and maintenance op is
-- one atomic step, so the steps of different operations interleave freely.

const
  NADDR: 2;
  NPART: 2;
  NMSHR: 2;
  NWB: 1;
  NLINE: 1;
  NBYTE: 2;
  MSHR_MAX: 2;
  ERRORS: 1;   -- memory error responses in one run
  WRITEBACK_HAZARD: true;   -- a write hit waits for a busy writeback of its line
  TAKE_OVER: true;   -- a victim draw may take a line reserved by an older miss
  REQUESTS: 2;   -- requests per partition in one run
  MAINT_OPS: 1;  -- maintenance operations in one run

type
  addr_t: 0..NADDR-1;
  part_t: 0..NPART-1;
  mshr_t: scalarset(NMSHR);
  wb_t: 0..NWB-1;
  line_t: 0..NLINE-1;
  byte_t: 0..NBYTE-1;
  data_t: array [byte_t] of boolean;
  resp_t: enum { OKAY, SLVERR };
  kind_t: enum { RD, WR, STASH };
  req_st_t: enum { Q_IDLE, Q_QUEUED, Q_WAIT };
  phase_t: enum { M_FREE, M_MISS, M_FILLED, M_AROUND, M_WRITE, M_DONE };
  victim_t: enum { V_NONE, V_PENDING, V_HELD, V_SENT };
  target_t: enum { T_NONE, T_RD, T_WR };
  write_t: enum { W_NONE, W_WAIT, W_SENT };
  wake_t: enum { WAKE_MSHR, WAKE_WB, WAKE_ANY_MSHR };

  request_r: record
    st: req_st_t;
    kind: kind_t;
    addr: addr_t;
    data: data_t;
    mask: data_t;
  end;

  block_r: record
    blocked: boolean;
    cause: wake_t;
    mshr: mshr_t;
    wb: wb_t;
  end;

  tag_r: record
    valid: boolean;
    line: line_t;
  end;

  line_r: record
    valid: boolean;     -- reverse pointer valid
    dirty: boolean;
    addr: addr_t;
    data: data_t;
    free: boolean;
    claimed: boolean;
    claimer: mshr_t;
  end;

  cluster_r: record
    owned: boolean;
    owner: part_t;
    draining: boolean;
  end;

  mshr_r: record
    phase: phase_t;
    part: part_t;
    addr: addr_t;
    has_line: boolean;
    line: line_t;
    taken: boolean;        -- a younger miss took the reserved line
    victim_line: line_t;
    buf: data_t;
    written: data_t;
    target: array [part_t] of target_t;
    read_sent: boolean;
    fill_error: boolean;
    write: write_t;
    write_resp: resp_t;
    victim: victim_t;
    victim_addr: addr_t;
    victim_data: data_t;
  end;

  wb_r: record
    busy: boolean;
    sent: boolean;
    addr: addr_t;
    data: data_t;
  end;

  ar_r: record
    valid: boolean;
    addr: addr_t;
  end;

  r_r: record
    valid: boolean;
    data: data_t;
    resp: resp_t;
  end;

  aw_r: record
    valid: boolean;
    addr: addr_t;
    data: data_t;
    mask: data_t;
  end;

  b_r: record
    valid: boolean;
    addr: addr_t;
    resp: resp_t;
  end;

var
  req: array [part_t] of request_r;
  blk: array [part_t] of block_r;
  tag: array [addr_t] of tag_r;
  line: array [line_t] of line_r;
  cluster: array [line_t] of cluster_r;
  mshr: array [mshr_t] of mshr_r;
  wb: array [wb_t] of wb_r;
  ar: array [mshr_t] of ar_r;
  r: array [mshr_t] of r_r;
  aw: array [mshr_t] of aw_r;
  b: array [mshr_t] of b_r;
  wb_aw: array [wb_t] of aw_r;
  wb_b: array [wb_t] of b_r;
  mem: array [addr_t] of data_t;
  ghost: array [addr_t] of data_t;   -- last acknowledged value
  errors_left: 0..ERRORS;
  requests_left: array [part_t] of 0..REQUESTS;
  maint_left: 0..MAINT_OPS;

-- HELPERS

function merge(old: data_t; new: data_t; mask: data_t): data_t;
var result: data_t;
begin
  for i: byte_t do
    if mask[i] then result[i] := new[i]; else result[i] := old[i]; endif;
  endfor;
  return result;
end;

function full(mask: data_t): boolean;
begin
  return forall i: byte_t do mask[i] endforall;
end;

function any(mask: data_t): boolean;
begin
  return exists i: byte_t do mask[i] endexists;
end;

-- A write is in flight from AW until the slice has taken its B.
function writes_in_flight(a: addr_t): 0..NMSHR+NWB;
var n: 0..NMSHR+NWB;
begin
  n := 0;
  for m: mshr_t do
    if (aw[m].valid & aw[m].addr = a) | (b[m].valid & b[m].addr = a) then n := n + 1; endif;
  endfor;
  for w: wb_t do
    if (wb_aw[w].valid & wb_aw[w].addr = a) | (wb_b[w].valid & wb_b[w].addr = a) then n := n + 1; endif;
  endfor;
  return n;
end;

function write_in_flight(a: addr_t): boolean;
begin
  return writes_in_flight(a) > 0;
end;

-- Value memory will hold once the writes in flight land.
function backing(a: addr_t): data_t;
var result: data_t;
begin
  result := mem[a];
  for w: wb_t do
    if wb[w].busy & wb[w].addr = a then result := wb[w].data; endif;
  endfor;
  return result;
end;

-- Partition 0 has a minimum of one MSHR and partition 1 none.
function mshr_min(p: part_t): 0..1;
begin
  if p = 0 then return 1; else return 0; endif;
end;

function used(p: part_t): 0..NMSHR;
var n: 0..NMSHR;
begin
  n := 0;
  for m: mshr_t do
    if mshr[m].phase != M_FREE & mshr[m].part = p then n := n + 1; endif;
  endfor;
  return n;
end;

function free_mshrs(): 0..NMSHR;
var n: 0..NMSHR;
begin
  n := 0;
  for m: mshr_t do
    if mshr[m].phase = M_FREE then n := n + 1; endif;
  endfor;
  return n;
end;

-- Free MSHRs that other partitions may still claim as their minimum.
function reserved_for_others(p: part_t): 0..NMSHR * NPART;
var n: 0..NMSHR * NPART;
begin
  n := 0;
  for q: part_t do
    if q != p & used(q) < mshr_min(q) then n := n + mshr_min(q) - used(q); endif;
  endfor;
  return n;
end;

function unused_minimums(): 0..NMSHR * NPART;
var n: 0..NMSHR * NPART;
begin
  n := 0;
  for q: part_t do
    if used(q) < mshr_min(q) then n := n + mshr_min(q) - used(q); endif;
  endfor;
  return n;
end;

function may_allocate(p: part_t): boolean;
begin
  return used(p) < MSHR_MAX & (used(p) < mshr_min(p) | free_mshrs() > reserved_for_others(p));
end;

function eligible(l: line_t; p: part_t): boolean;
begin
  return cluster[l].owned & cluster[l].owner = p & !cluster[l].draining;
end;

function has_eligible(p: part_t): boolean;
begin
  return exists l: line_t do eligible(l, p) endexists;
end;

function free_line(p: part_t; l: line_t): boolean;
begin
  return eligible(l, p) & line[l].free;
end;

function has_free_line(p: part_t): boolean;
begin
  return exists l: line_t do free_line(p, l) endexists;
end;

-- An MSHR whose miss phase a same-line read or write may merge into.
function mergeable(m: mshr_t): boolean;
begin
  return (mshr[m].phase = M_MISS | mshr[m].phase = M_FILLED) & !mshr[m].taken;
end;

function in_miss_phase(m: mshr_t): boolean;
begin
  return mshr[m].phase = M_MISS | mshr[m].phase = M_FILLED |
         mshr[m].phase = M_AROUND | mshr[m].phase = M_WRITE;
end;

function victim_live(m: mshr_t): boolean;
begin
  return mshr[m].victim = V_HELD | mshr[m].victim = V_SENT;
end;

procedure clear_request(p: part_t);
begin
  req[p].st := Q_IDLE;
  undefine req[p].kind;
  undefine req[p].addr;
  undefine req[p].data;
  undefine req[p].mask;
end;

procedure answer_read(p: part_t; data: data_t; resp: resp_t);
begin
  if resp = OKAY then
    assert data = ghost[req[p].addr] "read returned a stale value";
  endif;
  clear_request(p);
end;

procedure answer_write(p: part_t; resp: resp_t);
begin
  clear_request(p);
end;

procedure retry_on_mshr(p: part_t; m: mshr_t);
begin
  blk[p].blocked := true;
  blk[p].cause := WAKE_MSHR;
  blk[p].mshr := m;
end;

procedure retry_on_wb(p: part_t; w: wb_t);
begin
  blk[p].blocked := true;
  blk[p].cause := WAKE_WB;
  blk[p].wb := w;
end;

procedure retry_on_quota(p: part_t);
begin
  blk[p].blocked := true;
  blk[p].cause := WAKE_ANY_MSHR;
end;

procedure unblock(p: part_t);
begin
  blk[p].blocked := false;
  undefine blk[p].cause;
  undefine blk[p].mshr;
  undefine blk[p].wb;
end;

procedure wake_mshr(m: mshr_t);
begin
  for p: part_t do
    if blk[p].blocked then
      if blk[p].cause = WAKE_ANY_MSHR then
        unblock(p);
      elsif blk[p].cause = WAKE_MSHR then
        if blk[p].mshr = m then unblock(p); endif;
      endif;
    endif;
  endfor;
end;

procedure wake_wb(w: wb_t);
begin
  for p: part_t do
    if blk[p].blocked then
      if blk[p].cause = WAKE_WB then
        if blk[p].wb = w then unblock(p); endif;
      endif;
    endif;
  endfor;
end;

procedure clear_line(l: line_t);
begin
  line[l].valid := false;
  line[l].dirty := false;
  undefine line[l].addr;
  undefine line[l].data;
end;

procedure release_line(m: mshr_t);
var l: line_t;
begin
  l := mshr[m].line;
  line[l].claimed := false;
  undefine line[l].claimer;
  line[l].free := !line[l].valid;
  mshr[m].has_line := false;
  undefine mshr[m].line;
end;

procedure free_mshr(m: mshr_t);
begin
  mshr[m].phase := M_FREE;
  undefine mshr[m].part;
  undefine mshr[m].addr;
  mshr[m].has_line := false;
  undefine mshr[m].line;
  mshr[m].taken := false;
  undefine mshr[m].victim_line;
  undefine mshr[m].buf;
  undefine mshr[m].written;
  for p: part_t do mshr[m].target[p] := T_NONE; endfor;
  mshr[m].read_sent := false;
  mshr[m].fill_error := false;
  mshr[m].write := W_NONE;
  undefine mshr[m].write_resp;
  mshr[m].victim := V_NONE;
  undefine mshr[m].victim_addr;
  undefine mshr[m].victim_data;
end;

-- REQUESTERS

-- A write is partial (byte 0) or full and stores the complement of the
-- line's value when it is issued, so a stale value always differs from the
-- expected one without branching on data. Partition 1 only reads and writes
-- whole lines of address 0 without stash. Both cuts keep the branching down.
ruleset p: part_t; k: kind_t; whole: boolean; a: addr_t do
  rule "issue"
    req[p].st = Q_IDLE & requests_left[p] > 0 & (k = RD -> !whole) &
    (p = 1 -> (a = 0 & (k = RD | (k = WR & whole))))
  ==>
  begin
    requests_left[p] := requests_left[p] - 1;
    req[p].st := Q_QUEUED;
    req[p].kind := k;
    req[p].addr := a;
    if k = RD then
      undefine req[p].data;
      undefine req[p].mask;
    else
      req[p].data[0] := !ghost[a][0];
      req[p].data[1] := !ghost[a][1];
      req[p].mask[0] := true;
      req[p].mask[1] := whole;
    endif;
  end;
endruleset;

-- COMMIT

-- A lookup and its K-stage decision. The victim choice v is the random draw
-- and only matters for an allocating miss with no free line.
ruleset p: part_t; v: line_t do
  rule "commit"
    req[p].st = Q_QUEUED & !blk[p].blocked
  ==>
  var a: addr_t;
      l: line_t;
      m: mshr_t;
      found: boolean;
      merge_m: mshr_t;
      conflict: boolean;
      conflict_mshr: boolean;
      conflict_m: mshr_t;
      conflict_w: wb_t;
      fresh: mshr_t;
      want_line: boolean;
  begin
    a := req[p].addr;

    if tag[a].valid then
      -- hit
      l := tag[a].line;
      if line[l].claimed then
        retry_on_mshr(p, line[l].claimer);
        return;
      endif;
      -- A write hit behind a CLEAN of its line waits for that writeback's B.
      -- Otherwise the line can be dirtied, evicted and written to memory
      -- before the older writeback has even been sent.
      if req[p].kind != RD & WRITEBACK_HAZARD then
        for w: wb_t do
          if wb[w].busy & wb[w].addr = a then
            retry_on_wb(p, w);
            return;
          endif;
        endfor;
      endif;
      if req[p].kind = RD then
        answer_read(p, line[l].data, OKAY);
      else
        line[l].data := merge(line[l].data, req[p].data, req[p].mask);
        line[l].dirty := true;
        ghost[a] := merge(ghost[a], req[p].data, req[p].mask);
        answer_write(p, OKAY);
      endif;
      return;
    endif;

    -- miss: look for an MSHR or writeback entry on this line
    found := false;
    conflict := false;
    for i: mshr_t do
      if mshr[i].phase != M_FREE then
        if in_miss_phase(i) & mshr[i].addr = a then
          if mergeable(i) & !found then
            found := true;
            merge_m := i;
          else
            conflict := true;
            conflict_mshr := true;
            conflict_m := i;
          endif;
        endif;
        if victim_live(i) & mshr[i].victim_addr = a then
          conflict := true;
          conflict_mshr := true;
          conflict_m := i;
        endif;
      endif;
    endfor;
    for w: wb_t do
      if wb[w].busy & wb[w].addr = a then
        conflict := true;
        conflict_mshr := false;
        conflict_w := w;
      endif;
    endfor;

    if conflict then
      if conflict_mshr then retry_on_mshr(p, conflict_m); else retry_on_wb(p, conflict_w); endif;
      return;
    endif;

    if found then
      m := merge_m;
      if mshr[m].target[p] != T_NONE then error "two targets from one requester"; endif;
      if req[p].kind = RD then
        if mshr[m].phase = M_FILLED then
          answer_read(p, mshr[m].buf, OKAY);
        else
          mshr[m].target[p] := T_RD;
          req[p].st := Q_WAIT;
        endif;
      else
        mshr[m].buf := merge(mshr[m].buf, req[p].data, req[p].mask);
        mshr[m].written := merge(mshr[m].written, req[p].mask, req[p].mask);
        if mshr[m].phase = M_FILLED then
          ghost[a] := merge(ghost[a], req[p].data, req[p].mask);
        endif;
        mshr[m].target[p] := T_WR;
        req[p].st := Q_WAIT;
      endif;
      return;
    endif;

    -- allocate
    if !may_allocate(p) then
      retry_on_quota(p);
      return;
    endif;

    want_line := req[p].kind != WR & has_eligible(p);
    if want_line & !has_free_line(p) then
      if !eligible(v, p) then
        -- not this draw
        return;
      endif;
      if line[v].claimed & !TAKE_OVER then
        retry_on_mshr(p, line[v].claimer);
        return;
      endif;
    endif;

    for i: mshr_t do
      if mshr[i].phase = M_FREE then fresh := i; endif;
    endfor;
    m := fresh;
    mshr[m].part := p;
    mshr[m].addr := a;
    mshr[m].taken := false;
    mshr[m].read_sent := false;
    mshr[m].fill_error := false;
    for i: byte_t do
      mshr[m].written[i] := false;
      mshr[m].buf[i] := false;
    endfor;
    mshr[m].victim := V_NONE;

    if want_line then
      if has_free_line(p) then
        for i: line_t do
          if free_line(p, i) then l := i; endif;
        endfor;
      else
        l := v;
        mshr[m].victim := V_PENDING;
        mshr[m].victim_line := l;
        if line[l].claimed then
          -- the older miss loses its line and installs nothing
          mshr[line[l].claimer].has_line := false;
          undefine mshr[line[l].claimer].line;
          mshr[line[l].claimer].taken := true;
        endif;
      endif;
      line[l].free := false;
      line[l].claimed := true;
      line[l].claimer := m;
      mshr[m].has_line := true;
      mshr[m].line := l;
    else
      mshr[m].has_line := false;
      undefine mshr[m].line;
    endif;

    if req[p].kind = RD then
      mshr[m].phase := M_MISS;
      mshr[m].target[p] := T_RD;
    elsif req[p].kind = WR then
      mshr[m].phase := M_AROUND;
      mshr[m].buf := req[p].data;
      mshr[m].written := req[p].mask;
      mshr[m].write := W_WAIT;
      mshr[m].target[p] := T_WR;
    else
      mshr[m].buf := req[p].data;
      mshr[m].written := req[p].mask;
      mshr[m].target[p] := T_WR;
      if full(req[p].mask) then
        -- a full-line stash needs no memory read
        mshr[m].phase := M_FILLED;
        ghost[a] := req[p].data;
      else
        mshr[m].phase := M_MISS;
      endif;
    endif;
    req[p].st := Q_WAIT;
  end;
endruleset;

-- VICTIM READ (D3 of the allocating op)

ruleset m: mshr_t do
  rule "victim read"
    mshr[m].phase != M_FREE & mshr[m].victim = V_PENDING
  ==>
  var l: line_t;
      x: addr_t;
  begin
    l := mshr[m].victim_line;
    undefine mshr[m].victim_line;
    if line[l].valid then
      x := line[l].addr;
      if !tag[x].valid | tag[x].line != l then error "reverse pointer names no tag"; endif;
      tag[x].valid := false;
      undefine tag[x].line;
      if line[l].dirty then
        mshr[m].victim := V_HELD;
        mshr[m].victim_addr := x;
        mshr[m].victim_data := line[l].data;
      else
        mshr[m].victim := V_NONE;
      endif;
      clear_line(l);
    else
      -- a by-line INVAL got there first
      mshr[m].victim := V_NONE;
    endif;
  end;
endruleset;

-- MEMORY READ AND FILL

ruleset m: mshr_t do
  rule "send AR"
    mshr[m].phase = M_MISS & !mshr[m].read_sent & !ar[m].valid & !r[m].valid &
    !write_in_flight(mshr[m].addr)
  ==>
  begin
    ar[m].valid := true;
    ar[m].addr := mshr[m].addr;
    mshr[m].read_sent := true;
  end;

  rule "memory R"
    ar[m].valid
  ==>
  begin
    r[m].valid := true;
    r[m].data := mem[ar[m].addr];
    r[m].resp := OKAY;
    ar[m].valid := false;
    undefine ar[m].addr;
  end;

  rule "memory R error"
    ar[m].valid & errors_left > 0
  ==>
  begin
    errors_left := errors_left - 1;
    r[m].valid := true;
    undefine r[m].data;
    r[m].resp := SLVERR;
    ar[m].valid := false;
    undefine ar[m].addr;
  end;

  rule "take R"
    r[m].valid & mshr[m].victim != V_PENDING
  ==>
  var a: addr_t;
  begin
    if mshr[m].phase != M_MISS | !mshr[m].read_sent then error "R for an MSHR not waiting for a fill"; endif;
    a := mshr[m].addr;
    if r[m].resp = OKAY then
      assert r[m].data = ghost[a] "fill read a stale line from memory";
      mshr[m].buf := merge(r[m].data, mshr[m].buf, mshr[m].written);
      ghost[a] := mshr[m].buf;
      for p: part_t do
        if mshr[m].target[p] = T_RD then
          mshr[m].target[p] := T_NONE;
          answer_read(p, mshr[m].buf, OKAY);
        endif;
      endfor;
      mshr[m].phase := M_FILLED;
    else
      -- the fill failed: every target gets SLVERR and the written bytes are dropped
      for p: part_t do
        if mshr[m].target[p] = T_RD then
          mshr[m].target[p] := T_NONE;
          answer_read(p, mshr[m].buf, SLVERR);
        elsif mshr[m].target[p] = T_WR then
          mshr[m].target[p] := T_NONE;
          answer_write(p, SLVERR);
        endif;
      endfor;
      mshr[m].fill_error := true;
      if mshr[m].has_line then release_line(m); endif;
      mshr[m].phase := M_DONE;
    endif;
    r[m].valid := false;
    undefine r[m].data;
    undefine r[m].resp;
  end;
endruleset;

-- INSTALL

ruleset m: mshr_t do
  rule "install"
    mshr[m].phase = M_FILLED & mshr[m].victim != V_PENDING
  ==>
  var l: line_t;
      a: addr_t;
  begin
    a := mshr[m].addr;
    if mshr[m].has_line & eligible(mshr[m].line, mshr[m].part) then
      l := mshr[m].line;
      if line[l].valid then error "install over a resident line"; endif;
      if tag[a].valid then error "install of a resident address"; endif;
      tag[a].valid := true;
      tag[a].line := l;
      line[l].valid := true;
      line[l].addr := a;
      line[l].data := mshr[m].buf;
      line[l].dirty := any(mshr[m].written);
      line[l].claimed := false;
      undefine line[l].claimer;
      line[l].free := false;
      mshr[m].has_line := false;
      undefine mshr[m].line;
      for p: part_t do
        if mshr[m].target[p] = T_WR then
          mshr[m].target[p] := T_NONE;
          answer_write(p, OKAY);
        endif;
      endfor;
      mshr[m].phase := M_DONE;
    else
      -- no eligible line: written bytes go to memory, a clean buffer is dropped
      if mshr[m].has_line then release_line(m); endif;
      if any(mshr[m].written) then
        mshr[m].phase := M_WRITE;
        mshr[m].write := W_WAIT;
      else
        mshr[m].phase := M_DONE;
      endif;
    endif;
  end;
endruleset;

-- MEMORY WRITES

ruleset m: mshr_t do
  rule "send victim AW"
    mshr[m].victim = V_HELD & !aw[m].valid & !b[m].valid &
    !write_in_flight(mshr[m].victim_addr)
  ==>
  begin
    aw[m].valid := true;
    aw[m].addr := mshr[m].victim_addr;
    aw[m].data := mshr[m].victim_data;
    for i: byte_t do aw[m].mask[i] := true; endfor;
    mshr[m].victim := V_SENT;
  end;

  -- The MSHR's own write goes after its victim, so one AWID has one write.
  rule "send AW"
    mshr[m].write = W_WAIT & mshr[m].victim = V_NONE & !aw[m].valid & !b[m].valid &
    !write_in_flight(mshr[m].addr)
  ==>
  begin
    aw[m].valid := true;
    aw[m].addr := mshr[m].addr;
    aw[m].data := mshr[m].buf;
    aw[m].mask := mshr[m].written;
    mshr[m].write := W_SENT;
  end;

  rule "take B"
    b[m].valid
  ==>
  var a: addr_t;
  begin
    if mshr[m].victim = V_SENT then
      if b[m].addr != mshr[m].victim_addr then error "victim B for another line"; endif;
      mshr[m].victim := V_NONE;
      undefine mshr[m].victim_addr;
      undefine mshr[m].victim_data;
    elsif mshr[m].write = W_SENT then
      a := mshr[m].addr;
      if b[m].addr != a then error "write B for another line"; endif;
      if mshr[m].phase = M_AROUND & b[m].resp = OKAY then
        ghost[a] := merge(ghost[a], mshr[m].buf, mshr[m].written);
      endif;
      for p: part_t do
        if mshr[m].target[p] = T_WR then
          mshr[m].target[p] := T_NONE;
          answer_write(p, b[m].resp);
        endif;
      endfor;
      mshr[m].write := W_NONE;
      mshr[m].phase := M_DONE;
    else
      error "B for an MSHR with no write in flight";
    endif;
    b[m].valid := false;
    undefine b[m].addr;
    undefine b[m].resp;
  end;

  rule "retire"
    mshr[m].phase = M_DONE & mshr[m].victim = V_NONE & mshr[m].write = W_NONE
  ==>
  begin
    for p: part_t do
      if mshr[m].target[p] != T_NONE then error "MSHR retired with a target"; endif;
    endfor;
    if mshr[m].has_line then error "MSHR retired holding a line"; endif;
    free_mshr(m);
    wake_mshr(m);
  end;
endruleset;

ruleset w: wb_t do
  rule "send writeback AW"
    wb[w].busy & !wb[w].sent & !wb_aw[w].valid & !wb_b[w].valid &
    !write_in_flight(wb[w].addr)
  ==>
  begin
    wb_aw[w].valid := true;
    wb_aw[w].addr := wb[w].addr;
    wb_aw[w].data := wb[w].data;
    for i: byte_t do wb_aw[w].mask[i] := true; endfor;
    wb[w].sent := true;
  end;

  rule "take writeback B"
    wb_b[w].valid
  ==>
  begin
    if !wb[w].busy | !wb[w].sent then error "B for an idle writeback entry"; endif;
    wb[w].busy := false;
    wb[w].sent := false;
    undefine wb[w].addr;
    undefine wb[w].data;
    wb_b[w].valid := false;
    undefine wb_b[w].addr;
    undefine wb_b[w].resp;
    wake_wb(w);
  end;
endruleset;

-- Memory applies writes of different IDs in any order. A write-around that
-- fails leaves memory alone. A failed writeback still lands here, because the
-- slice can only log it and the model would otherwise lose track of the value.
procedure memory_write(var w: aw_r; var resp: b_r; e: resp_t; around: boolean);
begin
  if e = OKAY | !around then
    mem[w.addr] := merge(mem[w.addr], w.data, w.mask);
  endif;
  resp.valid := true;
  resp.addr := w.addr;
  resp.resp := e;
  w.valid := false;
  undefine w.addr;
  undefine w.data;
  undefine w.mask;
end;

ruleset i: mshr_t; e: resp_t do
  rule "memory B"
    aw[i].valid & !b[i].valid & (e = SLVERR -> errors_left > 0)
  ==>
  begin
    if e = SLVERR then errors_left := errors_left - 1; endif;
    memory_write(aw[i], b[i], e, mshr[i].phase = M_AROUND & mshr[i].write = W_SENT);
  end;
endruleset;

ruleset i: wb_t; e: resp_t do
  rule "memory writeback B"
    wb_aw[i].valid & !wb_b[i].valid & (e = SLVERR -> errors_left > 0)
  ==>
  begin
    if e = SLVERR then errors_left := errors_left - 1; endif;
    memory_write(wb_aw[i], wb_b[i], e, false);
  end;
endruleset;

-- MAINTENANCE BY LINE

procedure to_writeback(l: line_t);
var w: wb_t;
begin
  for i: wb_t do
    if !wb[i].busy then w := i; endif;
  endfor;
  wb[w].busy := true;
  wb[w].sent := false;
  wb[w].addr := line[l].addr;
  wb[w].data := line[l].data;
  line[l].dirty := false;
end;

procedure invalidate(l: line_t);
var x: addr_t;
begin
  x := line[l].addr;
  if line[l].dirty then ghost[x] := backing(x); endif;
  tag[x].valid := false;
  undefine tag[x].line;
  clear_line(l);
  -- a line that an allocation has claimed stays taken
  line[l].free := !line[l].claimed;
end;

function wb_free(): boolean;
begin
  return exists i: wb_t do !wb[i].busy endexists;
end;

ruleset l: line_t do
  rule "CLEAN line"
    line[l].valid & line[l].dirty & wb_free()
  & maint_left > 0
  ==>
  begin
    maint_left := maint_left - 1;
    to_writeback(l);
  end;

  rule "INVAL line"
    line[l].valid
  & maint_left > 0
  ==>
  begin
    maint_left := maint_left - 1;
    invalidate(l);
  end;

  rule "CLEAN_INVAL line"
    line[l].valid & (!line[l].dirty | wb_free())
  & maint_left > 0
  ==>
  begin
    maint_left := maint_left - 1;
    if line[l].dirty then to_writeback(l); endif;
    invalidate(l);
  end;

  rule "REASSIGN start"
    cluster[l].owned & !cluster[l].draining
  & maint_left > 0
  ==>
  begin
    maint_left := maint_left - 1;
    cluster[l].draining := true;
  end;

  rule "REASSIGN finish"
    cluster[l].draining & !line[l].valid & !line[l].claimed & wb_free()
  ==>
  begin
    cluster[l].owner := NPART - 1 - cluster[l].owner;
    cluster[l].draining := false;
  end;
endruleset;

-- START

startstate
begin
  for p: part_t do
    clear_request(p);
    blk[p].blocked := false;
    undefine blk[p].cause;
    undefine blk[p].mshr;
    undefine blk[p].wb;
  endfor;
  for a: addr_t do
    tag[a].valid := false;
    undefine tag[a].line;
    for i: byte_t do
      mem[a][i] := false;
      ghost[a][i] := false;
    endfor;
  endfor;
  errors_left := ERRORS;
  for p: part_t do requests_left[p] := REQUESTS; endfor;
  maint_left := MAINT_OPS;
  for l: line_t do
    clear_line(l);
    line[l].free := true;
    line[l].claimed := false;
    undefine line[l].claimer;
    cluster[l].owned := true;
    cluster[l].owner := 0;
    cluster[l].draining := false;
  endfor;
  for m: mshr_t do
    free_mshr(m);
    ar[m].valid := false;
    undefine ar[m].addr;
    r[m].valid := false;
    undefine r[m].data;
    undefine r[m].resp;
  endfor;
  for w: wb_t do
    wb[w].busy := false;
    wb[w].sent := false;
    undefine wb[w].addr;
    undefine wb[w].data;
  endfor;
  for i: mshr_t do
    aw[i].valid := false;
    undefine aw[i].addr;
    undefine aw[i].data;
    undefine aw[i].mask;
    b[i].valid := false;
    undefine b[i].addr;
    undefine b[i].resp;
  endfor;
  for i: wb_t do
    wb_aw[i].valid := false;
    undefine wb_aw[i].addr;
    undefine wb_aw[i].data;
    undefine wb_aw[i].mask;
    wb_b[i].valid := false;
    undefine wb_b[i].addr;
    undefine wb_b[i].resp;
  endfor;
end;

-- OWNERSHIP

invariant "forward pointer names a line that points back"
  forall a: addr_t do
    tag[a].valid -> (line[tag[a].line].valid & line[tag[a].line].addr = a)
  endforall;

invariant "reverse pointer names a tag that points back"
  forall l: line_t do
    line[l].valid -> (tag[line[l].addr].valid & tag[line[l].addr].line = l)
  endforall;

invariant "a free line is empty and unclaimed"
  forall l: line_t do
    line[l].free -> (!line[l].valid & !line[l].claimed)
  endforall;

invariant "an empty unclaimed line is free"
  forall l: line_t do
    (!line[l].valid & !line[l].claimed) -> line[l].free
  endforall;

invariant "a claimed line belongs to its MSHR"
  forall l: line_t do
    line[l].claimed -> (mshr[line[l].claimer].phase != M_FREE &
                        mshr[line[l].claimer].has_line &
                        mshr[line[l].claimer].line = l)
  endforall;

invariant "an MSHR line is claimed by it"
  forall m: mshr_t do
    (mshr[m].phase != M_FREE & mshr[m].has_line) ->
      (line[mshr[m].line].claimed & line[mshr[m].line].claimer = m)
  endforall;

invariant "an unowned cluster is empty"
  forall l: line_t do
    !cluster[l].owned -> (!line[l].valid & !line[l].claimed)
  endforall;

invariant "one MSHR in miss phase per line"
  forall m: mshr_t do forall n: mshr_t do
    (m != n & in_miss_phase(m) & in_miss_phase(n)) -> mshr[m].addr != mshr[n].addr
  endforall endforall;

invariant "one memory write in flight per line"
  forall a: addr_t do writes_in_flight(a) <= 1 endforall;

invariant "MSHR quota and reserved minimums"
  (forall p: part_t do used(p) <= MSHR_MAX endforall) &
  free_mshrs() >= unused_minimums();

-- DATA

invariant "a resident line holds the last acknowledged value"
  forall a: addr_t do
    tag[a].valid -> line[tag[a].line].data = ghost[a]
  endforall;

invariant "an idle line is current in memory"
  forall a: addr_t do
    (!tag[a].valid & !write_in_flight(a) &
     !(exists m: mshr_t do mshr[m].phase != M_FREE &
         ((in_miss_phase(m) & mshr[m].addr = a) | (victim_live(m) & mshr[m].victim_addr = a) |
          mshr[m].victim = V_PENDING) endexists) &
     !(exists w: wb_t do wb[w].busy & wb[w].addr = a endexists)) ->
      mem[a] = ghost[a]
  endforall;

-- PROGRESS

invariant "a blocked partition can be woken"
  forall p: part_t do
    blk[p].blocked ->
      ((blk[p].cause = WAKE_ANY_MSHR & exists m: mshr_t do mshr[m].phase != M_FREE endexists) |
       (blk[p].cause = WAKE_MSHR & mshr[blk[p].mshr].phase != M_FREE) |
       (blk[p].cause = WAKE_WB & wb[blk[p].wb].busy))
  endforall;
