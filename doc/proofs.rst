Cutbank-SLC proofs
==================

SymbiYosys proves the issue arbiter, the queues and the slice issue stage at
small sizes, and it checks the MSHR file and the same-ID order of an
upstream port to bounded depths that hold all their goals. The
noninterference of one partition between two slices is checked from a warm
cache to a bounded depth that holds all its goals, with every decision that
fixes the partition's later outcomes compared as it is made. The pointers
of a slice are checked from a warm cache to bounded depths that hold all
but one goal, so they are not proved. Every harness in ``formal/`` drives the units' inputs freely
within the contract stated by ``assume``, and states each property as a
clocked ``assert property`` of one expression or as an immediate assertion.

Every proof also has reach goals, which show that the proof gets to the
states its property is about. A proof whose goals are not all reached within
its depth is not proved, and it fails like a counterexample.

Running the proofs
------------------

``make formal`` runs ``JOBS`` proofs at once and prints
``PASS formal.<name> (<seconds> s, goals at steps ...)`` or
``FAIL formal.<name>: <reason>`` for each. An entry of ``FORMAL_PROOFS`` in
``formal/formal.mk`` names its sby file and its tasks, and it passes only when
every task passes within ``FORMAL_LIMIT`` (5,400 s). A time-out, a crash, an
undecided proof and an unreached goal all fail.

The goals of the unit proofs are checked by a cover task. It elaborates the
harness with ``Reach`` set above the number of goals, which keeps a sticky
flag per goal and asserts that not every flag is set. Every other assertion
is removed from the model, and the assumptions stay. The task runs abc bmc3
with ``expect fail``, so it passes only when the engine finds a trace in
which every goal has held, and ``formal/cover_steps.py`` then reads from that
trace the first step at which each goal held. Steps count clock cycles from
step 0. Where the trace leaves a goal undefined, it is printed as ``<=N``, N
being the step at which the engine saw every goal.

The whole-slice proofs and ``port_order`` check their goals and their
properties in one run instead (the ``goals`` tasks). The harness keeps its
own assertions and adds one named assertion per goal that the goal never
holds, and abc bmc3 solves every output to the task's depth (``-a``). The
task passes when the engine ends normally after every step of the depth,
every goal assertion has failed, and no other assertion has.
``formal/goal_steps.py`` decides this from the engine's log and the model's
output names, and prints the step at which each goal first fails, which is
the first step at which the goal can hold under the contract. sby itself
calls such a run undecided, because it reads only the first failed output of
bmc3, so its verdict is not used for these tasks.

Every laid-out unit holds its registers in reset for one clock edge after its
``rst_ni`` rises (``cb_rst_stage``). The harnesses of ``port_order``,
``mshr_lines``, ``slice_persist`` and the whole-slice proofs therefore drive
the units' reset from ``formal/unit_reset.sv``, which is low in step 0 only,
and hold their own reset low in steps 0 and 1. Their contracts, models and
checkers run on their own reset, so they leave reset at step 2 together with
the units, and an input that a unit drops in step 1 is dropped by the
harness too. The cipher stand-in holds one stage, as each unit of cb_cipher
does. The pointer checker is bound into cb_slice and runs on the units'
reset, but its quiet point needs two cycles without issue, so it checks
nothing before step 3. The arbiter and queue proofs drive units without a
stage, and their reset is low in step 0 only.

The proof front end rejects the implication and ``$onehot0`` in the RTL's own
assertions, so the flow reads a build copy of each RTL file in which every
labelled ``assert property`` statement and every ``assert final`` statement is
blanked, with line numbers kept and the logic unchanged. The harnesses
restate what they prove.

Where a property is also wanted in simulation, it lives in a checker module of
its own (``formal/*_check.sv``). The proof harness instantiates the checker on
the unit, and a bind file (``formal/*_bind.sv``) attaches the same checker to
every instance of the unit in its unit testbench. Those runs use the second
simulator. The whole-slice checkers run in ``formal/tb_slice_pair.sv``, which
is described below.

Results
-------

Run times are wall times of one entry (cover task and proof, or goals
tasks) on the shared development machine, and include reading the RTL. The
unit rows and ``port_order`` are from ``make formal
FORMAL_PROOFS=<entry>`` on commit d5e8e3b, whose RTL is that of commit
f96e05b, with each entry alone on one core (``taskset``) at a load of 6 to 14
on the machine's eight cores. The arbiter and queue entries gave the same
goal steps on commit 720f5f1, before the reset stage. The noninterference
row is described under Goals and depth. The pointers row is from the goals
tasks described under Pointers, which ran on the RTL of commit ae50db1,
before the reset stage and before cb_maint, cb_slice, cb_slice_ctl,
cb_data_free and the crossbar's ingress changed.

.. list-table::
   :header-rows: 1
   :widths: 14 18 30 13 15 10

   * - Proof
     - Unit and size
     - What is proved
     - Engine and depth
     - Goals, first step
     - Run time
   * - ``issue_arb_grants``
     - cb_issue_arb, 4 partitions, 2-bit weights, any share 0 to 15
     - A partition that stays eligible sees at most S grants to others before
       its own (S is the sum of the other partitions' served weights). One
       grant per cycle at most, only in an issue slot, only to an eligible
       partition, and a slot with any work is never idle.
     - abc pdr, unbounded
     - tight bound 9, service wait 18
     - 2 s
   * - ``issue_arb_slots``
     - as above
     - A partition that stays eligible is granted within
       ``ceil((S + 1 + 2 * REKEY_SHARE) * 16 / (16 - REKEY_SHARE))`` issue
       slots, the bound of *Cutbank-SLC interface specification*, section
       Issue and memory rates.
     - smtbmc with bitwuzla, k-induction of length 4
     - tight bound 18, service wait 18
     - 5 s
   * - ``issue_arb_grants8``
     - cb_issue_arb, 8 partitions, 2-bit weights
     - The grant count of ``issue_arb_grants`` for a partition that the
       solver picks, with the rotation lemmas below.
     - smtbmc with bitwuzla, k-induction of length 1
     - tight bound 18, service wait 18
     - 13 s
   * - ``issue_arb_grants16``
     - cb_issue_arb, 16 partitions, 1-bit weights
     - The grant count of ``issue_arb_grants8`` at the slice's partition
       count, where every quantum is one grant.
     - smtbmc with bitwuzla, k-induction of length 1
     - tight bound 18, service wait 18
     - 6 s
   * - ``issue_arb_pairs16``
     - cb_issue_arb, 16 partitions, 8-bit weights
     - While a partition that the solver picks waits, each other partition
       is granted at most its quantum, and these counts add up, in steps, to
       at most S grants to others (see Grant bound at 16 partitions).
     - smtbmc with yices, k-induction of length 1, and abc pdr, four tasks
     - full quantum of two or more 18, service wait 18
     - 91 s (``make formal`` on commit f11d355)
   * - ``queue_pointers``
     - cb_fifo and cb_part_queue, depth 3
     - Count within depth, commit <= issue <= write on the ring, and both
       units (the queue's entries kept beside it, as in the crossbar) match a
       shift-register reference queue through any mix of push,
       issue, commit, retry and wake, so nothing is lost, duplicated or
       reordered across a rewind.
     - abc pdr, unbounded
     - FIFO wrap 4, queue wrap 4, rewind of two 5
     - 2 s
   * - ``slice_persist``
     - cb_xbar_slice, 4 partitions, queues of depth 2, 2 ingress entries,
       2 write slots per port and 2 issue credits
     - A partition that is eligible (an install offer, or an unissued entry
       in a queue that is not blocked) stays eligible until it is granted or
       its own request is retried, and its grant always takes its install or
       its oldest unissued request.
     - abc pdr, unbounded
     - queued grant after two 6, install 2, grant after retry 8
     - 19 s
   * - ``slice_persist14``
     - as above, with the design's 14 issue credits
     - as above
     - abc pdr, unbounded
     - 6, 2, 8
     - 17 s (``make formal``)
   * - ``mshr_lines``
     - cb_mshr, 2 MSHRs, 2 targets each
     - No two valid MSHRs in the miss phase hold the same line. A miss that
       leaves K1 without a retry takes exactly one free target slot (a new
       MSHR or a free slot of the matching one). Every response leaves for a
       slot that holds a request and has not been answered, and an MSHR
       retires only after each of its targets was due and answered.
     - abc bmc3, depth 21 from reset
     - both MSHRs 6, merge 4, read answer 7, retire of two targets 8
     - 67 s
   * - ``port_order``
     - cb_port and cb_xbar_ret, 4 reorder-buffer and write-tracker entries,
       4 slices answering in any order, a line of one 8-byte beat
     - For AXI IDs 0 and 1, every R beat and B belongs to an open burst of
       its ID, and a watched burst gets its beats only after every earlier
       burst of its ID has ended. Its beats carry its own lines in address
       order with RLAST on beat LEN, and its B carries the response of its own
       line.
     - abc bmc3 -a, depth 12 from reset
     - write behind 10, read burst behind 11
     - 17 s
   * - ``noninterference``
     - Two copies of cb_xbar_slice and cb_slice with their memories, the
       proof configuration below
     - Partition p sends the same list of four requests into both copies, and
       the other partition sends free requests into each. In both copies the
       n-th request of p to leave K without a retry has the same outcome (hit
       or miss), and each read of p gets the same response and data, each
       write the same response. In each copy every answer on p's port names a
       request of p of its own kind that was sent, and none is answered twice.
       Each decision of K and each line write of p agrees in both copies (see
       Noninterference).
     - abc bmc3 -a, depth 17 from a warm start, 12 in CI
     - free line claimed 11, victim 11, other partition's miss answered 14,
       line of p written 14, read miss of p answered 16
     - 570 s (``make formal``)
   * - ``pointers``
     - cb_xbar_slice and cb_slice with its memory, the proof configuration
       below, rekey and maintenance engines live
     - Whenever no op or pointer write is in flight, every valid tag's forward
       pointer names a data line whose reverse pointer is valid and names the
       tag, every valid reverse pointer names a valid tag that points back,
       and no two valid tags of either epoch hold the same line.
     - abc bmc3 -a, depths 23, 20 and 19 from warm starts, 16 in CI
     - quiet point 3, maintenance invalidation 13, eviction 14, SAE 17,
       walk finds an old tag 7, relocation 18, end of the rekey 16, install not
       reached by 18; not proved
     - see Pointers

The goals of each proof are these, in the order of the steps above.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Proof
     - Goals
   * - ``issue_arb_*``
     - The watched partition is granted after exactly S grants to others,
       with S of two or more. It is granted after waiting through a service
       grant.
   * - ``queue_pointers``
     - The FIFO runs full after wrapping and pops. The partition queue runs
       full after its write pointer wraps and commits. A retry rewinds two
       issued entries.
   * - ``slice_persist``
     - The watched partition is granted its queued request after two or more
       grants to others. It is granted an install. It is granted again after
       one of its requests was retried.
   * - ``mshr_lines``
     - Both MSHRs hold lines at once. A request merges into an MSHR. A read
       target is answered. An MSHR retires that held two targets.
   * - ``port_order``
     - A watched read burst of two lines or more ends after waiting for an
       earlier burst of its ID. A watched write ends after waiting for an
       earlier write of its ID.
   * - ``noninterference``
     - See Noninterference below.
   * - ``pointers``
     - See Pointers below.

Whole-slice proofs
------------------

The two whole-slice proofs run cb_xbar_slice and cb_slice, fed by line
requests at the four ports, with a memory model on the slice's AXI port. The
crossbar slice is included because retries, rewinds and installs pass through
its queues. Both proofs use one configuration, set in ``formal/proof_pkg.sv``.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Field
     - Value
     - Note
   * - ``Clusters``, ``LinesPerCluster``
     - 2, 2
     - One cluster for each of the two partitions
   * - ``TagSets``, ``TagBanks``
     - 4, 2
     - Two rows per bank, the smallest that cb_tag builds
   * - ``BaseWays``, ``ReserveWays``
     - 1, 1
     - 16 tag entries over both skews
   * - ``NumMshr``, ``MshrTargets``, ``NumWb``
     - 2, 2, 2
     -
   * - ``PartQueueDepth``, ``IngressDepth``, ``WdataSlots``
     - 2, 2, 2
     -
   * - ``RandFifoBlocks``
     - 1
     - Not read by the cipher stand-in
   * - ``FrontBufDepth``
     - 4
     - Issue credits, enough for the one-stage front of the stand-in

We read the RTL with four changes, each in a file of its own under
``formal/``. None of them touches the logic that the properties are about.

- ``narrow_pkg.py`` writes a copy of ``cb_pkg`` with 2 partitions instead of
  16, a 64-bit line of one SECDED word instead of 512 bits of eight, and a
  38-bit physical address instead of 48. Every width and loop bound of the
  units follows from the package, so the same code elaborates smaller. The
  error log keeps 32 bits of a line address, which sets the narrowest
  address that the units take, and the harnesses use only a few low address
  bits and the top one. The properties compare one partition against one
  other, and data bits travel through the slice alike, so the narrower word
  still shows any data that goes to the wrong place.
- ``cipher_standin.sv`` replaces cb_cipher. The set index of each skew is the
  line address folded to the set width and XORed with a word of the key, so
  the solver picks where lines meet by picking the key. Draw n of a stream is
  word n mod 4 of the random key, XORed with a constant of the stream. A
  stream refills whenever the harness input ``refill_i`` of its slice copy
  says so, in each copy on its own. The real refill order is fixed by the
  rotation and never by demand, so free refill covers it. A stream holds one
  draw, so the draw after the head (``rand_next_o``) is never held. A
  partition's pop comes a cycle after K took the draw, and a refill in the
  cycle of that pop is kept, as when the pop came at K. The front pipeline
  is one stage instead of 11. Like the real one it never holds, so its
  length moves ops in time without changing their order or spacing, and the
  issue credits keep the front buffer from overflowing at any length. A
  RAND_KEY write drops the draws and sets ``key_loaded_o`` at once, and
  ``rand_switch_o`` pulses in the next cycle, as after the real switch. No
  partition allocates before the first write, and the harnesses leave its
  time free. Neither property relies on the strength of AES, and both copies
  use the same keys.
- ``secded_enc_standin.sv`` and ``secded_dec_standin.sv`` replace the SECDED
  coders with check bits of zero and a decoder that passes the data and never
  flags an error. No error is injected in either proof, and without errors
  the real coders are the identity on data and never flag.
- ``mem_model.sv`` answers reads in any order and after any delay the solver
  chooses, holds a read while another of its ID is out, and answers writes in
  order. A line reads as the image XORed with its address until it is
  written, and keeps the last data written afterwards. It keeps up to four
  written lines, and the harness assumes no fifth is written.

Both proofs run abc bmc3 on a bit-level model. Before the model is written,
the flow maps the memories to flops and expands the indexed part-selects, and
every undefined bit becomes a free input in every cycle, so an out-of-range
read may return any value in either copy.

Warm start
~~~~~~~~~~

A proof from reset spends its first steps on the init walks, the key load
and the pipeline latency of the first misses. We ran the crossbar slice and
the slice of the proof configuration in the simulator (Verilator), with the
stand-ins, memory answering in the next cycle and one read of p at step 2.
The read issued at step 5, left K at step 11, was answered at step 15, and
its install op issued at step 15 and left D3 at step 24: issue to K takes
six cycles with the one-stage cipher stand-in, K to D3 three, and the
request, the memory read and the install op pass the pipeline in turn. The
late first answer of p in the earlier proofs was therefore the slice's own
latency, not a harness that blocked progress. To reach a full cluster, an
eviction or a rekey within a depth that the engine can solve, both
whole-slice proofs start from a warm cache.

The flow removes the reset of a few registers before the model is written
(``formal/warm_map.v``, applied by the ``techmap`` lines of each sby file),
so that they start from any value, as every RAM word of the model does. The
harness then assumes at step 0 that this state is one that the slice can
hold at rest (``formal/warm_taps.sv``, bound into cb_slice):

- the tag init walk, its copy in every tag bank and the data init walk have
  ended;
- every valid tag names a data line of an existing cluster, whose reverse
  pointer is valid and names that tag, and every valid reverse pointer names
  a valid tag that names it back;
- no line is held by two valid tags;
- the free bitmap is the complement of the reverse pointers' valid bits, and
  each partition's occupancy count is the number of valid lines in its
  clusters;
- lines are held only in clusters that a partition owns;
- every valid tag lies in the set that its epoch's key gives its line, and
  its line lies within the addresses that the harness allows.

Every other register starts from reset, so the queues, the MSHRs, the
pipeline and the write buffers are empty. The tag and line state that the
init walks leave (every tag and reverse pointer invalid, every line free)
satisfies these assumptions, so the warm start includes an empty cache. The
warm states are not shown to be
reachable from reset, and a counterexample found from one would have to be
replayed from reset before it counts as a fault of the design.

The rekey tasks of ``pointers`` also start the rekey engine inside its last
pass (state, key, walk position, pass and found flag free, then assumed
consistent), with the cipher stand-in's next key equal to the engine's key,
tags of the old epoch only in sets that the walk has still to read, tags of
the new epoch in the sets that the new key gives their lines, and the
crossbar's refill rotation at any phase.

Free stream refill
~~~~~~~~~~~~~~~~~~

Up to this round the cipher stand-in declared its refill choice as a
variable with the ``anyseq`` attribute and no driver. The proof front end
reads such a variable as the constant x and folds it out of the refill
condition, so no stream ever held a draw. Every allocating miss was then
retried for an empty stream (``RetryRand``), and no line was ever installed
in either whole-slice proof. A read miss of p could still be answered when
p owned no cluster and read through. This is why the earlier
reach tasks found no install up to step 37, while the simulation of the
same configuration installs a line at step 24.

We found it by running the pointer harness with one fixed stimulus in the
simulator and in the proof flow. The simulator installed at step 24 and the
proof model never did, and the proof model's trace showed every stream empty
from step 2 on. The stand-in now reads ``refill_i`` of the enclosing
``slice_copy`` by an upward name, and each harness drives it from a free
input. With the same fixed stimulus the proof model installs at step 24, as
the simulator does. Every whole-slice result before this change was obtained
on a slice that could not allocate, and it is not carried over.

Bindings
~~~~~~~~

The harnesses read the slice at these points. A change of the units named
here must be followed in the harness.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Harness
     - Signals read
   * - all whole-slice
     - The ports of cb_xbar_slice and cb_slice (``formal/slice_copy.sv``),
       with the credit, stop, rekey-mode and refill wires between them, and
       the ports of cb_cipher, which the stand-in replaces.
   * - warm start
     - ``formal/warm_taps.sv``, bound into cb_slice, reads the model arrays
       ``memory_q`` of every tag way RAM and reverse-pointer RAM, cb_data's
       ``u_free.free_q`` and ``u_stage.init_done_q``, cb_evict's ``occ_q``,
       and the walk flags ``u_init.busy_q`` of cb_tag and ``init_busy_q`` of
       each ``cb_tag_port``. The same registers lose their reset in the sby
       files. The noninterference harness also reads the data RAMs.
   * - ``noninterference``
     - ``decision_taps`` of ``formal/slice_copy.sv``, which reads the ports
       ``hold_back_i``, ``k_i`` and ``d3_o`` of cb_data, ``d1_alloc_o`` of
       cb_mshr_k, and ``write_data_o`` and ``write_value_o`` of
       cb_data_merge, for the decision checks. ``op`` and ``k1_miss`` of
       cb_mshr_k, for the goal of the other partition's miss.
   * - ``pointers``
     - ``status_o`` and ``evt_o`` of cb_slice. Ports ``hold_back_i``,
       ``d3_o`` and ``tinv_req_o`` of cb_data, for the goals. The rekey
       tasks read and free cb_rekey's ``state_q``, ``key_q``, ``walk_q``,
       ``walk_end_q``, ``pass_q`` and ``found_q`` and its port
       ``walk_rsp_i``, the stand-in cipher's ``key_next_q``, and the
       crossbar's ``refill_slot_q`` and ``refill_share_q``. The checker
       (``formal/pointer_bind.sv``, bound into cb_slice) reads the slice's
       ``cipher_empty``, ``tag_empty``, ``k_stage.valid``, ``d3.valid`` and
       ``status_o.init_done``, cb_mshr's ``k1_valid``, cb_data's
       ``u_stage.d1_q.valid``, ``u_stage.d2_q.valid``, ``tinv_req_o.valid``
       and ``rptr_pending``, cb_tag's ``u_inv.tinv_q.valid`` and
       ``wbuf_count``, and the model arrays ``memory_q`` of every tag way RAM
       and reverse-pointer RAM. The tag invalidation now leaves cb_data from
       a register one cycle after D3, when the reverse pointer is already
       cleared, so a quiet point waits for ``tinv_req_o`` too.
   * - ``slice_persist``
     - cb_xbar_slice's ``eligible``, ``part_grant``, ``part_grant_valid``,
       ``queue_issue`` and the ``issue_q`` and ``commit_q`` of each
       partition queue, and ``u_issue.credit_q`` for the credit contract.
   * - ``mshr_lines``
     - cb_mshr's entry state (``valid_q``, ``active_q``, ``line_q``,
       ``tgt_valid_q``, ``tgt_due_q``, ``fetch_wait_q``, ``wr_wait_q``) and
       K1 decision (``commit_k1``, ``is_request``, ``stale``, ``k1_q.hit``,
       ``act``, ``alloc_new``, ``new_idx``, ``match_idx``, ``next_target``,
       ``retire`` and the read and write clears).
   * - ``port_order``
     - cb_port's ``aw_empty`` and ``wr_last_beat``.
   * - ``issue_arb_*``
     - cb_issue_arb's ``round_slot_q``, ``svc_credit_q``, ``current_q`` and
       ``credit_q``.

Noninterference
~~~~~~~~~~~~~~~

Both copies get the same settings, keys and memory image, held from the first
cycle. Partition p, picked by the solver, sends the same list of four
requests, of any kind, line, mask and data, on port 0 of each copy, at a pace
that each copy chooses on its own. The other partition sends free requests on
ports 1 to 3 of each copy, independently. The harness assumes:

- Every line hashes to the slice, p owns its cluster alone, and the other
  partition's lines have the top address bit set while p's have it clear.
  Only the low six address bits and the low four bits of the other
  partition's write data are free, which leaves 16 lines on each side that
  hash to the slice.
- A request of p waits until every earlier request of the other channel to
  its line is answered. A read and a write to one line in flight together
  have no order (*Cutbank-SLC interface specification*, section Ordering), so
  the read may return the line with or without the write's bytes, and the
  memory timing of each copy decides.
- No SAE occurs in either copy, and no rekey, maintenance or REASSIGN runs.
  Memory answers OKAY.
- ``RAND_KEY`` is loaded once, in the first cycle after reset. The
  isolation guarantees hold between two loads and are not given across one
  (*Cutbank-SLC interface specification*, section KEY_NEXT and RAND_KEY).
  With the load time free, the decision checks below found p's first read
  miss read through in one copy, before the load had reached ``cb_evict``,
  and allocated in the other, after it (step 12). Both are misses, so the
  earlier harness with the same free load time passed the outcome checks to
  the steps it solved.

The outcomes of p are compared in commit order, which is p's request order,
and its answers by tag, which is the index of the request in the list.
Response order between different requests of p is not compared, because the
memory timing of each copy is free and a miss may be answered after a later
hit. Same-ID order is restored by the port and proved by ``port_order``.

Both copies start from one warm state for p: p's tags, reverse pointers and
data lines are the same in both, and the other partition's resident lines are
free in each copy, within the warm-start assumptions. Every valid tag is of
epoch 0, and a line's top address bit matches the partition that owns its
cluster.

Decisions
^^^^^^^^^

A hit of p on a line that p's own miss installed comes about 29 steps after
the warm start, too deep for the engine on two slices. So the harness also
compares the decisions that fix p's later outcomes, in the cycle that the
later copy makes each one (``formal/ni_decisions.sv``). Each copy records them
per request of p, and a pair is compared as soon as both copies hold it:

.. list-table::
   :header-rows: 1
   :widths: 25 35 40

   * - Decision
     - Where it is read
     - What must agree
   * - Hit or miss at K, and the line read for an answer
     - The K register as its op moves into D1
     - The data line of a hit (``hit_line``), or of the MSHR that a merge
       joins, or none for a read-through or a write around the cache
   * - Free line claimed
     - As above, for an allocating miss
     - The claimed line (``aline``) with the victim flag clear
   * - Victim drawn in p's cluster
     - As above
     - The drawn line with the victim flag set
   * - Bytes written into p's lines
     - D3, when it writes a line of p (write hit or install)
     - The line and its whole new value

An install carries the bytes of every write that merged into its MSHR, so
it is compared under the last of those requests, or under the allocating
miss if none merged. That request is looked up as the install leaves K,
because the MSHR is free from then on and a new miss may take it before the
install reaches D3. A write that merges in one copy may hit the installed
line in the other, and either way the line then holds memory's copy with
the list's writes up to that request applied. The comparisons are
``same_decision_a`` and ``same_bytes_a``, and ``decide_once_a`` checks in each
copy that a request leaves K without a retry only once.

The placement of a line is therefore checked when its miss claims it, even
where the install and the later hit lie past the depth. Later outcomes of
p follow from these decisions, from the requests, which are the same in both
copies, and from memory, which holds only p's own writes to p's lines.

Goals and depth
^^^^^^^^^^^^^^^

The goals are these, checked where both copies are named, and in copy 0
for the other partition's miss:

- a read miss of p is answered in both copies;
- an allocating miss of p claims a free line in both copies;
- an allocating miss of p draws a victim in p's cluster in both copies;
- a read miss of the other partition, recorded by its port and tag as it
  leaves K1, is answered while a request of p is in flight;
- a write hit or an install writes a line of p in both copies.

In the simulator, on the proof configuration before the reset stage and with
memory answering in the next cycle, a read of p sent at step 2 missed, was
answered at step 15 and installed at step 24, and reads of the same line sent
right after the answer waited behind the install and hit, answered at steps
29 and 30.

The ``goals`` task checks the property, the decision checks and the five
goals to depth 17, that is steps 0 to 16. On commit d5e8e3b (the RTL of
commit f96e05b, ``make formal
FORMAL_PROOFS=noninterference:noninterference:goals`` alone on one core, 570 s
of wall time, of which 168 s elaboration, at a load of 8 to 12) it solved
every step with no assertion failed and reached the goals at these steps.
Each goal is one step later than at depth 16 before the reset stage (commit
ff64192, 1,696 s), because the slice leaves reset one step later.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Goal
     - First step
   * - Read miss of p answered in both copies
     - 16
   * - Free line claimed in both copies
     - 11
   * - Victim drawn in p's cluster in both copies
     - 11
   * - Other partition's miss answered while p waits
     - 14
   * - Line of p written in both copies
     - 14

Step 16 alone took 307 of the 400 s of solving. The depth holds an
allocating miss of p through its line claim and its victim, and the answer
of a read miss. The install of the claimed line (near step 25) and the hit
on it (near step 29) lie beyond it, so the bytes that an install writes are
compared in simulation only, while the line it will write is compared at
step 11.

``ci_noninterference`` checks the same assertions to depth 12 with the claim
and victim goals, which are reached at step 11 (see Continuous integration).

Noninterference is not proved for unbounded time. A relational invariant
across the two copies, which would close the proof by induction, would
have to pair p's tags, lines, MSHRs, queue entries and ops in flight in two
slices that run at their own pace, and was not attempted.

Pointers
~~~~~~~~

One copy gets free requests of both partitions on all four ports, rekeys by
``CTRL.REKEY`` at any time, and maintenance commands (CLEAN, INVAL and
CLEAN_INVAL, by address, partition or all) whenever the engine is idle. SAEs
may occur and start rekeys. REASSIGN is left out, because its map change is
made by the register block. The checker reads the tag RAMs and the
reverse-pointer RAMs at quiet points: nothing has issued for two cycles, every
stage from C1 to D3 is empty, no tag invalidation is between D3 and the tag
write buffer, and the tag write buffer and the reverse-pointer banks have no
write pending.

The proof starts from a warm cache in three tasks. The ``goals`` task starts
at rest, with every tag of epoch 0, and its goals are:

- an install leaves D3;
- a capacity victim of an allocating miss leaves D3, and its tag
  invalidation follows in the next cycle;
- a maintenance op on a line leaves D3, and the tag invalidation of that
  resident line follows;
- an SAE occurs;
- the checker's quiet point is reached with a line resident.

The ``rekeygoals`` task starts inside the last pass of a rekey, and its goals
are a walk-read that finds a tag of the old epoch, a relocation op that
leaves D3, and a relocation that leaves D3 while the rekey is busy. The
``flipgoals`` task starts the same way, and its goal is the end of the rekey
(the epoch flip and the key load) after a relocation in the trace or with
tags of the new epoch resident at the start. After a relocation in the last
pass the rekey walker reads every set once more, which puts the flip
beyond the depth of one task, so the relocation and the end of the rekey are goals of
two tasks.

The runs below read the RTL of commit ae50db1 through ``make formal`` with
``FORMAL_PROOFS`` set to one task, on the machine loaded to between 40 and
60. The harness was that of commit 277b912, except that a task picked its
goals by a parameter of the harness rather than of ``reach_goals``.

.. list-table::
   :header-rows: 1
   :widths: 16 10 44 30

   * - Task
     - Depth
     - Goals, first step
     - Result
   * - ``goals``
     - 22
     - quiet point with a line resident 3, maintenance invalidation of a
       resident line 13, capacity eviction 14, SAE 17, install not reached
       by step 18
     - steps 0 to 18 solved in 50 minutes with no assertion failed, stopped
       in step 19 of a run set to depth 26
   * - ``rekeygoals``
     - 19
     - walk-read finds an old tag 7, relocation leaves D3 18, relocation
       during the rekey 18
     - steps 0 to 18 solved in 26 minutes with no assertion failed, stopped
       in step 19 of a run set to depth 20
   * - ``flipgoals``
     - 18
     - the rekey ends with tags of the new epoch resident 16 (no relocation
       leaves D3 before step 18 from this start)
     - steps 0 to 17 solved in 10 minutes with no assertion failed, stopped
       in step 18 of a run set to depth 20

An install needs the miss, its fill and the install op to pass the pipeline
in turn. The ``installcover`` task looks for the install alone, with the
pointer assertions removed, and found it at step 21 (``make formal
FORMAL_PROOFS=pinstall:pointers:installcover`` on commit 277b912, 595 s;
the entry itself failed, because ``cover_steps.py`` then read every goal of
the harness instead of the one kept, and the step was read from its trace
with the corrected script). So the goals task needed depth 22 on that RTL,
and its step time grew from under a minute at step 12 to 30 minutes at step
18. The install is beyond what the task reached, and the pointer property is
not proved.

``ci_pointers`` checks the property with the quiet point, the maintenance
invalidation and the capacity eviction, which it reached within depth 15 on
that RTL.

These runs came before the units' reset stage, which holds the slice in
reset for one more step. Each depth in ``formal/pointers.sby`` was raised by
one for it (23, 20 and 19, 16 for ``ci_pointers`` and 25 for
``installcover``), as for ``noninterference``, whose goals all moved by one
step. Of the pointer entries only ``ci_pointers`` has been run on the staged
RTL (see Continuous integration), and its eviction and maintenance goals
moved by one step too.

Induction
~~~~~~~~~

Because the bounded tasks cannot reach an install from their warm start, we
tried to prove the pointer property by induction, which would cover every
transition from any state that satisfies the invariant and needs no warm
start. The harness was elaborated without the warm start (every register
from reset) and given to smtbmc with yices in prove mode with an induction
length of 8, and to abc pdr, at the proof configuration above. The property
holds only at quiet points, so a set of lemmas restated it in every cycle
over the tags and reverse pointers with their pending writes applied (the
tag write buffer's slots and each bank's pending write), and added facts on
the ops in flight from issue to D3, their fields, the line reservations, the
free lines, the front buffer's credits, the write buffer's room and the init
walks. Every lemma was also checked in ``slice_pair.alt`` and
``slice_pair.rekey.alt`` before it was kept.

The induction did not close. With the last lemma set the base case passed
and the induction step returned a counterexample in which a line reserved
for an MSHR gets a reverse pointer from the op in D3 while the reservation
stays valid (344 s in all). An earlier set gave an install committed in D2
whose reserved line another op frees while three tags name it. abc pdr gave
no answer within 3,000 s (13 frames) and 1,800 s (25 frames) on two sets.
From reset the base case reaches only the end of the init walks and the
first quiet point (step 3), so every install, eviction, relocation and end
of a rekey was met by the induction step only.

What the lemmas still lack is on long-lived state: installs in flight tied
to the MSHRs and to the reservations of cb_data_resv (at most one install of
a reserved line commits, and a freed line has no install committed to it),
the rekey engine's buffered tags against the tags they were read from, the
MSHR entries against the tags, and the victim tracker's declared lines
against the hits in flight. The plain lemma that no reservation holds the
line of an install that K lets through failed in both simulations, and its
missing condition was not found.

These runs were made on the RTL of f7333ee. The lemma set reads the front
buffer's queue and the tag write buffer's slots, which the front buffer's
head register and the write buffer's stage of this release replaced, so it
no longer elaborates and is not kept in ``formal/``. The pointer property
stays unproved, and ``ci_pointers`` and the bounded ``pointers`` tasks are
its only proof entries.

In simulation
~~~~~~~~~~~~~

``formal/tb_slice_pair.sv`` builds two copies at ``CbCfgReduced`` with eight
lines per cluster and partition queues of four, the real cipher and coders and
the same memory model, and binds the pointer checker into both slices.
Partition 0 owns cluster 0 and sends a list of 64 requests over 24 lines,
three times what its cluster holds, under the same ordering rule as the proof.
Partitions 1 to 4 send random requests on ports 1 to 3 (partition 4 owns no
cluster and reads through). Every 500 cycles the traffic stops for 150 and
memory answers quickly, so quiet points occur. Besides the comparisons of
``ni_check``, each read of partition 0 must return the image of its line with
every earlier write of the list applied. With ``+maint`` each copy starts
maintenance of partitions 1 to 3 at times of its own, and with ``+rekey`` each
copy rekeys once at a time of its own, so both properties are checked across
rekeys and maintenance. ``+alone`` leaves partition 0 alone, one request at a
time, without back-pressure and with memory answering at once.

The decision checks of ``formal/ni_decisions.sv`` run in the testbench as
concurrent assertions on the same taps. At the end the testbench prints how
many free-line claims, victims and line writes were compared in both
copies, and it fails when any of the three is zero. Both tests compared 8
claims, 17 victims and 32 line writes with the default seed, and both
passed with ``SEED=2``, ``3`` and ``4`` added to their commands as well (on
commit ae71bd5, and again on commit d5e8e3b with the reset stage). With the
fault below in which an allocating miss draws from another partition's
stream, ``same_decision_a`` failed at request 12 and
``same_outcome_a`` only at request 17.

The crossbar takes every response that the slice sends, and its ready only
allows a response in the next cycle. The testbench and the noninterference
harness therefore count a response in the cycle it is valid, and the
testbench asserts that each one follows a cycle with its ready set
(``rd_after_ready_a``, ``wr_after_ready_a``).

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Test
     - List
     - Options
   * - ``slice_pair.alt``
     - ``tests.list``
     - ``+maint``, 2 s
   * - ``slice_pair.rekey.alt``
     - ``tests.list``
     - ``+rekey +maint``, 10 s

Split of the cipher
-------------------

``dv/tests/cipher/split_equiv.sh COMMIT`` proves cb_cipher, which only
connects its units, equal to the flat cb_cipher of an earlier commit at
``CbCfgReduced``, with EQY. The AES round and key-expansion units are the same
in both designs, so they are left as boxes and their outputs are free inputs.
Every register is paired with its counterpart in a unit, so each partition
needs one step of induction. The three widest partitions (the stream FIFOs,
the op pipe and the round-key registers) feed back into themselves. Yosys's
SAT pass ran out of memory or did not finish on them, and ABC's PDR had not
finished after 35 minutes, so they are proved by Bitwuzla through
SymbiYosys.

The RTL of commit 7b461a0 against the flat cb_cipher of commit dbbcea7 was
proved in all 20 partitions, in 1,190 s of wall time with three jobs at once
(``JOBS=3``) on a loaded machine. The script is not in a test list, because
the split is a one-time change.

Continuous integration
----------------------

CI runs ``make ci-formal``, which takes the entries of ``CI_PROOFS`` in the
``Makefile`` from ``FORMAL_PROOFS``. An entry joins ``CI_PROOFS`` only if it
ends within ten minutes on one core and reaches every goal of its tasks. Four
of the five properties of the specification are in it: noninterference as
``ci_noninterference`` (depth 12, where both copies claim a line and draw a
victim), the MSHR lines (``mshr_lines``), same-ID order (``port_order``) and
the grant bound (``slice_persist`` and the arbiter entries). ``ci_pointers``
proves no pointer property within its depth, so it left CI and runs in
``make formal``. ``issue_arb_pairs16`` runs there too, because its abc pdr
task (``pairbudget16w``) ended in 75 s on an idle core but gave no answer in
13 minutes at a load of about 14, which would hold CI up to the proofs'
wall-clock limit.

On commit d5e8e3b (the RTL of commit f96e05b) every entry of ``CI_PROOFS``
passed, each run alone on one core by ``make formal FORMAL_PROOFS=<entry>``
under ``taskset``, at a load of 6 to 14 on the shared machine. ``make
ci-formal JOBS=1`` on one core passed all nine in 279 s of wall time.

.. list-table::
   :header-rows: 1
   :widths: 26 12 34 28

   * - Entry
     - Depth
     - Goals, first step
     - Wall time
   * - ``ci_noninterference``
     - 12
     - free line claimed in both copies 11, victim drawn in both copies 11
     - 182 s, of which elaboration 160 s
   * - ``port_order``
     - 12
     - read burst behind 11, write behind 10
     - 17 s
   * - ``slice_persist``
     - unbounded
     - 6, 2, 8
     - 19 s
   * - ``mshr_lines``
     - 21
     - 6, 4, 7, 8 (5, 5, 7, 8 in the CI run of commit c700afe, whose MSHR
       offer and read arbiter changed)
     - 67 s
   * - ``issue_arb_grants``, ``issue_arb_slots``, ``issue_arb_grants8``,
       ``issue_arb_grants16``, ``queue_pointers``
     - unbounded
     - as in Results
     - 2 s, 5 s, 13 s, 6 s and 2 s

``ci_pointers``, which stays in ``make formal``, passed at depth 16 on commit
5881b1b in 81 s alone on one core. It reached the capacity eviction and the
maintenance invalidation at step 15 and a quiet point with a line resident at
step 3 (14, 14 and 3 at depth 15 before the reset stage).

Most of the time of ``ci_noninterference`` is the elaboration of two slices
(32 s to read the RTL, 19 s to prepare the model and 108 s to write the
AIGER file), so the entry takes minutes even on an idle core. The same-ID
order of the port also stays in CI in simulation, as ``cb_port.order.alt``
of ``tests.list``.

Contracts and limits
--------------------

- Weights and share may take any value in reset and then hold still, because
  the bound is stated for fixed settings. Issue slots, eligibility and service
  requests are free every cycle.
- The arbiter slot proof assumes the grant count that ``issue_arb_grants``
  proves and adds three lemmas on the round counter and service credit.
  Without them neither abc pdr nor yices closed it within 5 minutes.
- The queue contract keeps issue and retry out of one cycle, although the
  queue itself lets a retry win. Depth 3 is used so that the pointer wrap of a
  depth that is not a power of two is covered.
- The MSHR proof takes requests as tag misses only (no SAE, installs, victim
  messages, D-stage responses, maintenance or requests that the crossbar
  refuses or drops after losing a queue word), and memory answers only
  outstanding fetches and writes. In simulation the checker sees every kind
  of op of the unit testbench, hits and installs included.
- The port proof drives full-line INCR bursts inside one 4 KiB page, reads of
  one to four lines and writes of one line, with IDs 0 and 1 so that bursts
  of one ID meet often. Its package (``cb_pkg_line8``, written by
  ``narrow_pkg.py``) sets the line to one 8-byte beat, so a burst of lines is
  a burst of beats and the order logic sees as many lines in fewer steps.
  W follows its AW with all strobes set and zero data,
  so merging is not part of this proof. The slice model holds every line
  request at a slice chosen freely, answers held lines in any order with the
  line address as read data, and answers a write with SLVERR when its line
  address is odd. A burst is watched from any AR or AW that the solver
  picks. In simulation the checker sees every burst type and size of the
  unit testbench, but compares only IDs, counts and RLAST, because the
  testbench's responder does not return the line address.
- The slice proof takes commits and retries only for a partition with an
  issued request, keeps an install offer until it is taken and a line request
  until it is accepted, and leaves weights, wakes, issue slots and service
  work free. A credit returns only while an op is out, and the issue stop
  and the rekey mode are free every cycle, so refill cycles and stops fall
  anywhere. ``slice_persist`` gives the slice 2 credits instead of 14, so
  that issue runs out of credits often, and ``slice_persist14`` the
  design's 14. It shows that the arbiter's eligibility input
  behaves at the slice as the arbiter proofs allow, so their grant bound
  carries over to a queued partition at the slice. The checker also counts the grants to
  others against S in simulation (``grant_bound_a``).
- ``issue_arb_grants8`` holds the grants to others, plus the credit and
  quanta still ahead of the partition in the rotation, to at most S. With
  these lemmas the induction closes in one step at 8 partitions.
  ``issue_arb_grants16`` proves the same count at the slice's 16 partitions
  with 1-bit weights, where every quantum is one grant and the arbiter is a
  plain rotation. With 8-bit weights ``issue_arb_pairs16`` bounds the grants
  to each other partition and adds them up in steps instead. The number of issue slots follows from
  ``issue_arb_slots``, which is proved at 4 partitions only.
- The time a retried partition waits for its wake is outside the bound,
  because the wake comes from the MSHR file when the cause of the retry
  clears.

Grant bound at 16 partitions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At the slice's 16 partitions with 8-bit weights the grant count is proved
per partition and then summed. While p waits, the pointer passes each other
partition q at most once before it reaches p. If q holds the pointer when p becomes
eligible, q gets at most the credit it has left, which is below W(q), and
otherwise q gets at most one quantum. So q is granted at most W(q) times
while p waits. Every grant goes to exactly one partition (``one_grant_a``,
``grant_index_a``), so the grants to others are the sum of these counts over
q, which is at most S.

``issue_arb_pairs16`` proves the count for one other partition, and then
the sum in steps. Its tasks are these:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Task
     - What it proves
   * - ``pair16w``
     - The solver picks p and q, and the harness counts the grants to q since
       p last became eligible or was granted. The count stays within W(q).
       Three lemmas make it inductive in one step: the credit is below the
       current partition's quantum (zero for a weight of zero), q has no
       grants yet while it lies ahead of the pointer on its way to p, and
       while q holds the pointer its grants and the credit left add up to at
       most W(q).
   * - ``pairsteps16w``
     - A register for each k counts the grants to others numbered k or below
       while p waits. Step k is step k - 1 plus the count of partition k (none
       for p), and the last step is the wait count of p.
   * - ``pairstep16w``
     - Assuming the two results above, and that step k - 1 is within the
       quanta of the others numbered k - 1 or below, step k is within the
       quanta of the others numbered k or below, for any k that the solver
       picks. Step 0 needs no such assumption.
   * - ``pairbudget16w``
     - The quanta of all other partitions, summed in steps, are the S of the
       other tasks, which skips p instead of adding zero for it.

Applied from step 0 up to step 15, ``pairstep16w`` gives the wait count of
p within the quanta of all other partitions, which ``pairbudget16w`` shows
to be S. The first three tasks close in one step of induction with yices,
because only the pointer, the credit and the weights of q and of the
current partition appear in the first, and the others add one count at a
time. The last is a sum over the weights, which abc pdr proves. Put beside
the step equations in a yices task, it gave no answer within 600 s. The
entry took 91 s, and its cover task reaches q's full quantum of two or more
before p's grant and p's grant after a service grant (``make formal
FORMAL_PROOFS=issue_arb_pairs16:issue_arb_bound:coverpair16w+pair16w+pairsteps16w+pairstep16w+pairbudget16w``
on commit f11d355). No cover at 8-bit weights reaches a wait of exactly S,
which needs at least 15 grants to others (see ``cover16w`` below).

The sum was also tried in one step (``pairsum16w``), assuming the count of
every q and asserting that the counts add up to the grants to others and
stay within S. Neither yices (900 s) nor bitwuzla (``pairsum16wbw``, 600 s)
answered its induction step, which relates two adder trees of 15 counters.

These earlier tries at the whole count are kept in
``formal/issue_arb_bound.sby`` and are not in ``make formal``:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Means
     - Result
   * - smtbmc with yices, rotation lemmas, k-induction of length 1, 8-bit
       weights (``grants16w``)
     - base case passed, induction step without an answer at the 900 s
       limit. Its cover task (depth 32) solved steps 0 to 17 in 12 s and
       then found nothing more within 1,200 s.
   * - smtbmc with bitwuzla, rotation lemmas, k-induction of length 1, 8-bit
       weights (``grants16wbw``)
     - base case passed, induction step without an answer after 14 minutes,
       when it was stopped
   * - abc pdr with the rotation lemmas, 8-bit weights (``grants16wpdr``)
     - no answer within the 1,200 s limit of the entry

``slice_persist`` is proved at 4 partitions with the package narrowed by
``narrow_pkg.py``, with 2 issue credits and, as ``slice_persist14``, with
the design's 14 (abc pdr, 17 s of wall time alone on one core on commit
d5e8e3b). At the slice's 16 partitions abc pdr gave no answer
within 1,100 s in the earlier round, on the crossbar slice with one enqueue
per slice and a single queue RAM. The 16-partition task (``parts16``) stays
in ``formal/slice_grants.sby`` and is not in ``make formal``. A queue of one
entry, to shrink the 16-partition model, is refused by cb_part_queue, which
needs a depth of two. The crossbar
treats every partition alike, so the smaller count keeps every kind of
interleaving between the watched partition and the others.

Faults
------

The faults below were planted in build copies of the RTL, and each proof or
test named failed on its fault. Only the faults marked as planted in this
round were run in it.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Proof or test
     - Fault
     - Result
   * - ``queue_pointers``
     - No rewind on retry. A FIFO pointer wraps one entry early.
     - counterexample
   * - ``issue_arb_grants``
     - Service granted without credit.
     - counterexample
   * - ``issue_arb_pairs16``
     - When its credit runs out, the current partition counts as after
       itself, so the pointer can pick it again (planted in this round, run
       as a depth-12 BMC of ``pair16w``).
     - counterexample at step 3 (``pair_bound_a``)
   * - ``port_order``
     - The reorder buffer offers entries that are not the head of their ID.
     - counterexample at step 10 (``r_last_on_len_a``,
       ``r_line_in_order_a``)
   * - ``slice_persist``
     - A queued partition is eligible only while no service op waits.
     - counterexample at step 5 (``stays_eligible_a``), at 16 partitions
   * - ``cb_port.order.alt``
     - The same fault as ``port_order``.
     - ``r_last_on_len_a`` and ``r_has_open_burst_a`` fail
   * - ``mshr_lines``
     - The response merge does not clear the due bit of a read target.
     - counterexample at step 6 (``read_answer_once_a``)
   * - ``cb_mshr.lines.alt``
     - The same fault as ``mshr_lines``.
     - ``read_answer_once_a`` fails
   * - ``slice_pair.alt``
     - cb_tag never writes a tag invalidation.
     - ``forward_pointer_a`` fails
   * - ``slice_pair.alt``
     - An allocating miss takes its draw from another partition's stream (the
       partition number with bit 0 flipped). Run again in this round.
     - ``draw_is_stream_head_a`` of cb_evict fails first, then
       ``same_decision_a`` and ``same_bytes_a`` (request 12) and
       ``same_outcome_a`` (request 17)

Not proved
----------

- Noninterference is checked to depth 17 only, not proved for unbounded
  time. The install of a line that p's miss claimed, and p's later hit on
  it, lie beyond that depth. The line is compared when it is claimed, and
  the bytes that an install writes are compared in simulation only.
- The pointer property is not proved. Its three tasks reached every goal
  but the install within the steps they solved (18, 18 and 17), and the
  install, first reached at step 21, lies beyond what the idle task solved
  in 50 minutes. Its induction did not close (see Induction).
- Both whole-slice proofs start from a warm cache whose states are not
  shown to be reachable from reset (see Warm start). Across full rekeys,
  maintenance and evictions from reset both properties are checked in
  simulation only (``slice_pair.alt``, ``slice_pair.rekey.alt``).
- Noninterference after an SAE or a memory error is not claimed by the
  specification and not checked.
- The grant count at 16 partitions with 8-bit weights is proved in steps,
  and the chain from step 0 to step 15 is argued by hand. No cover at 8-bit
  weights reaches a wait of exactly S. The slot bound is proved at 4 partitions only, and ``slice_persist`` at 4
  partitions only.
- No fault was planted for the whole-slice proofs themselves. The two faults
  above were run against their simulation twin only.
- The arbiter and queue harnesses are not run in a simulator.

Earlier runs
------------

In the clean-clone CI run of commit 7886ade (``.ci/run`` on five and then
six cores of the shared machine, beside other runs), all ten entries of
``CI_PROOFS`` passed, and ``ci_noninterference`` took 782 s and
``ci_pointers`` 537 s.

Before the reset stage, in the pinned two-core CI run of commit 877733f
(*Cutbank-SLC sign-off*, section CI runs), the nine entries passed, and
``ci_noninterference`` took 667 s at depth 11 with its goals at steps 10, 10.
``make ci-formal OUT=build/ci2 JOBS=2`` passed all ten entries of that time in
2,011 s on commit 24a760f, at a load of 65 to 80, and in 1,486 s on commit
277b912, at a load of 35 to 52.
