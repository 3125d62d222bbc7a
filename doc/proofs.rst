Cutbank-SLC proofs
==================

SymbiYosys proves the issue arbiter, the queues and the slice issue stage at
small sizes. It checks the MSHR file, the same-ID order of an upstream port,
the noninterference of one partition between two slices and the pointers of a
slice to a bounded depth. Every harness in ``formal/`` drives the units'
inputs freely within the contract stated by ``assume``, and states each
property as a clocked ``assert property`` of one expression or as an immediate
assertion. ``make formal`` runs ``JOBS`` proofs at once and prints
``PASS formal.<name> (<seconds> s)`` or ``FAIL formal.<name>: <reason>`` for
each. A proof that times out, ends without a result or is undecided is a
failure. Every proof must finish within ``FORMAL_LIMIT`` of
``formal/formal.mk`` (2,400 s). CI runs ``issue_arb_grants``,
``issue_arb_slots``, ``issue_arb_grants8``, ``issue_arb_grants16``,
``queue_pointers`` and ``port_order`` (``CI_PROOFS`` of the ``Makefile``), and
the other four run only in ``make formal``.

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

Run times are wall times of one proof in the last ``make formal JOBS=2`` run
on the shared development machine, which other jobs kept loaded, and include
reading the RTL. That run read commit ef7511f, which has the slice pipeline,
crossbar and writeback-buffer changes of this round merged. The whole target
took 49 minutes in that run, and ``mshr_lines`` and ``slice_persist`` failed
in it. ``mshr_lines`` failed because its harness did not yet keep out the
refused and dropped requests that the crossbar's checked stores added. With
them excluded from its contract it passed when run again alone on commit
56c84a2.

.. list-table::
   :header-rows: 1
   :widths: 14 20 34 14 8 10

   * - Proof
     - Unit and size
     - What is proved
     - Engine and depth
     - Run time
     - In simulation
   * - ``issue_arb_grants``
     - cb_issue_arb, 4 partitions, 2-bit weights, any share 0 to 15
     - A partition that stays eligible sees at most S grants to others before
       its own (S is the sum of the other partitions' served weights). One
       grant per cycle at most, only in an issue slot, only to an eligible
       partition, and a slot with any work is never idle.
     - abc pdr, unbounded
     - 2 s
     - not run
   * - ``issue_arb_slots``
     - as above
     - A partition that stays eligible is granted within
       ``ceil((S + 1 + 2 * REKEY_SHARE) * 16 / (16 - REKEY_SHARE))`` issue
       slots, the bound of *Cutbank-SLC interface specification*, section
       Issue and memory rates.
     - smtbmc with bitwuzla, k-induction of length 4
     - 8 s
     - not run
   * - ``issue_arb_grants8``
     - cb_issue_arb, 8 partitions, 2-bit weights
     - The grant count of ``issue_arb_grants`` for a partition that the
       solver picks, with the rotation lemmas below.
     - smtbmc with bitwuzla, k-induction of length 1
     - 15 s
     - not run
   * - ``issue_arb_grants16``
     - cb_issue_arb, 16 partitions, 1-bit weights
     - The grant count of ``issue_arb_grants8`` at the slice's partition
       count, where every quantum is one grant.
     - smtbmc with bitwuzla, k-induction of length 1
     - 2 s
     - not run
   * - ``queue_pointers``
     - cb_fifo and cb_part_queue, depth 3
     - Count within depth, commit <= issue <= write on the ring, and both
       units (the queue's entries kept beside it, as in the crossbar) match a
       shift-register reference queue through any mix of push,
       issue, commit, retry and wake, so nothing is lost, duplicated or
       reordered across a rewind.
     - abc pdr, unbounded
     - 4 s
     - not run
   * - ``mshr_lines``
     - cb_mshr, 2 MSHRs, 2 targets each
     - No two valid MSHRs in the miss phase hold the same line. A miss that
       leaves K1 without a retry takes exactly one free target slot (a new
       MSHR or a free slot of the matching one). Every response leaves for a
       slot that holds a request and has not been answered, and an MSHR
       retires only after each of its targets was due and answered.
     - abc bmc3, bounded, depth 20 from reset
     - counterexample at step 3 in the run (failed), 105 s after the
       contract fix below
     - ``cb_mshr.lines.alt``
   * - ``port_order``
     - cb_port and cb_xbar_ret, 4 reorder-buffer and write-tracker entries,
       4 slices answering in any order
     - For AXI IDs 0 and 1, every R beat and B belongs to an open burst of
       its ID, and a watched burst gets its beats only after every earlier
       burst of its ID has ended. Its beats carry its own lines in address
       order with RLAST on beat LEN, and its B carries the response of its own
       line.
     - abc bmc3, bounded, depth 12 from reset
     - 379 s
     - ``cb_port.order.alt``
   * - ``noninterference``
     - Two copies of cb_xbar_slice and cb_slice with their memories, the
       proof configuration below
     - Partition p sends the same list of four requests into both copies, and
       the other partition sends free requests into each. In both copies the
       n-th request of p to leave K without a retry has the same outcome (hit
       or miss), and each read of p gets the same response and data, each
       write the same response. In each copy every answer on p's port names a
       request of p of its own kind that was sent, and none is answered twice.
     - abc bmc3, bounded, depth 16 from reset
     - 1,741 s
     - ``slice_pair.alt``, ``slice_pair.rekey.alt``
   * - ``pointers``
     - cb_xbar_slice and cb_slice with its memory, the proof configuration
       below, rekey and maintenance engines live
     - Whenever no op or pointer write is in flight, every valid tag's forward
       pointer names a data line whose reverse pointer is valid and names the
       tag, every valid reverse pointer names a valid tag that points back,
       and no two valid tags of either epoch hold the same line.
     - abc bmc3, bounded, depth 32 from reset
     - 2,003 s
     - ``slice_pair.alt``, ``slice_pair.rekey.alt``
   * - ``slice_persist``
     - cb_xbar_slice, 16 partitions, queues of depth 2, 2 ingress entries and
       2 write slots per port
     - A partition that is eligible (an install offer, or an unissued entry
       in a queue that is not blocked) stays eligible until it is granted or
       its own request is retried, and its grant always takes its install or
       its oldest unissued request.
     - abc pdr, unbounded
     - no result within 1,100 s (failed)
     - ``cb_xbar.grants.alt``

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
  still shows any data that goes to the wrong place. With the full package
  the noninterference proof was stopped at step 11 after 13 minutes, and the
  pointer proof reached step 17 in 17 minutes.
- ``cipher_standin.sv`` replaces cb_cipher. The set index of each skew is the
  line address folded to the set width and XORed with a word of the key, so
  the solver picks where lines meet by picking the key. Draw n of a stream is
  word n mod 4 of the random key, XORed with a constant of the stream. A
  stream refills at any time the solver chooses, in each copy on its own. The
  real refill order is fixed by the rotation and never by demand, so free
  refill covers it. The front pipeline is one stage instead of 11. It is a
  delay line under one hold, so its length moves ops in time without changing
  their order or spacing. Neither property relies on the strength of AES, and
  both copies use the same keys.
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

Each of the two proof files also has a reach task, which is not part of
``make formal`` and is run by hand with sby in the proof folder that
``make formal`` fills. It elaborates the harness with ``Reach`` set, which
turns one reachability goal into an assertion that the goal never holds. A
failing step then gives the shortest trace to the goal, and every step that
passes shows that the goal cannot be reached that early. The cover task holds
the same goals as covers.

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
  its line is answered. A read and a write to one line in flight together have
  no order (*Cutbank-SLC interface specification*, section Ordering), so the
  read may return the line with or without the write's bytes, and the memory
  timing of each copy decides.
- No SAE occurs in either copy, and no rekey, maintenance or REASSIGN runs.
  Memory answers OKAY.

The outcomes of p are compared in commit order, which is p's request order,
and its answers by tag, which is the index of the request in the list.
Response order between different requests of p is not compared, because the
memory timing of each copy is free and a miss may be answered after a later
hit. Same-ID order is restored by the port and proved by ``port_order``.

The proof is bounded at depth 16 cycles from reset (steps 0 to 15). Without
back-pressure and with memory answering in the next cycle, a hit of p is
answered 11 to 12 cycles after its request handshake and a miss 12 to 25
cycles after it. These figures are the simulation's with ``+alone`` (below)
less the ten cipher stages that the stand-in does not have. The cache is
empty at reset, so a hit needs an earlier miss of the same line to have been
installed. In that simulation the first install take comes 34 cycles after
the first request of p and p's occupancy count rises 21 cycles after the
take, which is 24 and 11 cycles with the stand-in.

The reach task looks for the shortest trace in which a read miss of p is
answered in both copies. On the RTL before the merges it found none up
to step 15, in 847 s of solving, and was then stopped to make room for the
final run. The first answer of p in the proof thus comes later than the
simulation's figures suggest, and we have not found out why. The depth holds
up to four requests of p accepted and outstanding together and their commits
in both copies, but no read miss of p answered, and no install or hit on a
resident line.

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
write pending. The checker is bound into cb_slice, so the same module runs in
simulation.

The proof is bounded at depth 32 cycles from reset (steps 0 to 31). A tag is
written only by an install, which needs a miss, its fill and an install op
through the whole pipeline again. The reach task with its first goal looks
for the shortest trace to a nonzero occupancy count, that is an install. On
the RTL before the merges it found none up to step 32 (937 s of solving),
and an earlier run with the quiet point added found none up to step 37. The depth therefore checks that reset leaves the tag and
reverse-pointer RAMs consistent and that no op before the first install
breaks them, and it does not reach a rekey or a maintenance command that
finds a line. Induction was not tried, because the property holds only at
quiet points and needs invariants on every write in flight.

Depth and engines
~~~~~~~~~~~~~~~~~

We measured each means on the shared machine, whose load was 36 to 46 on its
eight cores during these runs. The merged RTL is that of the final run, with
the registered slice pipeline, the crossbar's checked stores and the
writeback-buffer RAM. The other rows read the RTL before those merges.
Solving times are those that the engine reports, and reading the RTL adds 4
to 11 minutes for noninterference and about 4 for pointers.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Proof
     - Means
     - Result
   * - noninterference
     - smtbmc with yices, two-stage cipher stand-in
     - depth 14 in 618 s in the last run, step 14 unfinished after 14 minutes
   * - noninterference
     - btormc, one-stage stand-in
     - steps 0 to 7 in 2 minutes, which abc bmc3 solved in 18 s, then stopped
   * - noninterference
     - abc bmc3, two-stage stand-in
     - steps 0 to 17 in 363 s, step 18 unfinished at the 1,300 s limit
   * - noninterference
     - abc bmc3, one-stage stand-in
     - steps 0 to 16 in 315 s and step 17 in 624 s
   * - noninterference
     - abc bmc3, one-stage stand-in, merged RTL
     - steps 0 to 15 in 732 s, then stopped
   * - pointers
     - smtbmc with bitwuzla, two-stage stand-in
     - depth 22 in 1,002 s in the last run
   * - pointers
     - abc bmc3, two-stage stand-in
     - steps 0 to 33 in 809 s, then stopped
   * - pointers
     - abc bmc3, one-stage stand-in, reach of a quiet point with a line
       resident
     - no such state up to step 37 (1,146 s), stopped at the 1,500 s limit
   * - pointers
     - abc bmc3, one-stage stand-in, merged RTL
     - steps 0 to 31 in 1,298 s, then stopped

A smaller configuration (one MSHR, one tag bank), a start from a symbolic
state that is equal in both copies, abc pdr on the whole slice and a split of
the noninterference property by unit were not tried.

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
rekeys and maintenance, which the proofs do not reach. ``+alone`` leaves
partition 0 alone, one request at a time, without back-pressure and with
memory answering at once, which gives the latencies quoted above.

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Test
     - List
     - Options
   * - ``slice_pair.alt``
     - ``tests.list``
     - ``+maint``, about 30 s
   * - ``slice_pair.rekey.alt``
     - ``tests.list``
     - ``+rekey +maint``, about 40 s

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
  outstanding fetches and writes. Most of its run time is spent reading the
  RTL, and smtbmc with bitwuzla reached only depth 8 in the same time. In
  simulation the checker sees every kind of op of the unit
  testbench, hits and installs included.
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
- ``slice_persist`` passed in 92 to 266 s on the crossbar slice with one
  ingress FIFO per port. On the crossbar slice with one enqueue per slice and
  a single queue RAM, abc pdr ended without an answer at its 1,100 s limit,
  so the property is not proved on the current RTL. Its simulation twin
  ``cb_xbar.grants.alt`` still runs.
- The slice proof takes commits and retries only for a partition with an
  issued request, keeps an install offer until it is taken and a line request
  until it is accepted, and leaves weights, wakes, issue slots and service
  work free. It shows that the arbiter's eligibility input behaves at the
  slice as the arbiter proofs allow, so their grant bound carries over to a
  queued partition at the slice. The checker also counts the grants to
  others against S in simulation (``grant_bound_a``).
- The arbiter's grant bound is proved at 4 and at 8 partitions, not at the
  slice's 16. A direct proof on the whole slice was stopped without an
  answer (abc pdr after 10 minutes, k-induction with the lemmas below after
  7 minutes), and so was abc pdr on the arbiter alone at 16 partitions after
  7 minutes. ``issue_arb_grants8`` holds the grants to others, plus the
  credit and quanta still ahead of the partition in the rotation, to at most
  S. With these lemmas the induction closes in one step at 8 partitions,
  while at 16 partitions with 2-bit weights it timed out after 18 minutes.
  With the same lemmas, abc pdr at 16 partitions and 2-bit weights was
  stopped without an answer after 12 minutes. ``issue_arb_grants16`` proves the same count at the slice's 16
  partitions with 1-bit weights, where every quantum is one grant and the
  arbiter is a plain rotation, and closes in one step in seconds. The credit
  logic of larger quanta is proved at 8 partitions only. The number of issue
  slots follows from ``issue_arb_slots``, which is proved at 4 partitions
  only.
- The time a retried partition waits for its wake is outside the bound,
  because the wake comes from the MSHR file when the cause of the retry
  clears.

Faults
------

The faults below were planted in build copies of the RTL, and each proof or
test named failed on its fault.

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
     - counterexample at step 5 (``stays_eligible_a``)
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

- Noninterference and the pointers are proved only to the depths above. No
  trace shows an answer of p within the first, and neither reaches an
  install, so no state with a resident line is checked. Across rekeys and
  maintenance both are checked only in simulation (``slice_pair.alt``,
  ``slice_pair.rekey.alt``).
- Noninterference after an SAE or a memory error is not claimed by the
  specification and not checked.
- ``slice_persist`` gives no answer on the crossbar slice with a single queue
  RAM, so eligibility persistence at the slice is checked in simulation only.
- No fault was planted for the whole-slice proofs themselves. The two faults
  above were run against their simulation twin only.
- ``make formal`` is not in CI, and the arbiter and queue harnesses are not
  run in a simulator.
