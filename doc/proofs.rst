Cutbank-SLC proofs
==================

SymbiYosys proves the issue arbiter, the queues and the slice issue stage at
small sizes, and it checks the MSHR file to a bounded depth. The same-ID
order of an upstream port, the noninterference of one partition between two
slices and the pointers of a slice are checked to a bounded depth as well,
but not to the depth their goals need, so they are not proved. Every harness
in ``formal/`` drives the units'
inputs freely within the contract stated by ``assume``, and states each
property as a clocked ``assert property`` of one expression or as an immediate
assertion.

Every proof also has reach goals, which show that the proof gets to the
states its property is about. A proof whose goals are not all reached within
its depth is not proved, and it fails like a counterexample.

Running the proofs
------------------

``make formal`` runs ``JOBS`` proofs at once and prints
``PASS formal.<name> (<seconds> s, goals at steps ...)`` or
``FAIL formal.<name>: <reason>`` for each. An entry of ``FORMAL_PROOFS`` in
``formal/formal.mk`` names its sby file and its tasks, and it passes only when
every task passes within ``FORMAL_LIMIT`` (2,400 s). A time-out, a crash, an
undecided proof and an unreached goal all fail.

The goals of a proof are checked by its cover task. It elaborates the harness
with ``Reach`` set above the number of goals, which keeps a sticky flag per
goal and asserts that not every flag is set. Every other assertion is removed
from the model, and the assumptions stay. The task runs abc bmc3 with
``expect fail``, so it passes only when the engine finds a trace in which
every goal has held, and ``formal/cover_steps.py`` then reads from that trace
the first step at which each goal held. Steps count clock cycles, and step 0
is the reset cycle. Where the trace leaves a goal undefined, it is printed as
``<=N``, N being the step at which the engine saw every goal. ``Reach`` set to one goal's number asserts that goal
alone, which gives the shortest trace to it.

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

Run times are wall times of one entry (cover task and proof) on the shared
development machine, whose load rose from 10 to 60 on its eight cores, and
include reading the RTL. The runs read the RTL of commit 0eee6ed, which has the
credit flow control of the slice and the split units. The two whole-slice
rows give the last results on the RTL of commit c028e6d, because those
entries were not run again.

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
     - tight bound 16, service wait 18
     - 10 s
   * - ``issue_arb_slots``
     - as above
     - A partition that stays eligible is granted within
       ``ceil((S + 1 + 2 * REKEY_SHARE) * 16 / (16 - REKEY_SHARE))`` issue
       slots, the bound of *Cutbank-SLC interface specification*, section
       Issue and memory rates.
     - smtbmc with bitwuzla, k-induction of length 4
     - tight bound 11, service wait 18
     - 23 s
   * - ``issue_arb_grants8``
     - cb_issue_arb, 8 partitions, 2-bit weights
     - The grant count of ``issue_arb_grants`` for a partition that the
       solver picks, with the rotation lemmas below.
     - smtbmc with bitwuzla, k-induction of length 1
     - tight bound 16, service wait 18
     - 33 s
   * - ``issue_arb_grants16``
     - cb_issue_arb, 16 partitions, 1-bit weights
     - The grant count of ``issue_arb_grants8`` at the slice's partition
       count, where every quantum is one grant.
     - smtbmc with bitwuzla, k-induction of length 1
     - tight bound 18, service wait 18
     - 18 s
   * - ``queue_pointers``
     - cb_fifo and cb_part_queue, depth 3
     - Count within depth, commit <= issue <= write on the ring, and both
       units (the queue's entries kept beside it, as in the crossbar) match a
       shift-register reference queue through any mix of push,
       issue, commit, retry and wake, so nothing is lost, duplicated or
       reordered across a rewind.
     - abc pdr, unbounded
     - FIFO wrap 4, queue wrap 4, rewind of two 5
     - 8 s
   * - ``slice_persist``
     - cb_xbar_slice, 4 partitions, queues of depth 2, 2 ingress entries,
       2 write slots per port and 2 issue credits
     - A partition that is eligible (an install offer, or an unissued entry
       in a queue that is not blocked) stays eligible until it is granted or
       its own request is retried, and its grant always takes its install or
       its oldest unissued request.
     - abc pdr, unbounded
     - queued grant after two 5, install 6, grant after retry 7
     - 71 s
   * - ``mshr_lines``
     - cb_mshr, 2 MSHRs, 2 targets each
     - No two valid MSHRs in the miss phase hold the same line. A miss that
       leaves K1 without a retry takes exactly one free target slot (a new
       MSHR or a free slot of the matching one). Every response leaves for a
       slot that holds a request and has not been answered, and an MSHR
       retires only after each of its targets was due and answered.
     - abc bmc3, depth 20 from reset
     - both MSHRs 7, merge 3, read answer 6, retire of two targets 7
     - 182 s
   * - ``port_order``
     - cb_port and cb_xbar_ret, 4 reorder-buffer and write-tracker entries,
       4 slices answering in any order
     - For AXI IDs 0 and 1, every R beat and B belongs to an open burst of
       its ID, and a watched burst gets its beats only after every earlier
       burst of its ID has ended. Its beats carry its own lines in address
       order with RLAST on beat LEN, and its B carries the response of its own
       line.
     - abc bmc3, depth 13 from reset
     - read burst behind 12, write behind 12
     - cover 84 s, proof not ended (see below)
   * - ``noninterference``
     - Two copies of cb_xbar_slice and cb_slice with their memories, the
       proof configuration below
     - Partition p sends the same list of four requests into both copies, and
       the other partition sends free requests into each. In both copies the
       n-th request of p to leave K without a retry has the same outcome (hit
       or miss), and each read of p gets the same response and data, each
       write the same response. In each copy every answer on p's port names a
       request of p of its own kind that was sent, and none is answered twice.
     - abc bmc3, depth 16 from reset, 12 in CI
     - read miss answered 15, others not reached, not proved
     - depth 12 proof 658 s
   * - ``pointers``
     - cb_xbar_slice and cb_slice with its memory, the proof configuration
       below, rekey and maintenance engines live
     - Whenever no op or pointer write is in flight, every valid tag's forward
       pointer names a data line whose reverse pointer is valid and names the
       tag, every valid reverse pointer names a valid tag that points back,
       and no two valid tags of either epoch hold the same line.
     - abc bmc3, depth 32 from reset, 16 in CI
     - resident quiet point 21, maintenance invalidation 21, others not
       reached, not proved
     - depth 16 proof 413 s, with cover 697 s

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
     - A read miss of p is answered in both copies. A hit of p on a line
       that an earlier miss of p installed is answered in both copies. A
       capacity victim is drawn in p's cluster (an allocating miss of p
       leaves D3 with its victim flag set). In copy 0 a read of the other
       partition is answered while a request of p is in flight, after a miss
       of the other partition was committed during that wait.
   * - ``pointers``
     - An install leaves D3. A capacity eviction of a live line leaves D3. A
       relocation leaves D3 during a rekey. The rekey that relocated a line
       ends. A maintenance op invalidates a resident line. An SAE occurs.
       The checker's quiet point is reached with a line resident.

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

We read the RTL with four changes, each in a file of its own under
``formal/``. None of them touches the logic that the properties are about.

- ``narrow_pkg.py`` writes a copy of ``cb_pkg`` with 2 partitions instead of
  16 and a 64-bit line of one SECDED word instead of 512 bits of eight. Every
  width and loop bound of the units follows from the package, so the same
  code elaborates smaller. The properties compare one partition against one
  other, and data bits travel through the slice alike, so the narrower word
  still shows any data that goes to the wrong place.
- ``cipher_standin.sv`` replaces cb_cipher. The set index of each skew is the
  line address folded to the set width and XORed with a word of the key, so
  the solver picks where lines meet by picking the key. Draw n of a stream is
  word n mod 4 of the random key, XORed with a constant of the stream. A
  stream refills whenever the harness input ``refill_i`` of its slice copy
  says so, in each copy on its own. The real refill order is fixed by the
  rotation and never by demand, so free refill covers it. The front pipeline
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
read may return any value in either copy. Traces are written by the flow's
simulator (``vcd_sim``), because the SMT replay does not find the mapped
memories.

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
   * - ``noninterference``
     - ``status_o.occ`` of cb_slice. Ports ``hold_back_i`` and ``d3_o`` of
       cb_data, for the victim goal.
   * - ``pointers``
     - ``status_o`` and ``evt_o`` of cb_slice. Ports ``hold_back_i``,
       ``d3_o`` and ``tinv_req_o`` of cb_data, for the goals. The checker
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

The outcomes of p are compared in commit order, which is p's request order,
and its answers by tag, which is the index of the request in the list.
Response order between different requests of p is not compared, because the
memory timing of each copy is free and a miss may be answered after a later
hit. Same-ID order is restored by the port and proved by ``port_order``.

The proof is bounded at depth 16 cycles from reset (steps 0 to 15). Its first
goal, a read miss of p answered in both copies, is reached at step 15, so
the depth just holds one answered miss. The earlier note that no answer of p
came within the depth was based on a reach run that was stopped while it
solved step 15. A reach run of the same harness left to end found the
answer there, in 288 s of solving. A line
of p is installed no earlier than step 24, because the miss, its fill and
the install op each pass the pipeline. A hit on that line and a capacity
victim in p's cluster come later still, so the goals need a depth of about
40, and the cover task is set to 40. Noninterference is not proved.

The step of the first goal was measured by its reach task alone, on the
stand-in before the refill fix, where p could only have read through. The
other goals were not run alone, and neither the proof at depth 16 nor the
cover task was run with the fixed stand-in in this round. We do not expect
the cover task to end within ``FORMAL_LIMIT``, because one slice took 2 to
4 minutes of solving for 21 steps and two slices took 5 minutes for 15,
with the time per step rising.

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

The proof is bounded at depth 32 cycles from reset (steps 0 to 31). With the
refill fixed, a quiet point with a line resident is reached at step 21, so
the property is checked on resident lines from there on. A rekey walks every
set of the old epoch, and with ``REKEY_SHARE`` at 0 it did not end within
90 cycles of its start in a simulation of the proof configuration, so the rekey goals and the SAE, which needs four resident
lines to meet in one set of each skew, lie far beyond any depth that abc
bmc3 reaches on the slice. The cover task is set to 80 and does not end
within ``FORMAL_LIMIT``, so the pointer property is not proved.

Run alone with the fixed stand-in, the reach tasks gave these results. The
proof at depth 32 and the cover task were not run to their end.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Goal
     - Result
   * - Quiet point with a line resident
     - step 21, 106 s of solving
   * - Maintenance invalidation of a resident line
     - step 21, 228 s of solving
   * - Capacity eviction of a live line
     - none up to step 20, stopped after 14 minutes
   * - Relocation, end of a rekey, SAE
     - not run

A bounded proof from reset cannot take the slice through a whole rekey. The
means left are an initial state that is arbitrary but satisfies the
pointer invariants, assumed over the tag and reverse-pointer RAMs, the
free-line bitmaps and the occupancy counts at step 0, with the init walks
skipped, or a harness around cb_tag, cb_data, cb_rekey and cb_maint alone.
Neither was built in this round.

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
     - ``+maint``, about 45 s
   * - ``slice_pair.rekey.alt``
     - ``tests.list``
     - ``+rekey +maint``, about 65 s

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
``Makefile`` from ``FORMAL_PROOFS``. It holds the seven entries below that
ended with every goal reached on the RTL of commit 0eee6ed. We ran them with ``make formal OUT=build/formal2 JOBS=2`` and
``FORMAL_PROOFS`` set to the entries below, the arbiter and queue entries in
one run and ``slice_persist`` and ``mshr_lines`` in a second.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Entry
     - Result
     - Time
   * - ``issue_arb_grants``, ``issue_arb_slots``, ``issue_arb_grants8``,
       ``issue_arb_grants16``, ``queue_pointers``
     - PASS
     - 10 s, 23 s, 33 s, 18 s and 8 s, 51 s of wall time on two jobs
   * - ``slice_persist``
     - PASS
     - 71 s
   * - ``mshr_lines``
     - PASS
     - 182 s
   * - ``port_order``
     - no result, not in CI
     - cover task 84 s with both goals at step 12, then the proof at depth
       13 solved steps 0 to 10 and had not finished step 11 after 470 s,
       when the 660 s limit of the entry stopped it. An unbounded try with
       abc pdr on the same harness had no answer after 480 s.
   * - ``noninterference``, ``pointers`` and their ``ci_`` entries
     - elaborated, not run, not in CI
     - Their goals were not reached at any depth that ended on the earlier
       RTL, so they cannot pass. Both models elaborate on the new RTL (108 s
       and 55 s). Reach tasks of single goals on the new RTL found no read
       miss of p answered in both copies up to step 15 (367 s), an install
       at step 22 (238 s), and no quiet point with a line resident up to
       step 21 (202 s), so the first goal of each proof now lies beyond the
       depth of its CI entry.

The seven entries took 4 minutes of wall time on two jobs, and
``make ci-formal OUT=build/formal2/ci JOBS=1`` passed all seven in 238 s.
They passed as well on a copy of the RTL that adds the response
destinations of cb_mshr and cb_xbar_ret to commit 0eee6ed, before that
change was committed. The same-ID order
of the port stays in CI in simulation, as ``cb_port.order.alt`` of
``tests.list``.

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
  of one ID meet often. W follows its AW with all strobes set and zero data,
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
  anywhere. The slice is given 2 credits instead of 14, so that issue runs
  out of credits often. It shows that the arbiter's eligibility input
  behaves at the slice as the arbiter proofs allow, so their grant bound
  carries over to a queued partition at the slice. The checker also counts the grants to
  others against S in simulation (``grant_bound_a``).
- ``issue_arb_grants8`` holds the grants to others, plus the credit and
  quanta still ahead of the partition in the rotation, to at most S. With
  these lemmas the induction closes in one step at 8 partitions.
  ``issue_arb_grants16`` proves the same count at the slice's 16 partitions
  with 1-bit weights, where every quantum is one grant and the arbiter is a
  plain rotation. The number of issue slots follows from ``issue_arb_slots``,
  which is proved at 4 partitions only.
- The time a retried partition waits for its wake is outside the bound,
  because the wake comes from the MSHR file when the cause of the retry
  clears.

Grant bound at 16 partitions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The grant count at the slice's 16 partitions is proved with 1-bit weights
only. With the weights at their full 8 bits, these were tried:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Means
     - Result
   * - abc pdr, 16 partitions, 2-bit weights, no lemmas
     - stopped without an answer after 7 minutes (earlier round)
   * - smtbmc with bitwuzla, rotation lemmas, k-induction of length 1,
       2-bit weights
     - no answer within 18 minutes (earlier round)
   * - abc pdr with the rotation lemmas, 2-bit weights
     - stopped without an answer after 12 minutes (earlier round)
   * - smtbmc with yices, rotation lemmas, k-induction of length 1, 8-bit
       weights (``grants16w`` of ``formal/issue_arb_bound.sby``)
     - base case passed, induction step without an answer at the 900 s
       limit. Its cover task (depth 32) solved steps 0 to 17 in 12 s and
       then found nothing more within 1,200 s.

``slice_persist`` is proved at 4 partitions with the package narrowed by
``narrow_pkg.py``. At the slice's 16 partitions abc pdr gave no answer
within 1,100 s in the earlier round, on the crossbar slice with one enqueue
per slice and a single queue RAM. The 16-partition task (``parts16``) stays
in ``formal/slice_grants.sby`` and is not in ``make formal``. The crossbar
treats every partition alike, so the smaller count keeps every kind of
interleaving between the watched partition and the others.

Faults
------

The faults below were planted in build copies of the RTL in earlier rounds,
and each proof or test named failed on its fault. They were not run again in
this round.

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
       partition number with bit 0 flipped).
     - ``same_outcome_a`` fails

Not proved
----------

- Noninterference and the pointer property are not proved. Their goals are
  not all reached within a depth that ends, so both entries fail in
  ``make formal`` and are not in CI. Both harnesses elaborate on the RTL
  of commit 0eee6ed, but neither proof was run on it. Across rekeys, maintenance and evictions both are checked in
  simulation only (``slice_pair.alt``, ``slice_pair.rekey.alt``).
- ``port_order`` at depth 13, the depth its goals need, did not end within
  470 s of its proof task on the RTL of commit 0eee6ed (step 11 open) and
  within 14 minutes on the earlier RTL (step 12 open). It is not in CI, and
  same-ID order is not shown to hold on the states its goals reach.
- The slice proof runs with 2 issue credits instead of 14.
- Every earlier bounded result of the two whole-slice proofs was obtained on
  a slice whose random streams never filled, which could not install a line.
- Noninterference after an SAE or a memory error is not claimed by the
  specification and not checked.
- The grant count at 16 partitions is proved with 1-bit weights only, the
  slot bound at 4 partitions only, and ``slice_persist`` at 4 partitions
  only.
- No fault was planted for the whole-slice proofs themselves. The two faults
  above were run against their simulation twin only.
- The arbiter and queue harnesses are not run in a simulator.
