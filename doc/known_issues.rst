Cutbank-SLC known issues
========================

This is the one list of what is not built, what fails, which targets are
not met or not measured, and which weaknesses are known. Each line gives its
reason. A test named here stays in the suite. The tests of the table
Expected to fail are also listed, with the same reason, in
``dv/tests/known_fail.list``; the test runner reports such a failure as
``KNOWN`` and counts it apart, so it does not fail CI while it is listed.

Not built
---------

- The SAE of a relocation. On the last pass, a relocation whose two new
  sets are both full stays in place when its old set is one of them, and
  otherwise waits for the next pass, so a rekey whose new sets stay full does
  not end. ``c_rekey_full_sets`` reaches this case and is expected to fail.
- The pointer-bijection and no-line-resident-twice proof, across a rekey and
  across maintenance, and the bounded noninterference proof are not written.
  Same-ID order (depth 12) and the MSHR properties (depth 20, tag misses
  only) are proved to a bounded depth. The arbiter's grant bound is proved
  at 4 and 8 partitions, and its induction at the slice's 16 timed out. See
  *Cutbank-SLC proofs*.
- ``make pnr`` lays out cb_port alone (``PNR_TOP``, after ``make synth
  SYNTH_TOP=cb_port``). No other block and not the whole cache has been
  laid out, and no layout netlist has been proved equal to the RTL.
- No synthesis optimizes across unit borders. ``make synth`` builds each
  unit on its own and times the composed netlist of the block, because a
  flat run of the block was stopped in mapping after 52 minutes at 6.4 GB on
  a shared machine, and so was one of a single ``cb_slice``.
- ``make coverage`` and ``make formal`` exist but are not in CI. The last
  ``make formal JOBS=2`` run (10 proofs, about 22 minutes) passed 9 and failed
  ``slice_persist``, which gave no answer within 1,100 s on the crossbar slice
  with a single queue RAM. It ran on the formal branch with the crossbar
  merged and the other designers' work of this round not merged. The coverage
  model with the Verilator runs of ``dv/tests/top.list`` gave 95.9% of lines
  and 97.1% of branches of ``rtl/`` (39 files), before the MSHR buffers moved
  to RAM and the rekey and maintenance engines were merged. The unit runs have
  not been added to that figure, and the testbench's cover points are
  collected but not reported.

Tests not yet written or not run
--------------------------------

- A reverse pointer that an injected error turns into another valid pointer
  (the mismatch case of the second review, case 4). Bit flips of the RAM
  model give correctable or uncorrectable words only.
- The full-size top-level tests in Verilator (``dv/tests/top_full.list``)
  have not been run on the final RTL. ``r7_rekey_crowding`` is among them.
  Before the merge, against the rekey engine alone, it ran 801,840 cycles in
  Verilator and saw no SAE. Its fill of a full-size slice did not finish in 47
  minutes in the second simulator.
- The six measurement tests (``m_hit_latency``, ``m_all_hit``,
  ``m_drr_weights``, ``r9_port_bandwidth``, ``r12_write_hit_throughput``,
  ``s5_enqueue_fair``), ``m_rekey_lookups`` and ``r8_rekey_throughput`` run
  at the full size in CI in the second simulator only. Each also runs at the
  reduced size in Verilator (the list entries ending in ``_reduced``), with
  its clusters and working set sized from the configuration. At that size the
  all-hit streams check that every lookup hits, and the share targets apply
  as they are. The rate targets are reported but not applied, because a
  reorder buffer of 16 lines per port covers only about 0.59 lookups per
  cycle at a hit latency of 27 cycles, and four write-data slots per port and
  slice, each held until commit, cap the write stream near 0.8. The reduced
  build also has two tag banks per skew instead of 16, which we expect to
  explain most of the drop during a rekey. The figures and times below are
  from the Verilator runs of ``dv/tests/top.list`` by the runner of
  ``make test``, two at a time.

  .. list-table::
     :header-rows: 1
     :widths: 34 48 18

     * - Run
       - Figure at the reduced size
       - Run time
     * - ``m_hit_latency_reduced``
       - 27 cycles from AR to the first R beat (target 28, applied)
       - 1 s
     * - ``m_all_hit_reduced``
       - 0.573 to 0.574 lookups per cycle per slice
       - 4 s
     * - ``m_drr_weights_reduced``
       - Shares 0.5000, 0.2500, 0.1250 and 0.1250 for weights 8:4:2:2
       - 99 s
     * - ``s5_enqueue_fair_reduced``
       - Shares of 0.2500 for each port
       - 12 s
     * - ``r9_port_bandwidth_reduced``
       - 0.593 lines per cycle on one port
       - 4 s
     * - ``r12_write_hit_throughput_reduced``
       - 0.778 lookups per cycle per slice
       - 5 s
     * - ``m_rekey_lookups_reduced``
       - 0.346 to 0.349 lookups per cycle per slice during a rekey
       - 2 s
     * - ``r8_rekey_throughput_reduced``
       - 0.574 lookups per cycle per slice before a rekey and 0.373 to 0.376
         during it
       - 5 s

- ``e_mshr_ecc`` flips stored words of the MSHR buffer RAM models directly,
  because those models have no ``inject_error`` task. It covers a read miss
  answered from the fill buffer and installed, a write-around and a capacity
  victim. A write merged into an MSHR over a damaged word and a dropped
  install with written bytes are not tested at the top level.
- ``x_stalled_master`` holds ports 1 to 3 to 90% of their rate with port 0
  idle, because the specification gives no bound for a port that stops
  taking responses.

Targets not measured or not met
-------------------------------

- The 400 MHz clock is not met in every unit. ``make synth`` at full size
  (commit d4ad30a) gives these worst slacks of each unit's own synthesis,
  with ideal clocks and wires by fan-out. The synthesis tool's own layout
  estimate is given beside each. A unit's synthesis applies the block's port
  delays (a fifth of the period) to the unit's own ports, which overstates
  paths that start at a neighbour's flop. cb_port and cb_regs are built
  within the top, so their figures come from ``make synth SYNTH_TOP=cb_port``
  and ``make synth SYNTH_TOP=cb_regs SYNTH_PARAMS="RekeyEngine=1'b1
  MaintEngine=1'b1"``. cb_cipher and cb_maint give the worst of their four
  builds. In that run the worst paths of four units differ from those
  described below: cb_cipher from ``hold_front_i`` into ``slot_stream``,
  cb_tag from ``tinv_q`` into the write buffer's ``loc_q``, cb_mshr from
  ``rd_token_ok_i`` to the output ``mem_rd_o``, and cb_mem from
  ``part_cfg_i`` into ``rd_token_ok_q``.

  .. list-table::
     :header-rows: 1
     :widths: 14 12 12 62

     * - Unit
       - Slack
       - Estimate
       - Worst path
     * - ``cb_xbar``
       - -314 ps
       - +17 ps
       - ``lreq_i`` through the slice hash and the cut-through enqueue
         arbiter into the staged queue entry and the ingress FIFO. The port
         drives ``lreq_i`` from a flop. With one enqueue per port (265,681
         cells) it was at -0.3 ps, and before the enqueue was staged at
         -1,363 ps.
     * - ``cb_cipher``
       - +184 ps
       - +34 ps
       - Round-key expansion of the randomness key. The refill stream is now
         chosen a cycle ahead and the block counters carry between segments
         of 8, 24 and 32 bits (from -224 ps).
     * - ``cb_tag``
       - -196 ps
       - +73 ps
       - ``tinv_req_i`` through the bank select of a tag-invalidation read
         onto the address pins of the 28 macro tiles of one bank. The logic
         before the RAM is four gates, and most of the delay is the
         unbuffered fan-out of the select (30 loads) and of the address (28
         loads), which the estimate buffers. From -1,503 ps on the same
         measurement, whose logic ran through the lookup's stall decision.
         Inside the unit, timing the synthesized netlist gives -212 ps from
         the invalidation's read-back into the write buffer, -191 ps from
         ``rekey_mode_i`` (a flop in ``cb_rekey``) into the scaled SAE
         candidate, and -82 ps from ``c11_i`` to ``hold_front_o``. The T2
         decode of all four sets meets with 30 ps and T3 with 415 ps.
         Figures move by up to 300 ps between runs of nearly equal RTL.
     * - ``cb_mshr``
       - +40 ps
       - -2 ps
       - ``mem_bret_i`` through the B's MSHR index and line select into
         ``err_o``, from port to port. That output reaches the event
         register of cb_regs through two multiplexers of the slice, so the
         output delay of a fifth of the period overstates it. The run before
         the last RTL change gave +2.6 ps on the same kind of path from
         ``mem_rret_i``. The worst path between flops is at +124 ps, from
         ``k1_q`` into the quota flops of ``cb_mshr_part``. It was at
         -684 ps from ``wr_token_ok_i``
         through the memory write arbiter into ``mw_victim_q``. That flag
         now comes from a register of cb_mem, the arbiter finds its grant
         by a tree and picks into a register, and the retirement counts of
         the quota are registered (the quota path was at -63 ps).
     * - ``cb_data``
       - -131 ps
       - +52 ps
       - The free-line candidate of ``cb_data_free``: from the registered
         usable clusters of a partition through the pick of the next cluster
         after the last claim (one of 64) and the choice of its queue head
         into ``cand_q``. The synthesis tool builds the pick as a chain of
         gates. The data bank's address pins, at -2,138 ps before, are now
         driven from registers of each bank through one copy of the controls
         per column of tiles.
     * - ``cb_mem``
       - +128 ps
       - +342 ps
       - ``part_cfg_i`` into the registered write token flag
         ``wr_token_ok_q``.
     * - ``cb_evict``
       - -65 ps
       - +3 ps
       - ``alloc_req_i`` straight to ``alloc_rsp_o``, a path between two
         ports.
     * - ``cb_rekey``
       - +371 ps
       - +99 ps
       - ``head_q`` to the output ``svc_op_o``.
     * - ``cb_maint``
       - +1,073 ps
       - +1,098 ps
       - ``cmd_i`` into the pending-op register ``todo_q``.
     * - ``cb_port``
       - -4 ps
       - +11 ps
       - The AW queue's read pointer into ``pending_q`` of the write
         tracker.
     * - ``cb_regs``
       - +5 ps
       - +77 ps
       - ``apb_req_i`` into the error log register ``err_where_q``.

- Across unit borders the block misses the clock too. ``make synth`` times
  the composed netlist of 6,483,632 cells (commit d4ad30a) with pin loads
  alone, because a wire estimate from the area of the whole block (mostly
  macros) does not fit the short nets inside a unit. Each row gives the
  worst of the unit's copies. Most paths start at bit 901 of ``k1_q`` in
  cb_mshr and run through the slice into other units.

  .. list-table::
     :header-rows: 1
     :widths: 14 12 74

     * - Unit
       - Slack
       - Worst path in the block
     * - ``cb_rekey``
       - -45,764 ps
       - ``k1_q`` of cb_mshr into ``buf_q``. A gate of cb_rekey reads
         ``rst_ni`` as data, and the slew of the unbuffered reset net (every
         register of the block) makes the path slow. The figure is timed
         without the reset tree that layout builds.
     * - ``cb_mshr``
       - -1,685 ps
       - ``k1_q`` through the slice and back into ``inst_q`` of
         ``cb_mshr_entry``.
     * - ``cb_cipher``
       - -1,245 ps
       - ``k1_q`` of cb_mshr into the refill stream choice ``slot_stream``.
     * - ``cb_xbar``
       - -841 ps
       - ``k1_q`` of a slice's cb_mshr into the issue register
         ``issue_op_q``.
     * - ``cb_data``
       - -810 ps
       - ``k1_q`` of cb_mshr into ``usable_q`` of ``cb_data_free``.
     * - ``cb_maint``
       - -714 ps
       - ``k1_q`` of cb_mshr into ``inflight_q``.
     * - ``cb_evict``
       - -190 ps
       - ``k1_q`` of cb_mshr into ``occ_q``.
     * - ``cb_tag``
       - -87 ps
       - ``k1_q`` of cb_mshr into the write buffer's ``loc_q``.
     * - ``cb_regs``
       - -62 ps
       - ``k1_q`` of a slice's cb_mshr into the event register ``evt_q``.
     * - ``cb_mem``
       - +89 ps
       - Inside the unit, ``rd_token_ok_q`` into itself.
     * - ``cb_port``
       - +461 ps
       - Inside the reorder buffer, ``release_idx_q`` into ``cur_left_q``.

- The crossbar at the reduced configuration synthesizes to 287,730 cells
  (74,229 registers) against the 40,000-cell limit of ``make pnr``, although
  its partition queues are in RAM. Its 512-bit paths dominate: the write-data
  slots (4 per port and slice, below the RAM threshold), their read registers
  and the return queues (``make synth SYNTH_TOP=cb_xbar
  SYNTH_PARAMS=Cfg=cb_pkg::CbCfgReduced``).
- The timing of the maintenance walk's free-bitmap word select (one of 2,048
  words at full size) has not been synthesized since it was built.
- The crossbar at the reduced configuration synthesizes to 36,382 cells
  (3,777 registers, every macro tile counted as one cell) against the
  40,000-cell limit of ``make pnr`` (``make synth SYNTH_TOP=cb_xbar
  SYNTH_PARAMS=Cfg=cb_pkg::CbCfgReduced``). Its worst slack there is -609 ps
  with ideal wires and +20 ps by the estimate, on the path from ``lreq_i``
  through the enqueue arbiter to the write-slot busy bits, which exists only
  without an ingress FIFO. At full size it is 67,544 cells (``make synth
  SYNTH_TOP=cb_xbar``). Neither has been placed and routed.
- The crossbar's write-data and response RAMs carry no ECC, so an upset in
  one of their rows reaches the line or the port with a valid code.
- The crossbar enqueues one request per slice per cycle, weighted like the
  issue, so a port's traffic for one partition can delay another partition's
  request within the issue bound. The interface specification does not yet
  list the enqueue slot among the residual shared channels.
- An uncorrectable release word of the crossbar releases no write slot, so
  the slot stays busy until reset. Errors in the issued and the released word
  of one cycle are counted once.
- The timing of the rekey's four-set tag decode and two T3 selections, and of
  the maintenance walk's free-bitmap word select (one of 2,048 words at full
  size), has not been synthesized since those were built.
- The timing of the rekey's four-set tag decode and two T3 selections has not
  been synthesized since those were built. The maintenance walk's free-bitmap
  word select (one of 2,048 words at full size) was timed in a netlist of
  ``make synth SYNTH_TOP=cb_data`` taken after the bank change and before the
  candidate changes, at +18 ps from port to port with the port delay on both
  sides. In the slice both of its ends are registers of ``cb_maint``.
- CI time. ``.ci/run`` on a clean clone with an empty ``HOME`` ended with 168
  passed, 0 failed and 4 known failures. Pinned to two cores it took 44
  minutes, against an aim of ten and a limit of thirty for this stage; a run
  on six other cores of the same machine went on beside it for its first 24
  minutes and took 24 minutes. The full-size measurements in the second
  simulator dominate (``m_drr_weights.alt`` alone took 394 s on two cores),
  with the Verilator lint of the whole block (two views, about 5 minutes
  each) and the build of the top-level model. ``s3_noninterference.alt``
  took 45 minutes in the second simulator after the MSHR buffers moved to RAM
  (3.5 minutes before), during which that simulator restarted twice with an
  internal fault, so it runs from ``dv/tests/top_full.list`` outside CI. The
  same test runs in Verilator in CI in about 20 s.

Mutants that survive
--------------------

No row of ``dv/mutants/mutants.tsv`` survives. Of the 30 rows, 26 are caught
by a test, two are proved equivalent with eqy by scripts in
``dv/mutants/equiv`` that ``make mutants`` runs on the faulty copy, and two are
waived as equivalent by inspection. A proof that fails or does not end within
the proof time-out (2,400 s) counts as a survivor. The units whose rows all
close quickly (cb_port, cb_mem, cb_data, cb_mshr, cb_regs) run their mutants in
CI. cb_tag does not, because its proof took 16 minutes with eqy running two
jobs and about 40 with one. The ten rows that survived the first run were
closed as follows.

.. list-table::
   :header-rows: 1
   :widths: 10 12 78

   * - Row
     - Unit
     - How it is closed
   * - M003
     - cb_tag
     - Proved equivalent (``M003.eqy``). At a corrected-error total of eight
       both bounds leave seven owed. The proof runs at the reduced
       configuration with the tag RAMs and SECDED coders as empty boxes, and
       keeps the owed count in one partition with the correction flag that
       it depends on.
   * - M005
     - cb_data
     - Caught by ``cb_data.alt``, which reports responses missing when the
       walk stops early.
   * - M014
     - cb_data
     - Caught by ``cb_data.alt``, whose victim with a disagreeing tag must be
       dropped.
   * - M016
     - cb_mshr
     - Proved equivalent (``M016.eqy``) at the reduced configuration. The B
       index keeps the low bits of the ID, and the base 64 is a multiple of
       the entry count.
   * - M019
     - cb_data
     - Caught by ``cb_data.alt``: a late answer arrives while a victim that
       sent no invalidation is at the head of the queue.
   * - M021
     - cb_data
     - Caught by ``cb_data.alt``: a bank whose pending write has retired must
       not hold the slice.
   * - M024
     - cb_data
     - Caught by ``cb_data.alt``, whose read through a stale tag expects a
       forced invalidation.
   * - M025
     - cb_regs
     - Waived. Every branch of the write check assigns ``write_error``, so its
       default is never read. A proof of cb_regs in the form of
       ``M016.eqy`` was stopped after 25 minutes with 2,352 of its 4,138
       partitions proved.
   * - M026
     - cb_mshr
     - Waived. ``merge_write`` is read only for a merge into an MSHR, and the
       branch that decides that merge assigns it. No eqy run of cb_mshr,
       which is larger than cb_regs, was taken to the end.
   * - M028
     - cb_mshr
     - Caught by ``cb_mshr.alt``, which keeps two SAE victims in the
       writeback buffer and checks the ID of each write.

Known weaknesses
----------------

- A lookup that misses beside an uncorrectable tag entry is refused with
  SLVERR until an install or relocation rewrites the entry, or maintenance of
  the data line it held invalidates it. No miss installs into those two sets
  meanwhile.
- A failed fill frees its reserved line when its MSHR has seen the fill,
  which memory timing places among the partition's own misses. In a run with
  memory errors the next miss can therefore take that line or draw a victim
  depending on other partitions' traffic (review finding P7).
- The free-line rule makes the line choice a function of the partition's
  own order, and ``s3_noninterference`` compares outcomes and residency with
  a neighbour idle and saturating, but the property is not proved. That test
  also passed on the earlier rule, whose queues did not run dry in its
  traffic; the ``cb_data`` unit test checks every free-line claim against the
  rule.
- The 16-entry writeback buffer holds its SAE and maintenance victims in
  flops without check bits, so a soft error in a waiting victim reaches
  memory unreported (the rest of review finding P6, whose MSHR buffers now
  carry SECDED). Its 9,216 bits with check bits would go to a 1R1W RAM
  behind the wrapper. The buffer sends a line in the cycle its arbiter picks
  it, so the RAM read needs a pick register ahead of the memory port, as the
  MSHR memory writes have, plus an encoder at the victim port and a decoder
  at the send port. Kept in flops, it would need 1,024 check-bit flops and
  one decoder on the send multiplexer.
- An uncorrectable partition-queue word is counted and raises the interrupt,
  but its request still issues with the damaged fields. A damaged write slot
  or line can then store another write's data, or write another line, with
  OKAY (review finding X3). Ending it at K with SLVERR needs a kill input at K
  that the slice does not have.
- A partition-queue ECC event in the same cycle as a slice ECC event of the
  same kind is counted once, because each counter takes one event per slice
  and cycle. The slice reports at most one error per cycle to the error log;
  a second error in the same cycle is counted but not logged.
- A relocation breaks a placement tie with a bit of its next-key ciphertext,
  not with a drawn bit, because it belongs to no partition stream. The bit is
  secret under the key but fixed for the line.
- Entering and leaving rekey mode drains the front of the pipeline, which
  stops issue for about 20 cycles twice per rekey. Up to seven SAE-started
  rekeys are queued per slice, and further ones are dropped.
- A REASSIGN waits for every MSHR that was valid in its first eight cycles,
  not only those holding a line of the cluster, so a slow fill of another
  partition delays the map change.
- A maintenance op by address is sent again for as long as its line has an
  MSHR or writeback entry in flight, so a steady stream of misses to that
  line can hold ``MAINT_BUSY`` up.
- The checks of the two-port RAM wrapper are held while the logic that drives
  it is in reset. Without that, some random start states fired the range
  check of the partition-queue RAMs at the first clock edge, because a reset
  synchronizer that starts low gives the logic behind it no reset edge.
- ``cb_mshr.sv`` keeps the K0 match, the K registers and the error
  reporting of the commit stage, and is 672 lines of logic after the decision,
  the entry file and the memory traffic moved to files of their own. That is
  a little past the split guide of about 600.
- The reference model knows which data line a miss takes only when a test
  fixes the commit order in each slice. The error-injection tests do not, so
  they flip the same bits in every line of the cluster.
- ``rnd_stress_sae`` fills the writeback buffer of every slice with SAE
  victims and CLEAN writebacks together. Every SAE starts a rekey that
  spreads later installs over other sets, so no test fills the buffer with
  SAE victims alone.
- The zero-SAE figure of ``cb_tag_sae`` comes from cb_cipher and cb_tag
  alone. The testbench stands in for cb_data and cb_evict: once the slice
  holds 65,536 lines, each install first invalidates a uniformly drawn placed
  line, so the dozen installs still in the pipeline are never drawn.
- Mutant M019 is caught only because the ``cb_data`` testbench's tag model
  answers invalidations in one to three cycles. cb_tag always answers in two.
- A relocation SAE evicts the line being moved, not a drawn candidate of its
  new sets, so that line's partition loses it to the tags of the new sets.
  From the third pass on the walker holds a writeback entry for every
  relocation it offers, and waits while none is free.
- The tag banks are read for the op in C11 in every cycle it waits, so an op
  held at the front reads its RAMs again each cycle.
- The carry into the upper 32 bits of a stream's block counter, after 2^32
  blocks, is not reached in simulation.

Expected to fail
----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``s1_inval_reclaim``
     - The test expects each of the six misses made before the INVAL to
       install once. With seed 331 two of them in every slice draw the same
       victim line, and as specified under Allocation and eviction the later
       miss takes it, so the earlier one installs nothing and its line is
       read from memory again at read-back. The data checks pass. The test's
       expectation is to be corrected to the specification.
   * - ``rnd_stress_sae_s24``
     - The test requires every slice to fill its writeback buffer. Every SAE
       now starts a rekey, and the buffer of some slices peaks at one or two
       entries of four (see Known weaknesses).
   * - ``rnd_stress_sae_s25``
     - As seed 24 (slice 0 peaks at three entries in the second simulator,
       slice 1 at two in Verilator). The test is in
       ``dv/tests/top_full.list``. The second simulator gives the same
       failure on the RTL before the relocation SAE.
   * - ``c_rekey_full_sets``
     - Twelve dirty lines of slice 0 whose sets under the next key are set 0
       in both skews are rekeyed with no reserve ways in use. The relocation
       SAE is not built, so the moves that find both sets full never end, and
       the rekey of slice 0 is still running past the four-pass bound (6,144
       cycles at the reduced size). The data checks pass.
