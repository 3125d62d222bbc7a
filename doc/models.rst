Cutbank-SLC protocol models
===========================

We check the miss path of one slice with two Murphi models before and beside
its RTL. ``model/slice_msgs.m`` treats every commit, fill, install, victim
read, memory response and maintenance operation as one atomic message, so the
steps of different operations interleave in every order. ``model/slice_pipe.m``
steps the slice pipeline one clock at a time with the tables that the
pipeline reads early and writes late. Both run under rumur, and ``make model``
builds and runs them. Neither is part of CI.

Both models are as small as they can be while two requests still meet on one
line, one data line and one MSHR. Idle fields are undefined, so states that
differ only in dead data count as one state.

Message model
-------------

The message model has two partitions with one requester each, two line
addresses, one data line in one cluster, two MSHRs and one writeback-buffer
entry. A line holds two one-bit bytes, so a partial write and the fill merge
can be told apart. Partition 0 has an MSHR minimum of 1 and partition 1 of 0,
and both have a maximum of 2, so the shared pool rule is exercised.

It covers:

- hits, read and write merges into a miss, the filled state, and merges into
  a filled MSHR answered at once
- allocation with a free line or a victim drawn at commit, the victim read as
  a later step, the dirty victim held in the MSHR and written back by it
- write-around misses answered with the memory's B, and full and partial
  stash misses that install
- a younger victim draw that takes over a line reserved by an older miss,
  which then follows the no-eligible-line rule
- an install with no eligible line (cluster draining), which writes the
  written bytes to memory or retires a clean buffer
- CLEAN, INVAL and CLEAN_INVAL of the line, and REASSIGN of its cluster
- memory that answers reads and applies writes of different IDs in any
  order, with one error response (read or write) per run
- retry, the blocked partition and its wake-up on the entry it met or on
  any MSHR retiring

A requester issues two requests per run and maintenance one operation, and
partition 1 only reads and writes whole lines of one address. With these
bounds the model finishes. A write stores the complement of the line's value
when it is issued, which keeps every stale value visible without branching
on data.

The invariants are:

- each tag's forward pointer names a line whose reverse pointer names it back,
  and the other way round
- a free line is empty and unclaimed, an empty unclaimed line is free, a
  claimed line belongs to exactly one MSHR, and an unowned cluster is empty
- at most one MSHR is in its miss phase per line, and at most one memory
  write is in flight per line (from AW until the slice takes the B)
- MSHR use per partition stays within its maximum, and the free MSHRs always
  cover every partition's unused minimum
- a read returns the last acknowledged write, a fill reads the current value
  from memory, a resident line holds the current value, and a line that no
  MSHR, writeback or resident copy holds is current in memory
- a blocked partition has a wake-up still to come

Pipeline model
--------------

The pipeline model has the stages C (the eleven cipher stages cut to one),
the front buffer, T1 (tag read), T2 (compare), K (commit), D1 (reverse
pointer and data read), D2 (merge) and D3 (tag, reverse pointer and data
writes). One tag set holds both line addresses. Two data lines sit in one
cluster and so in one single-port bank with its one-entry pending write.
Partition 0 owns line 0 and, in half of the start states, line 1, and has an
MSHR maximum of 1. It queues two requests. Partition 1 owns no line and
queues one, and maintenance issues one INVAL of line 0. Requests are read or
full-line write hits and misses of either address, and each start has address
0 resident and clean in line 0 (a write of partition 1 can dirty it). Memory
returns a fill or a writeback's B in any cycle after the request. The issue arbiter chooses a bubble, a queued
request of either partition, an install or the maintenance op in every cycle,
and issues only while it holds one of two credits.

It models only the stalls and bypasses of the architecture:

- C never holds. An op leaving C enters T1 when T1 takes an op and the
  buffer is empty, and the buffer otherwise. T1 takes the buffer's head
  first, and the credit comes back one cycle after an op enters T1.
- an install declares the tag set at T1, and a younger T1 read of a declared
  set keeps its op in T1 while a bubble enters T2 (the conflict stops only
  the buffer's pop)
- a tag write at D3 stalls a T1 read in the same cycle
- a miss with a victim declares the victim line at K and the INVAL declares
  its line at issue, and a younger hit on a declared line retries
- a D3 write enters the bank's pending entry, which retires in a cycle with
  no D1 read and forwards to D1, and T1 to D3 hold for one cycle when a D3
  write meets a full pending entry and a D1 read (``hold_back``), while C
  and issue go on
- a retry rewinds the partition's issue pointer, flips its generation so
  younger queued ops are dropped at K, and blocks the partition until its
  wake-up. Installs are never dropped or blocked.
- the queues take a commit, a retry and a wake one cycle after K, as the
  crossbar does from the registered ``commit_o`` and ``wake_o``. An issue in
  that cycle carries the old generation and does not move the pointer. The
  wake-up logic at K marks the partition as waiting at once, and a wake in
  the cycle of the retry reaches the queue one cycle after the retry.

Besides the ownership and data invariants of the message model, it checks
that every request is answered exactly once or is still held by its queue or
an MSHR target, that the reverse pointer a hit reads at D1 names the hit
address, that a waiting partition can be woken, that a partition whose
queue is blocked has a wake on its way, that the front buffer never
overflows, and that every credit is held by the crossbar or by one op in
front of T1.

Results
-------

Times are from ``make model`` on an 8-core machine with rumur 2025.02.02.
The slice_pipe time was taken at a load average near 15, with the late
commit and the front buffer in the model.

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Time
     - Result
   * - slice_msgs
     - 1,344,429
     - 4,436,058
     - 37 s
     - no error
   * - slice_pipe
     - 1,354,659
     - 3,010,146
     - 125 s
     - no error

Each rule below was missing from the architecture and was found by a
counterexample. The model keeps it as a constant, which can be set false to
replay the failure.

.. list-table::
   :header-rows: 1

   * - Constant
     - Model
     - Counterexample
   * - ``WRITEBACK_HAZARD``
     - slice_msgs
     - CLEAN puts the line's data in a writeback entry that has not yet sent
       its AW. A write hit dirties the line, a miss evicts it, and the victim
       write reaches memory first. The older writeback then lands on top.
       Waiting for writes already in flight does not help, because the older
       one is not in flight yet. Fix: a write hit to a line with a busy
       writeback-buffer entry retries until that entry's B.
   * - ``BYPASS_D1``
     - slice_pipe
     - An INVAL of line 0 issues one cycle ahead of a miss that draws line 0
       as its victim. The miss reads the reverse pointer at D1 while the
       INVAL is at D2, so the pending entry does not hold the INVAL's write
       yet. The miss sees the old line and invalidates a tag that is already
       gone. A read hit one cycle behind a write hit of the same line returns
       the old data in the same way. Fix: D1 takes the line from the D2 and
       D3 writes of older ops to the same line before the pending entry and
       the bank.
   * - ``DECLARE_AFTER_D3``
     - slice_pipe
     - A read of the line's address issues three cycles behind an INVAL of
       the line. It reads the still-valid tag at T1 while the INVAL is at D2,
       and reaches K after the INVAL has left D3, so no declaration is in
       flight. It hits a line that no longer holds it. Fix: a declared line
       stays declared until every younger op that read tags before the D3
       write has passed K (one cycle after D3 in the model, two with the
       T1 to T3 stages of the slice).
   * - ``WAKE_SAME_CYCLE``
     - slice_pipe
     - Partition 0 is at its MSHR maximum with one MSHR that waits only for
       its victim's B. Its next miss retries for quota in the cycle in which
       that B arrives and the MSHR retires. The wake of that cycle reaches a
       partition that is not blocked yet, and no other MSHR is left to wake
       it. Fix: a wake in the cycle of the retry releases the partition.
       The cb_mshr unit testbench replays this case (``wake_race``).
   * - ``LATE_STALE``
     - slice_pipe
     - The queue takes a retry one cycle after K. Partition 0 issues a read
       that retries on a line declared by the INVAL and, one cycle behind
       it, a read miss of the other address. The miss still carries the
       current generation at K, allocates and commits. The queue then
       rewinds past it and issues it again, and it is answered twice. Fix:
       K treats an op of the partition whose retry the queue has not taken
       yet as stale. The cb_mshr unit testbench checks the rule with a hit
       right behind a quota retry (``retry_behind``).

The rule that an INVAL leaves a claimed line's free bit clear was confirmed.
Without it the message model reaches a line that is both free and claimed in
six steps (install address 0, a miss of address 1 draws its line, INVAL of
the line).

Rules the models decide
-----------------------

- A hit to a line claimed by an allocation whose victim read has not happened
  needs no retry at the message level, since the line still holds its data.
  The retry is needed only in the pipeline, where the tag was read before the
  victim's tag write. The message model keeps the retry anyway.
- A read hit to a line with a busy writeback-buffer entry is served. Only
  writes wait.
- A fill error answers every target with SLVERR, drops the written bytes
  (a write answered SLVERR has no effect), releases the reserved line and
  still writes back the dirty victim before the MSHR retires.
- A failed writeback is only logged. The model lets memory take the data so
  that later reads stay checkable.
- An MSHR has one memory write in flight at a time on its ID. Its victim goes
  first and its own write (write-around or no-eligible-line) after the
  victim's B.
- A victim draw may take a line that an older miss of the same partition
  reserved and has not installed yet (``TAKE_OVER``). The older MSHR then
  accepts no merges, installs nothing and follows the no-eligible-line rule.
  A miss that meets it retries until it retires. With ``TAKE_OVER`` false the
  draw retries instead, and both versions pass.
- A retry on a declared line wakes when the line is no longer declared, a
  retry on an MSHR or writeback entry wakes when that entry retires, and a
  retry for MSHR quota wakes when any MSHR retires.
- The install reads the MSHR's line buffer at D3, not at issue, because a
  write from an older lookup can still merge into a filled MSHR after the
  install has issued.
- A D3 write that meets a full pending entry and a D1 read of the same bank
  holds T1 to D3 for one cycle while the pending entry retires.
- The fill is taken only after the allocating op's victim read (D3), which
  memory latency guarantees in the slice.

Left out
--------

- Relocation and the rekey walk, and the probes of two epochs.
- SAE and its victims in the writeback buffer, since one tag set with two
  addresses cannot overflow.
- ECC, poison and the reverse-pointer mismatch path.
- Random bits and the retry for lack of them, and the token buckets.
- Partial writes in the pipeline model (every write there is a full line).
- Maintenance by address and by partition, and more than one maintenance
  operation or two requests per requester in one run.
- The length of the credit loop. The model has two credits and a one-stage
  cipher, so it checks that credits and the buffer stay consistent under
  every interleaving of stalls, not that 14 credits cover 14 cycles (an
  assertion in ``cb_front_buf`` and the throughput tests do that).
- The timing of the holds. The model forms ``hold_back`` and the tag-stage
  conflict from the state of the cycle they act in, as the registered holds
  of the RTL are formed from the state their registers took. The response
  hold, the bubble request for a waiting MSHR answer and the two-read case
  of a rekey are not modelled.
- Liveness. rumur's liveness check did not finish on either model, so
  progress is checked by the wake-up invariant and the request accounting
  instead, and a livelock would not be seen.

Running
-------

``make model`` generates each verifier with ``rumur``, compiles it with
``cc -O2 -mcx16`` and runs it with a limit of 300 seconds. A time-out or an
error fails the target, and the log is in ``build/model/``.
