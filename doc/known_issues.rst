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
  not end. No test reaches this case.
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
  ``make formal`` run (8 proofs, all passed, about 9 minutes) was made before
  the MSHR buffers moved to RAM and the rekey and maintenance engines were
  merged, and has not been repeated on the final RTL. The coverage model with
  the Verilator runs of ``dv/tests/top.list`` gave 95.9% of lines and 97.1% of
  branches of ``rtl/`` (39 files), also before those merges. The unit runs
  have not been added to that figure, and the testbench's cover points are
  collected but not reported.

Tests not yet written or not run
--------------------------------

- A reverse pointer that an injected error turns into another valid pointer
  (the mismatch case of the second review, case 4). Bit flips of the RAM
  model give correctable or uncorrectable words only.
- A directed test of review finding P2 (a write right behind an install).
- Maintenance during a rekey. Both engines share the service slots, and the
  specification states the outcome, but no test starts one during the other.
- The full-size top-level tests in Verilator (``dv/tests/top_full.list``)
  have not been run on the final RTL. ``r7_rekey_crowding`` is among them.
  Before the merge, against the rekey engine alone, it ran 801,840 cycles in
  Verilator and saw no SAE. Its fill of a full-size slice did not finish in 47
  minutes in the second simulator.
- The six measurement tests (``m_hit_latency``, ``m_all_hit``,
  ``m_drr_weights``, ``r9_port_bandwidth``, ``r12_write_hit_throughput``,
  ``s5_enqueue_fair``) and ``m_rekey_lookups`` are written for the full size
  and run in CI in the second simulator only. ``m_hit_latency`` and
  ``m_all_hit`` refuse the reduced configuration (their cluster masks are
  sized for the full one).

Targets not measured or not met
-------------------------------

- The 400 MHz clock is not met in every unit. ``make synth`` at full size
  (commit 902d54a) gives these worst slacks of each unit's own synthesis,
  with ideal clocks and wires by fan-out. The synthesis tool's own layout
  estimate is given beside each. A unit's synthesis applies the block's port
  delays (a fifth of the period) to the unit's own ports, which overstates
  paths that start at a neighbour's flop. cb_port and cb_regs are built
  within the top, so their figures come from ``make synth SYNTH_TOP=cb_port``
  and ``make synth SYNTH_TOP=cb_regs SYNTH_PARAMS="RekeyEngine=1'b1
  MaintEngine=1'b1"``. cb_cipher and cb_maint give the worst of their four
  builds.

  .. list-table::
     :header-rows: 1
     :widths: 14 12 12 62

     * - Unit
       - Slack
       - Estimate
       - Worst path
     * - ``cb_port``
       - -15 ps
       - +17 ps
       - The AW queue's read pointer into the free-entry index
         ``free_idx_q`` of the reorder buffer's order list.
     * - ``cb_regs``
       - -128 ps
       - +15 ps
       - APB address decode into the read-time sum of the four slices'
         occupancy (a ripple of full adders) into ``rdata_q``. A registered
         per-partition sum would remove it.
     * - ``cb_xbar``
       - -135 ps
       - +49 ps
       - ``lreq_i`` through the slice hash and the cut-through enqueue into an
         ingress FIFO. The port drives ``lreq_i`` from a flop.
     * - ``cb_cipher``
       - -301 ps
       - +41 ps
       - ``stream_en_i`` through the refill rotation's choice of stream into
         the counter registers ``counter_q``.
     * - ``cb_tag``
       - -280 ps
       - +48 ps
       - ``c11_i`` into the drawn-bit register ``draw_q``.
     * - ``cb_mshr``
       - -219 ps
       - +4 ps
       - ``wr_token_ok_i`` through the memory write arbiter into the read
         address of the writeback buffer RAM of ``cb_mshr_buf``, a path from
         a port. The
         quota path, from the entry state through the per-partition
         retirement counts and the pool sum into the quota flops of
         ``cb_mshr_part``, is at -63 ps. It was at -15,836 ps when the
         retirements were counted by a chain over all 64 entries into
         ``used_q``.
     * - ``cb_data``
       - -430 ps
       - +80 ps
       - ``fill_fail_mshr_i`` into the free-line candidate register
         ``cand_q`` of ``cb_data_free``.
     * - ``cb_mem``
       - +160 ps
       - +391 ps
       - ``part_cfg_i`` into the write token accumulator.
     * - ``cb_evict``
       - -65 ps
       - +3 ps
       - ``alloc_req_i`` straight to ``alloc_rsp_o``, a path between two
         ports.
     * - ``cb_rekey``
       - +387 ps
       - +105 ps
       - ``head_q`` to the output ``svc_op_o``.
     * - ``cb_maint``
       - +1,011 ps
       - +1,092 ps
       - ``cmd_i`` into the pending-op register ``todo_q``.

- Across unit borders the block misses the clock too. ``make synth`` times
  the composed netlist of 6,724,320 cells (commit 902d54a) with pin loads
  alone, because a wire estimate from the area of the whole block (mostly
  macros) does not fit the short nets inside a unit. Each row gives the
  worst of the unit's copies. Most paths start at bit 894 of ``k1_q`` in
  cb_mshr, whose inverted copy drives ``commit_o`` to 124 loads across the
  slice.

  .. list-table::
     :header-rows: 1
     :widths: 14 12 74

     * - Unit
       - Slack
       - Worst path in the block
     * - ``cb_rekey``
       - -43,835 ps
       - ``k1_q`` of cb_mshr through ``commit_o`` and the tag's
         ``walk_rsp_o`` into ``buf_q``. A gate of cb_rekey reads ``rst_ni``
         as data, and the slew of the unbuffered reset net (every register
         of the block) makes the rest of the path slow. The figure is
         timed without the reset tree that layout builds.
     * - ``cb_data``
       - -1,152 ps
       - ``k1_q`` of cb_mshr through ``commit_o`` (124 loads) into
         ``cand_q`` of ``cb_data_free``.
     * - ``cb_cipher``
       - -959 ps
       - ``k1_q`` of cb_mshr through ``commit_o`` into ``counter_q``.
     * - ``cb_mshr``
       - -600 ps
       - ``k1_q`` through ``commit_o`` and back into ``inst_q``.
     * - ``cb_mem``
       - -273 ps
       - ``rd_tokens_q`` of cb_regs into the read token accumulator
         ``rd_acc_q``.
     * - ``cb_evict``
       - -182 ps
       - ``k1_q`` of cb_mshr through ``commit_o`` into ``occ_q``.
     * - ``cb_xbar``
       - -124 ps
       - ``k1_q`` of a slice's cb_mshr through ``commit_o`` into the
         partition queue's ``issued_q``.
     * - ``cb_maint``
       - -35 ps
       - ``k1_q`` of cb_mshr through ``commit_o`` into ``inflight_q``.
     * - ``cb_tag``
       - +171 ps
       - ``k1_q`` of cb_mshr through ``commit_o`` into ``draw_q``.
     * - ``cb_regs``
       - +323 ps
       - ``apb_req_i`` into ``rdata_q``.
     * - ``cb_port``
       - +357 ps
       - Inside the reorder buffer, ``valid_q`` into ``head_q``.

- The crossbar at the reduced configuration synthesizes to 287,730 cells
  (74,229 registers) against the 40,000-cell limit of ``make pnr``, although
  its partition queues are in RAM. Its 512-bit paths dominate: the write-data
  slots (4 per port and slice, below the RAM threshold), their read registers
  and the return queues (``make synth SYNTH_TOP=cb_xbar
  SYNTH_PARAMS=Cfg=cb_pkg::CbCfgReduced``).
- The timing of the rekey's four-set tag decode and two T3 selections, and of
  the maintenance walk's free-bitmap word select (one of 2,048 words at full
  size), has not been synthesized since those were built.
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
- The MSHR fill, write and victim buffers have no check bits, so a soft error
  in a waiting line reaches the requester or memory unreported (review
  finding P6). The 16-entry writeback buffer is still flops.
- An uncorrectable partition-queue word is counted and raises the interrupt,
  but its request still issues with the damaged fields. Ending it at K with
  SLVERR needs a kill input at K that the slice does not have.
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
- ``cb_mshr.sv`` is about 1,100 lines, past the split guide of about 600.
- Which free data line a miss takes is not known to the testbench, so the
  error-injection tests flip the same bits in every line of the cluster.
- ``rnd_stress_sae`` reaches the writeback-buffer limit through SAEs of lines
  chosen to crowd two tag sets. Now that every SAE starts a rekey, later
  installs go to other sets, so seed 24 no longer fills the buffer in every
  slice; maintenance writebacks would reach that limit.
- The zero-SAE figure of ``cb_tag_sae`` comes from cb_cipher and cb_tag
  alone. The testbench stands in for cb_data and cb_evict: once the slice
  holds 65,536 lines, each install first invalidates a uniformly drawn placed
  line, so the dozen installs still in the pipeline are never drawn.
- Mutant M019 is caught only because the ``cb_data`` testbench's tag model
  answers invalidations in one to three cycles. cb_tag always answers in two.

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
