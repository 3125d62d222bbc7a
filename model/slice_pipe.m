-- Stages C (the cipher, cut to one stage), the front buffer, T1 (tag read),
-- T2 (compare), K (commit), D1 (reverse pointer and data read), D2 (merge)
-- and D3 (writes). C never stops. An op is issued only with a credit, and
-- the credit comes back a cycle after the op enters T1. A tag-stage conflict
-- keeps T1's op and the bank hold freezes T1 to D3, while C fills the buffer.
-- One tag set holds both line addresses. Both data lines sit in one cluster
-- and so in one single-port bank with its one-entry pending write. Partition
-- 0 owns line 0 and maybe line 1 and issues two requests, partition 1 owns
-- nothing and issues one, and maintenance issues one INVAL of line 0. Memory
-- answers a fill or a writeback in any cycle after it was asked.

const
  NADDR: 2;
  NLINE: 2;
  NMSHR: 2;
  NPART: 2;
  QDEPTH: 2;
  NCRED: 2;               -- issue credits, one per place of the front buffer
  P0_MAX: 1;              -- MSHR_MAX of partition 0
  S_C: 0;
  S_T1: 1;
  S_T2: 2;
  S_K: 3;
  S_D1: 4;
  S_D2: 5;
  S_D3: 6;

  -- Rules that the architecture note does not state. Setting one false
  -- shows its counterexample.
  BYPASS_D1: true;        -- D1 sees the D2 and D3 writes of older ops
  DECLARE_AFTER_D3: true; -- a declared line stays declared until younger
                          -- ops that read the old tag have passed K
  WAKE_SAME_CYCLE: true;  -- a wake in the retry cycle is not lost
  LATE_STALE: true;       -- K drops the op behind a retry that the queue
                          -- has not yet taken

type
  addr_t: 0..NADDR-1;
  line_t: 0..NLINE-1;
  mshr_t: 0..NMSHR-1;
  part_t: 0..NPART-1;
  slot_t: 0..QDEPTH-1;
  count_t: 0..QDEPTH;
  kind_t: enum { RD, WR, INSTALL, INVAL };
  hold_t: 0..2;            -- cycles a finished declaration still holds
  wait_t: enum { WAIT_ANY_MSHR, WAIT_MSHR, WAIT_LINE };
  fplace_t: 0..NCRED-1;
  fcount_t: 0..NCRED;

  request_r: record
    kind: kind_t;          -- RD or WR
    addr: addr_t;
    data: boolean;
  end;

  op_r: record
    valid: boolean;
    kind: kind_t;
    part: part_t;
    slot: slot_t;
    gen: boolean;
    addr: addr_t;
    data: boolean;
    mshr: mshr_t;
    hit: boolean;
    line: line_t;          -- hit line, victim line, install line or INVAL line
    declares: boolean;     -- line is declared for eviction or invalidation
    reads_bank: boolean;
    rvalid: boolean;       -- D1 result
    raddr: addr_t;
    rdirty: boolean;
    rdata: boolean;
    expect: boolean;       -- value a read hit must return
  end;

  tag_r: record
    valid: boolean;
    line: line_t;
  end;

  bank_r: record
    valid: boolean;
    addr: addr_t;
    dirty: boolean;
    data: boolean;
  end;

  pending_r: record
    valid: boolean;
    line: line_t;
    entry: bank_r;
  end;

  queue_r: record
    req: array [slot_t] of request_r;
    count: count_t;        -- requests written
    issue: count_t;
    commit: count_t;
    gen: boolean;
    blocked: boolean;      -- the queue's own bit, set a cycle after the retry
    waiting: boolean;      -- the wake-up logic at K waits for the cause below
    wait: wait_t;
    wait_mshr: mshr_t;
    wait_line: line_t;
  end;

  phase_t: enum { M_FREE, M_MISS, M_FILLED, M_INSTALLING, M_DONE };

  mshr_r: record
    phase: phase_t;
    addr: addr_t;
    has_line: boolean;
    line: line_t;
    buf: boolean;
    written: boolean;
    read_target: array [part_t] of count_t;
    write_target: array [part_t] of count_t;
    victim: boolean;       -- dirty victim waiting for its B
    victim_addr: addr_t;
  end;

  stage_t: S_C..S_D3;

var
  pipe: array [stage_t] of op_r;
  tag: array [addr_t] of tag_r;
  bank: array [line_t] of bank_r;
  pending: pending_r;
  free: array [line_t] of boolean;
  claimed: array [line_t] of boolean;
  queue: array [part_t] of queue_r;
  mshr: array [mshr_t] of mshr_r;
  mem: array [addr_t] of boolean;
  ghost: array [addr_t] of boolean;
  answered: array [part_t] of count_t;
  maint_left: 0..1;
  hold: array [line_t] of hold_t;   -- declaration tail after D3
  -- Commit, retry and wake reach the queues from registers, a cycle after K.
  late_commit: array [part_t] of boolean;
  late_retry: array [part_t] of boolean;
  late_wake: array [part_t] of boolean;
  wake_carry: array [part_t] of boolean;  -- a wake in the retry cycle, one more cycle
  owned1: boolean;                  -- line 1 is partition 0's too
  fbuf: array [fplace_t] of op_r;   -- front buffer, oldest first
  fcount: fcount_t;
  credits: fcount_t;                -- the crossbar's count
  credit_back: boolean;             -- credit register of the slice

-- HELPERS

procedure clear_op(var op: op_r);
begin
  op.valid := false;
  undefine op.kind;
  undefine op.part;
  undefine op.slot;
  undefine op.gen;
  undefine op.addr;
  undefine op.data;
  undefine op.mshr;
  undefine op.hit;
  undefine op.line;
  op.declares := false;
  op.reads_bank := false;
  undefine op.rvalid;
  undefine op.raddr;
  undefine op.rdirty;
  undefine op.rdata;
  undefine op.expect;
end;

function quota(p: part_t): count_t;
begin
  if p = 0 then return QDEPTH; else return 1; endif;
end;

function targets(p: part_t): 0..QDEPTH * NMSHR * 2;
var n: 0..QDEPTH * NMSHR * 2;
begin
  n := 0;
  for m: mshr_t do n := n + mshr[m].read_target[p] + mshr[m].write_target[p]; endfor;
  return n;
end;

function all_answered(): boolean;
begin
  return forall p: part_t do answered[p] = quota(p) endforall;
end;

-- An install declares the one tag set from T1 until it leaves D3.
function set_declared(): boolean;
begin
  return exists s: stage_t do
    s >= S_T2 & pipe[s].valid & pipe[s].kind = INSTALL
  endexists;
end;

-- Lines declared by older ops from K to D3, and the tail after D3.
function line_declared(l: line_t): boolean;
begin
  return (exists s: stage_t do
            s >= S_D1 & pipe[s].valid & pipe[s].declares & pipe[s].line = l
          endexists) |
         hold[l] > 0;
end;

procedure answer(p: part_t);
begin
  answered[p] := answered[p] + 1;
end;

procedure retire(m: mshr_t; var woken: array [part_t] of boolean);
begin
  mshr[m].phase := M_FREE;
  undefine mshr[m].addr;
  mshr[m].has_line := false;
  undefine mshr[m].line;
  undefine mshr[m].buf;
  mshr[m].written := false;
  for p: part_t do
    mshr[m].read_target[p] := 0;
    mshr[m].write_target[p] := 0;
    if queue[p].waiting then
      if queue[p].wait = WAIT_ANY_MSHR then
        woken[p] := true;
      elsif queue[p].wait = WAIT_MSHR then
        if queue[p].wait_mshr = m then woken[p] := true; endif;
      endif;
    endif;
  endfor;
  mshr[m].victim := false;
  undefine mshr[m].victim_addr;
end;

-- Bank read at D1, through the pending write and, with the bypass, the
-- writes of the ops at D2 and D3 to the same line.
function bank_read(l: line_t): bank_r;
var e: bank_r;
begin
  e := bank[l];
  if pending.valid & pending.line = l then e := pending.entry; endif;
  return e;
end;

-- What an op at D2 or D3 will write to its line, if anything.
function writes_line(op: op_r): boolean;
begin
  return op.valid & (op.kind = INSTALL | op.kind = INVAL |
                     (op.kind = WR & op.hit) | (op.kind = RD & op.declares) |
                     (op.kind = WR & op.declares));
end;

-- Write of one op to its line's reverse pointer and data.
function line_write(op: op_r): bank_r;
var e: bank_r;
begin
  if op.kind = INSTALL then
    e.valid := true;
    e.addr := op.addr;
    e.dirty := mshr[op.mshr].written;
    e.data := mshr[op.mshr].buf;
  elsif op.kind = WR & op.hit then
    e.valid := op.rvalid;
    e.addr := op.raddr;
    e.dirty := true;
    e.data := op.data;
  else
    -- eviction or INVAL empties the line
    e.valid := false;
    e.dirty := false;
    undefine e.addr;
    undefine e.data;
  endif;
  return e;
end;

-- CLOCK

-- issue: 0 bubble, 1 partition 0, 2 partition 1, 3 install, 4 maintenance.
-- fill and bresp name the MSHR that memory answers this cycle, NMSHR for none.
function busy(): boolean;
begin
  return !all_answered() | maint_left > 0 |
         (exists m: mshr_t do mshr[m].phase != M_FREE endexists) |
         (exists s: stage_t do pipe[s].valid endexists) | fcount > 0;
end;

function bank_stall(): boolean;
begin
  return writes_line(pipe[S_D3]) & pending.valid & pipe[S_D1].valid & pipe[S_D1].reads_bank;
end;

function front_stall(): boolean;
begin
  return pipe[S_T1].valid &
         (set_declared() |
          (pipe[S_D3].valid & (pipe[S_D3].kind = INSTALL | pipe[S_D3].kind = INVAL |
                               pipe[S_D3].declares)));
end;

function issue_ok(issue: 0..4): boolean;
begin
  if issue = 0 then return true; endif;
  if credits = 0 then return false; endif;
  if issue = 1 | issue = 2 then
    return !queue[issue - 1].blocked & queue[issue - 1].issue < queue[issue - 1].count;
  elsif issue = 3 then
    return exists m: mshr_t do mshr[m].phase = M_FILLED endexists;
  else
    return maint_left > 0;
  endif;
end;

-- MSHRs held by partition 0, which alone allocates lines
function held_by_p0(): 0..NMSHR;
var n: 0..NMSHR;
begin
  n := 0;
  for m: mshr_t do
    if mshr[m].phase != M_FREE & mshr[m].has_line then n := n + 1; endif;
  endfor;
  return n;
end;

function victim_claimer(l: line_t): mshr_t;
var result: mshr_t;
begin
  for m: mshr_t do
    if mshr[m].phase != M_FREE & mshr[m].has_line then
      if mshr[m].line = l then result := m; endif;
    endif;
  endfor;
  return result;
end;

-- Only a miss of partition 0 with no free line draws a victim.
function victim_draw(): boolean;
begin
  if !pipe[S_K].valid then return false; endif;
  if pipe[S_K].kind != RD & pipe[S_K].kind != WR then return false; endif;
  if pipe[S_K].part != 0 | pipe[S_K].hit then return false; endif;
  return !(exists j: line_t do free[j] endexists);
end;

ruleset issue: 0..4; fill: 0..NMSHR; bresp: 0..NMSHR; victim_pick: line_t do
  rule "clock"
    busy() & issue_ok(issue) &
    (fill < NMSHR -> mshr[fill].phase = M_MISS) &
    (bresp < NMSHR -> mshr[bresp].victim) &
    (victim_pick = 0 | (victim_draw() & owned1))
  ==>
  var stall_front: boolean;
      stall_all: boolean;
      d1_reads: boolean;
      d3_writes: boolean;
      woken: array [part_t] of boolean;
      retried: array [part_t] of boolean;
      committed: array [part_t] of boolean;
      op: op_r;
      newop: op_r;
      e: bank_r;
      p: part_t;
      m: mshr_t;
      found: boolean;
      fresh: mshr_t;
      l: line_t;
      x: addr_t;
      merged: boolean;
      take: boolean;
  begin
    take := false;
    for q: part_t do
      woken[q] := false;
      retried[q] := false;
      committed[q] := false;
    endfor;

    -- memory
    if fill < NMSHR then
      m := fill;
      if !mshr[m].written then mshr[m].buf := mem[mshr[m].addr]; endif;
      ghost[mshr[m].addr] := mshr[m].buf;
      for q: part_t do
        answered[q] := answered[q] + mshr[m].read_target[q];
        mshr[m].read_target[q] := 0;
      endfor;
      if mshr[m].has_line then
        mshr[m].phase := M_FILLED;
      else
        -- no line: written bytes go to memory and their writes are answered
        if mshr[m].written then
          mem[mshr[m].addr] := mshr[m].buf;
          for q: part_t do
            answered[q] := answered[q] + mshr[m].write_target[q];
            mshr[m].write_target[q] := 0;
          endfor;
        endif;
        mshr[m].phase := M_DONE;
      endif;
    endif;
    if bresp < NMSHR then
      m := bresp;
      mshr[m].victim := false;
      undefine mshr[m].victim_addr;
    endif;

    -- stalls
    d1_reads := pipe[S_D1].valid & pipe[S_D1].reads_bank;
    d3_writes := writes_line(pipe[S_D3]);
    stall_all := bank_stall();
    stall_front := front_stall();

    if stall_all then
      -- the pending write retires while the whole pipeline holds
      bank[pending.line] := pending.entry;
      pending.valid := false;
      undefine pending.line;
      undefine pending.entry;
    else
      -- declaration tails
      for j: line_t do
        if hold[j] > 0 then hold[j] := hold[j] - 1; endif;
      endfor;

      -- D3
      op := pipe[S_D3];
      if op.valid then
        if (op.kind = RD | op.kind = WR) & op.hit then
          assert op.rvalid "hit on a line that no longer holds its address";
          assert op.raddr = op.addr "hit on a line that holds another address";
        endif;
        if op.kind = RD & op.hit then
          assert op.rdata = op.expect "read hit returned a stale value";
        endif;
        if op.kind = INSTALL then
          m := op.mshr;
          if tag[op.addr].valid then error "install of a resident address"; endif;
          tag[op.addr].valid := true;
          tag[op.addr].line := op.line;
          claimed[op.line] := false;
          for q: part_t do
            answered[q] := answered[q] + mshr[m].write_target[q];
            mshr[m].write_target[q] := 0;
          endfor;
          mshr[m].phase := M_DONE;
        endif;
        if op.declares then
          -- eviction or INVAL: drop the old tag named by the D1 reverse pointer
          if op.rvalid then
            x := op.raddr;
            if !tag[x].valid | tag[x].line != op.line then error "reverse pointer names no tag"; endif;
            tag[x].valid := false;
            undefine tag[x].line;
            if op.kind = INVAL then
              if op.rdirty then ghost[x] := mem[x]; endif;
            elsif op.rdirty then
              mshr[op.mshr].victim := true;
              mshr[op.mshr].victim_addr := x;
              mem[x] := op.rdata;   -- memory takes the data when B returns; no read can overtake it
            endif;
          endif;
          if op.kind = INVAL then
            free[op.line] := !claimed[op.line];
          endif;
          if DECLARE_AFTER_D3 then hold[op.line] := 2; endif;
        endif;
        if d3_writes then
          e := line_write(op);
          if pending.valid & !d1_reads then
            bank[pending.line] := pending.entry;
          elsif pending.valid then
            error "pending write lost";
          endif;
          pending.valid := true;
          pending.line := op.line;
          pending.entry := e;
        endif;
      elsif pending.valid & !d1_reads then
        bank[pending.line] := pending.entry;
        pending.valid := false;
        undefine pending.line;
        undefine pending.entry;
      endif;

      -- D1
      op := pipe[S_D1];
      if op.valid & op.reads_bank then
        e := bank_read(op.line);
        if BYPASS_D1 then
          if writes_line(pipe[S_D3]) & pipe[S_D3].line = op.line then
            e := line_write(pipe[S_D3]);
          endif;
          if writes_line(pipe[S_D2]) & pipe[S_D2].line = op.line then
            e := line_write(pipe[S_D2]);
          endif;
        endif;
        pipe[S_D1].rvalid := e.valid;
        if e.valid then
          pipe[S_D1].raddr := e.addr;
          pipe[S_D1].rdirty := e.dirty;
          pipe[S_D1].rdata := e.data;
        else
          pipe[S_D1].rdirty := false;
        endif;
      endif;

      -- K
      op := pipe[S_K];
      if op.valid & (op.kind = RD | op.kind = WR) then
        p := op.part;
        if op.gen != queue[p].gen | (LATE_STALE & late_retry[p]) then
          -- squashed by an older retry
          clear_op(pipe[S_K]);
        elsif op.hit then
          if line_declared(op.line) then
            retried[p] := true;
            queue[p].wait := WAIT_LINE;
            queue[p].wait_line := op.line;
          else
            if op.kind = RD then
              pipe[S_K].expect := ghost[op.addr];
              answer(p);
            else
              ghost[op.addr] := op.data;
              answer(p);
            endif;
            pipe[S_K].reads_bank := true;
            committed[p] := true;
          endif;
        else
          found := false;
          merged := false;
          for i: mshr_t do
            if mshr[i].phase != M_FREE & mshr[i].phase != M_DONE & mshr[i].addr = op.addr then
              found := true;
              if op.kind = RD then
                if mshr[i].phase = M_MISS then
                  mshr[i].read_target[p] := mshr[i].read_target[p] + 1;
                else
                  assert mshr[i].buf = ghost[op.addr] "filled MSHR holds a stale line";
                  answer(p);
                endif;
              else
                mshr[i].buf := op.data;
                mshr[i].written := true;
                if mshr[i].phase != M_MISS then ghost[op.addr] := op.data; endif;
                mshr[i].write_target[p] := mshr[i].write_target[p] + 1;
              endif;
              merged := true;
            endif;
            if mshr[i].phase != M_FREE & mshr[i].victim & mshr[i].victim_addr = op.addr then
              found := true;
              retried[p] := true;
              queue[p].wait := WAIT_MSHR;
              queue[p].wait_mshr := i;
            endif;
          endfor;
          if merged & !retried[p] then
            committed[p] := true;
            clear_op(pipe[S_K]);
          elsif !found then
            -- allocate
            if !(exists i: mshr_t do mshr[i].phase = M_FREE endexists) |
               (p = 0 & held_by_p0() >= P0_MAX) then
              retried[p] := true;
              queue[p].wait := WAIT_ANY_MSHR;
            else
              for i: mshr_t do
                if mshr[i].phase = M_FREE then fresh := i; endif;
              endfor;
              m := fresh;
              mshr[m].addr := op.addr;
              mshr[m].has_line := false;
              mshr[m].written := op.kind = WR;
              if op.kind = WR then mshr[m].buf := op.data; else mshr[m].buf := false; endif;
              mshr[m].victim := false;
              if op.kind = WR then
                mshr[m].write_target[p] := mshr[m].write_target[p] + 1;
              else
                mshr[m].read_target[p] := mshr[m].read_target[p] + 1;
              endif;
              mshr[m].phase := M_MISS;
              if p = 0 then
                if exists j: line_t do free[j] endexists then
                  for j: line_t do
                    if free[j] then l := j; endif;
                  endfor;
                  mshr[m].has_line := true;
                  mshr[m].line := l;
                  free[l] := false;
                  claimed[l] := true;
                  clear_op(pipe[S_K]);
                elsif claimed[victim_pick] then
                  retried[p] := true;
                  queue[p].wait := WAIT_MSHR;
                  queue[p].wait_mshr := victim_claimer(victim_pick);
                  mshr[m].phase := M_FREE;
                  undefine mshr[m].addr;
                  undefine mshr[m].buf;
                  mshr[m].written := false;
                  mshr[m].read_target[p] := 0;
                  mshr[m].write_target[p] := 0;
                else
                  l := victim_pick;
                  mshr[m].has_line := true;
                  mshr[m].line := l;
                  claimed[l] := true;
                  pipe[S_K].declares := true;
                  pipe[S_K].reads_bank := true;
                  pipe[S_K].line := l;
                  pipe[S_K].mshr := m;
                endif;
              else
                clear_op(pipe[S_K]);
              endif;
              if !retried[p] then
                committed[p] := true;
              endif;
            endif;
          endif;
        endif;
        if retried[p] then
          clear_op(pipe[S_K]);
          queue[p].waiting := true;
        endif;
      endif;

      -- T1 read; a front stall holds it until the set is written
      op := pipe[S_T1];
      if op.valid & !stall_front & (op.kind = RD | op.kind = WR) then
        pipe[S_T1].hit := tag[op.addr].valid;
        if tag[op.addr].valid then pipe[S_T1].line := tag[op.addr].line; endif;
      endif;

      -- advance
      pipe[S_D3] := pipe[S_D2];
      pipe[S_D2] := pipe[S_D1];
      pipe[S_D1] := pipe[S_K];
      pipe[S_K] := pipe[S_T2];
      if stall_front then
        clear_op(pipe[S_T2]);
      else
        pipe[S_T2] := pipe[S_T1];
        clear_op(pipe[S_T1]);
        take := true;
      endif;
    endif;

    -- FRONT
    -- T1 takes the buffer's head, or the op of C when the buffer is empty.
    -- C and issue go on whatever T1 to D3 do.
    if credit_back then credits := credits + 1; endif;
    credit_back := false;
    if take then
      if fcount > 0 then
        pipe[S_T1] := fbuf[0];
        for i: fplace_t do
          if i + 1 < fcount then fbuf[i] := fbuf[i + 1]; endif;
        endfor;
        fcount := fcount - 1;
        clear_op(fbuf[fcount]);
        credit_back := true;
      elsif pipe[S_C].valid then
        pipe[S_T1] := pipe[S_C];
        clear_op(pipe[S_C]);
        credit_back := true;
      endif;
    endif;
    if pipe[S_C].valid then
      assert fcount < NCRED "front buffer overflows";
      fbuf[fcount] := pipe[S_C];
      fcount := fcount + 1;
    endif;
    clear_op(pipe[S_C]);

        -- issue
        clear_op(newop);
        if issue = 1 | issue = 2 then
          p := issue - 1;
          newop.valid := true;
          newop.kind := queue[p].req[queue[p].issue].kind;
          newop.part := p;
          newop.slot := queue[p].issue;
          newop.gen := queue[p].gen;
          newop.addr := queue[p].req[queue[p].issue].addr;
          newop.data := queue[p].req[queue[p].issue].data;
          queue[p].issue := queue[p].issue + 1;
        elsif issue = 3 then
          found := false;
          for i: mshr_t do
            if mshr[i].phase = M_FILLED & !found then
              found := true;
              m := i;
            endif;
          endfor;
          mshr[m].phase := M_INSTALLING;
          newop.valid := true;
          newop.kind := INSTALL;
          newop.part := 0;
          newop.addr := mshr[m].addr;
          newop.mshr := m;
          newop.line := mshr[m].line;
        elsif issue = 4 then
          maint_left := 0;
          newop.valid := true;
          newop.kind := INVAL;
          newop.part := 0;
          newop.line := 0;
          newop.declares := true;
          newop.reads_bank := true;
        endif;
        if issue != 0 then credits := credits - 1; endif;
        pipe[S_C] := newop;

    -- the queues take last cycle's commit, retry and wake; an issue of this
    -- cycle carries the old generation and does not move the pointer
    for q: part_t do
      if late_retry[q] then
        queue[q].issue := queue[q].commit;
        queue[q].gen := !queue[q].gen;
        queue[q].blocked := true;
      elsif late_commit[q] then
        queue[q].commit := queue[q].commit + 1;
      endif;
      if late_wake[q] & !late_retry[q] then
        queue[q].blocked := false;
      endif;
      late_commit[q] := committed[q];
      late_retry[q] := retried[q];
    endfor;

    -- retirement and wake-up
    for i: mshr_t do
      if mshr[i].phase = M_DONE & !mshr[i].victim then
        retire(i, woken);
      endif;
    endfor;
    for q: part_t do
      if retried[q] & woken[q] & !WAKE_SAME_CYCLE then
        -- the wake went to a partition that was not yet marked waiting
        woken[q] := false;
      endif;
      if queue[q].waiting & !woken[q] then
        if queue[q].wait = WAIT_LINE then
          if !line_declared(queue[q].wait_line) then woken[q] := true; endif;
        endif;
      endif;
      -- A wake in the retry cycle is sent a cycle later, behind the retry,
      -- which the queue would otherwise take last and stay blocked.
      late_wake[q] := (woken[q] & !retried[q]) | wake_carry[q];
      wake_carry[q] := woken[q] & retried[q];
      if woken[q] then
        queue[q].waiting := false;
        undefine queue[q].wait;
        undefine queue[q].wait_mshr;
        undefine queue[q].wait_line;
      endif;
    endfor;
  end;
endruleset;

-- Requests are written into the partition queues at any time.
ruleset p: part_t; k: kind_t; a: addr_t do
  rule "enqueue"
    queue[p].count < quota(p) & (k = RD | k = WR)
  ==>
  begin
    queue[p].req[queue[p].count].kind := k;
    queue[p].req[queue[p].count].addr := a;
    if k = WR then
      queue[p].req[queue[p].count].data := !ghost[a];
    else
      queue[p].req[queue[p].count].data := false;
    endif;
    queue[p].count := queue[p].count + 1;
  end;
endruleset;

-- START

-- Address 0 is resident and clean in line 0 (a write of partition 1 can
-- dirty it). Line 1 is free, or not partition 0's, so that its second miss
-- must evict.
ruleset two_lines: boolean do
  startstate
  begin
    for s: stage_t do clear_op(pipe[s]); endfor;
    for a: addr_t do
      mem[a] := false;
      ghost[a] := false;
      tag[a].valid := false;
      undefine tag[a].line;
    endfor;
    tag[0].valid := true;
    tag[0].line := 0;
    bank[0].valid := true;
    bank[0].addr := 0;
    bank[0].dirty := false;
    bank[0].data := false;
    bank[1].valid := false;
    undefine bank[1].addr;
    bank[1].dirty := false;
    undefine bank[1].data;
    pending.valid := false;
    undefine pending.line;
    undefine pending.entry;
    free[0] := false;
    free[1] := two_lines;
    owned1 := two_lines;
    for l: line_t do
      claimed[l] := false;
      hold[l] := 0;
    endfor;
    for p: part_t do
      for s: slot_t do
        undefine queue[p].req[s];
      endfor;
      queue[p].count := 0;
      queue[p].issue := 0;
      queue[p].commit := 0;
      queue[p].gen := false;
      queue[p].blocked := false;
      queue[p].waiting := false;
      late_commit[p] := false;
      late_retry[p] := false;
      late_wake[p] := false;
      wake_carry[p] := false;
      undefine queue[p].wait;
      undefine queue[p].wait_mshr;
      undefine queue[p].wait_line;
      answered[p] := 0;
    endfor;
    for m: mshr_t do
      mshr[m].phase := M_FREE;
      undefine mshr[m].addr;
      mshr[m].has_line := false;
      undefine mshr[m].line;
      undefine mshr[m].buf;
      mshr[m].written := false;
      for p: part_t do
        mshr[m].read_target[p] := 0;
        mshr[m].write_target[p] := 0;
      endfor;
      mshr[m].victim := false;
      undefine mshr[m].victim_addr;
    endfor;
    maint_left := 1;
    for i: fplace_t do clear_op(fbuf[i]); endfor;
    fcount := 0;
    credits := NCRED;
    credit_back := false;
  end;
endruleset;

-- OWNERSHIP

function rptr_valid(l: line_t): boolean;
begin
  if pending.valid & pending.line = l then return pending.entry.valid; endif;
  return bank[l].valid;
end;

function rptr_addr(l: line_t): addr_t;
begin
  if pending.valid & pending.line = l then return pending.entry.addr; endif;
  return bank[l].addr;
end;

function line_data(l: line_t): boolean;
begin
  if pending.valid & pending.line = l then return pending.entry.data; endif;
  return bank[l].data;
end;

invariant "forward pointer names a line that points back"
  pipe[S_D3].valid | pipe[S_D2].valid |
  (forall a: addr_t do
     tag[a].valid -> (rptr_valid(tag[a].line) & rptr_addr(tag[a].line) = a)
   endforall);

invariant "reverse pointer names a tag that points back"
  pipe[S_D3].valid | pipe[S_D2].valid |
  (forall l: line_t do
     rptr_valid(l) -> (tag[rptr_addr(l)].valid & tag[rptr_addr(l)].line = l)
   endforall);

invariant "a line outside the partition stays unused"
  owned1 | (!free[1] & !claimed[1] & !rptr_valid(1));

invariant "a free line is empty and unclaimed"
  forall l: line_t do free[l] -> (!rptr_valid(l) & !claimed[l]) endforall;

invariant "one MSHR per line"
  forall m: mshr_t do forall n: mshr_t do
    (m != n & mshr[m].phase != M_FREE & mshr[n].phase != M_FREE &
     mshr[m].phase != M_DONE & mshr[n].phase != M_DONE) -> mshr[m].addr != mshr[n].addr
  endforall endforall;

invariant "two MSHRs never hold one line"
  forall m: mshr_t do forall n: mshr_t do
    (m != n & mshr[m].has_line & mshr[n].has_line & mshr[m].phase != M_FREE &
     mshr[n].phase != M_FREE) -> mshr[m].line != mshr[n].line
  endforall endforall;

-- DATA

invariant "a resident idle line holds the last acknowledged value"
  (exists s: stage_t do pipe[s].valid endexists) |
  (forall a: addr_t do
     tag[a].valid -> line_data(tag[a].line) = ghost[a]
   endforall);

-- PROGRESS

-- A blocked partition always has a wake-up still to come, and a finished
-- run has answered every request.
invariant "a blocked partition has a wake on its way"
  forall p: part_t do
    queue[p].blocked -> (queue[p].waiting | late_wake[p] | wake_carry[p])
  endforall;

invariant "a waiting partition can be woken"
  forall p: part_t do
    queue[p].waiting ->
      ((queue[p].wait = WAIT_ANY_MSHR & exists m: mshr_t do mshr[m].phase != M_FREE endexists) |
       (queue[p].wait = WAIT_MSHR & mshr[queue[p].wait_mshr].phase != M_FREE) |
       (queue[p].wait = WAIT_LINE & line_declared(queue[p].wait_line)))
  endforall;

invariant "no request is lost or answered twice"
  forall p: part_t do
    answered[p] + (queue[p].count - queue[p].commit) + targets(p) =
      queue[p].count + (late_commit[p] ? 1 : 0)
  endforall;

invariant "every credit is held by the crossbar or by an op in front of T1"
  credits + fcount + (pipe[S_C].valid ? 1 : 0) + (credit_back ? 1 : 0) = NCRED;
