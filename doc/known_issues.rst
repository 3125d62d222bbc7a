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
  not end.
- The pointer-bijection, no-line-resident-twice and noninterference proofs
  are not written. Same-ID order (depth 12) and the MSHR properties (depth
  20) are proved to a bounded depth only, and the MSHR proof sees tag
  misses alone. The arbiter's grant bound is proved at 4 and 8 partitions,
  and its induction at the slice's 16 timed out. See *Cutbank-SLC proofs*.
- ``make pnr`` has no target yet, so no layout figure is claimed. ``make
  synth`` of the whole block did not finish here: the run was stopped in
  mapping after 52 minutes at 6.4 GB on the shared machine, and a run of one
  ``cb_slice`` was stopped the same way, so the units ran one at a time (see
  below). ``make coverage`` and ``make formal`` exist but are not
  in CI, and no coverage figure is claimed (see *Cutbank-SLC proofs* for
  what the proofs cover).
- The rekey walker (``cb_rekey``). There is no relocation, no dual-epoch
  probe and no epoch flip, and an SAE is counted and interrupts but starts no
  rekey. A CTRL write that sets REKEY is refused with PSLVERR, and
  ``HW_FEATURES`` says that the engine is absent. The current key stays at its
  reset value of zero.
- The maintenance engine (``cb_maint``). A MAINT_CMD write that starts an
  operation, REASSIGN included, is refused with PSLVERR, because an accepted
  command that did nothing, or a REASSIGN that moved a cluster without
  cleaning it, would be wrong or would leak a tenant's lines.
- Randomness in the walker's slots during a rekey follows from the walker and
  is not built either.
- The formal proofs (pointer bijection, no line resident twice, no MSHR
  duplicated, same-ID order, bounded grant, noninterference) are not written.
- ``make synth`` and ``make pnr`` have no target yet, so no timing or layout
  figure is claimed. ``make coverage`` and ``make formal`` exist but are not
  in CI (see *Cutbank-SLC proofs* for what the proofs cover).
- ``make coverage`` has not been run to its end, so the unit runs have no
  coverage figure. Its top-level part alone (the coverage model and the
  Verilator runs of ``dv/tests/top.list``, summed by ``make coverage-report``
  with ``OUT=build/coverage``) gave 95.9% of lines and 97.1% of branches of
  ``rtl/`` (39 files). The testbench's cover points are written to the same
  databases but are not yet reported or checked.
- The full-size top-level tests run in CI in the second simulator only. The
  measurement tests (``m_hit_latency``, ``m_all_hit``, ``m_drr_weights``,
  ``r9_port_bandwidth``, ``r12_write_hit_throughput``, ``s5_enqueue_fair``)
  are written for the full size. Run at the reduced configuration,
  ``m_hit_latency`` and ``m_all_hit`` program more clusters than it has and
  fail with PSLVERR on PART_CFG; the other four were not tried there. Their
  Verilator runs at full size are in ``dv/tests/top_full.list``, outside CI,
  and have not been run.

Tests not yet written
---------------------

- The noninterference proof with several requests outstanding.
- A reverse pointer that an injected error turns into another valid pointer
  (the mismatch case of the second review, case 4). Bit flips of the RAM
  model give correctable or uncorrectable words only.

Targets not measured or not met
-------------------------------

- The 400 MHz clock is not met in every unit. ``make synth`` at full size,
  one unit at a time, gives these worst slacks with ideal clocks and wires by
  fan-out. The synthesis tool's own layout estimate, which buffers large nets,
  is given beside each. A unit run applies the block's port delays (a fifth of
  the period) to the unit's own ports, which overstates paths that start at a
  neighbour's flop.

  .. list-table::
     :header-rows: 1
     :widths: 14 12 12 62

     * - Unit
       - Slack
       - Estimate
       - Worst path
     * - ``cb_port``
       - -222 ps
       - +15 ps
       - Reorder-buffer release: the 64-entry round-robin arbiter, the beat
         count of the granted entry, then the successor's head bit through
         ``next_q``. Two fixes moved the free-entry search off this path
         (from -284 ps).
     * - ``cb_regs``
       - -66 ps
       - +33 ps
       - APB address decode into the read-time sum of the four slices'
         occupancy (a ripple of full adders) into ``rdata_q``. A registered
         per-partition sum would remove it.
     * - ``cb_xbar``
       - -0.3 ps
       - +48 ps
       - ``lreq_i`` through the slice hash and the cut-through enqueue into an
         ingress FIFO. The port drives ``lreq_i`` from a flop.
     * - ``cb_cipher``
       - -202 ps
       - +65 ps
       - ``stream_en_i`` through the refill rotation's choice of stream into
         the counter registers ``counter_q``.
     * - ``cb_tag``
       - -598 ps
       - +26 ps
       - ``tinv_req_i`` through the bank and way select of a tag-invalidation
         read into the read-row register of the way RAMs.
     * - ``cb_mshr``
       - -684 ps
       - -30 ps
       - ``wr_token_ok_i`` through the memory write arbiter into the victim
         flag ``mw_victim_q`` of ``cb_mshr_buf``, a path from a port. The
         quota path, from the entry state through the per-partition
         retirement counts and the pool sum into the quota flops of
         ``cb_mshr_part``, is at -63 ps. It was at -15,836 ps when the
         retirements were counted by a chain over all 64 entries into
         ``used_q``.
     * - ``cb_data``
       - -1,936 ps
       - +17 ps
       - From the D1 register ``d1_q`` through the bank's address select onto
         the address pins of the 36 macro tiles of one data bank. Most of the
         delay is the unbuffered fan-out of that net (38 and 36 loads), which
         the estimate buffers.
     * - ``cb_mem``
       - +186 ps
       - +356 ps
       - ``part_cfg_i`` into the write token accumulator.
     * - ``cb_evict``
       - +46 ps
       - +14 ps
       - An output port.

- ``make ci`` took about 35 minutes on two cores of a loaded machine
  (run of ``.ci/run`` on a clean clone), against an aim of ten. The
  full-size 200,000-cycle share measurement alone takes ten to fifteen
  minutes in the second simulator, and Verilator's lint of the whole block
  takes two to three minutes per view.

Mutants that survive
--------------------

One row of ``dv/mutants/mutants.tsv`` is still open: M003 of cb_tag, which is
equivalent by inspection but not yet proved by eqy.
Of the other 29 rows, 26 are caught by a test, one is proved equivalent by a
script in ``dv/mutants/equiv`` that ``make mutants`` runs on the faulty copy,
and two are waived as equivalent by inspection. A proof that fails or does not
end within the proof time-out (2,400 s) counts as a survivor. The units with
every row closed (cb_port, cb_mem, cb_data, cb_mshr, cb_regs) run their
mutants in CI, and cb_tag does not. The ten rows that survived the first run
stand as follows.

.. list-table::
   :header-rows: 1
   :widths: 10 12 78

   * - Row
     - Unit
     - How it is closed
   * - M003
     - cb_tag
     - Open. At a corrected-error total of eight both bounds leave seven
       owed, so the fault is equivalent. ``M003.eqy`` runs at the reduced
       configuration with the tag RAMs and SECDED coders as empty boxes. Its
       first form proved 5,765 of the 5,766 partitions of cb_tag in 40
       minutes. The last, the owed count, was unknown because the partition
       cut it off from the correction flag it depends on. The script now
       keeps the two together, and that partition then proves on its own,
       but no full run of the amended script has ended yet.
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
  SLVERR until the entry is rewritten. No miss installs into those two sets
  meanwhile, and the maintenance that would invalidate the entry is not
  built, so in this build the refusals last until reset.
- A failed fill frees its reserved line when its MSHR has seen the fill,
  which memory timing places among the partition's own misses. In a run with
  memory errors the next miss can therefore take that line or draw a victim
  depending on other partitions' traffic.
- The free-line rule makes the line choice a function of the partition's
  own order, and ``s3_noninterference`` compares outcomes and residency with
  a neighbour idle and saturating, but the property is not proved.
- The MSHR fill, write and victim buffers have no check bits, so a soft error
  in a waiting line reaches the requester or memory unreported.
- A relocation breaks a placement tie with a bit of its next-key ciphertext,
  not with a drawn bit, because it belongs to no partition stream. The bit is
  secret under the key but fixed for the line.
- Entering and leaving rekey mode drains the front of the pipeline, which
  stops issue for about 20 cycles twice per rekey.
- The partition queues are in RAM, but at the reduced configuration
  the crossbar still synthesizes to 287,730 cells (74,229 registers) against
  the 40,000-cell limit of ``make pnr``. Its 512-bit paths dominate: the
  write-data slots (4 per port and slice, below the RAM threshold), their read
  registers and the return queues (``make synth SYNTH_TOP=cb_xbar
  SYNTH_PARAMS=Cfg=cb_pkg::CbCfgReduced``).
- An uncorrectable partition queue word is counted and raises the interrupt,
  but its request still issues with the damaged fields. Ending it at K with
  SLVERR needs a kill input at K that the slice does not have yet.
- A partition queue ECC event in the same cycle as a slice ECC event of the
  same kind is counted once, because each counter takes one event per slice
  and cycle.
- The slice reports at most one error per cycle to the error log; a second
  error in the same cycle is counted but not logged.
- A REASSIGN waits for every MSHR that was valid in its first eight cycles,
  not only those holding a line of the cluster, so a slow fill of another
  partition delays the map change.
- A maintenance op by address is sent again for as long as its line has an
  MSHR or writeback entry in flight, so a steady stream of misses to that
  line can hold ``MAINT_BUSY`` up.
- The free-bitmap word read of the maintenance walk selects one of 2,048
  words at full size in one cycle. Its timing has not been checked.
- Which free data line a miss takes is not known to the testbench, so the
  error-injection tests flip the same bits in every line of the cluster.
  ``e_tag_ecc`` computes the tag's skew from draw 0 of the partition's stream
  and needs the block format of the stream it runs against.
- ``rnd_stress_sae`` reaches the writeback-buffer limit through SAEs of lines
  chosen to crowd two tag sets under the reset index key. Once an SAE starts
  a rekey, later installs go to other sets, so the test will need
  maintenance writebacks to reach that limit.
- The zero-SAE figure of ``cb_tag_sae`` comes from cb_cipher and cb_tag
  alone. The testbench stands in for cb_data and cb_evict: once the slice
  holds 65,536 lines, each install first invalidates a uniformly drawn placed
  line, so the dozen installs still in the pipeline are never drawn.

Expected to fail
----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``c_rekey_miss``, ``c_rekey_writeback``, ``c_rekey_write_around``,
       ``c_sae_rekey``, ``c_rekey_reset``,
       ``r4_rekey_probe``, ``r6_rekey_random``, ``r7_rekey_crowding``,
       ``r8_rekey_throughput``
     - Need the rekey engine, which is not merged.
   * - ``s1_inval_reclaim``
     - The test expects each of the six misses made before the INVAL to
       install once. With seed 331 two of them in every slice draw the same
       victim line, and as specified under Allocation and eviction the later
       miss takes it, so the earlier one installs nothing and its line is
       read from memory again at read-back.
   * - ``s2_reassign_under_traffic``
     - Needs the maintenance engine, which is not built.
   * - ``r7_rekey_crowding``
     - Not yet run against the rekey engine. It fills a full-size slice and
       takes longer than the runs made so far allowed.
   * - ``r8_rekey_throughput``
     - Measures 0.399 lookups per cycle per slice. Its reads are single
       lines with at most 12 outstanding per port, which holds the stream
       near 0.4 per slice with or without a rekey. The four-port stream of
       ``m_rekey_lookups`` gives 0.773 during a rekey.
   * - ``rnd_stress_sae_s24``
     - Every SAE now starts a rekey, and the writeback buffer of some slices
       peaks at one or two entries of four (see Known weaknesses).
   * - ``r3_maint_stale_tag``, ``s1_inval_reclaim``, ``m_ops``,
       ``m_traffic``, ``m_reset_mid``
     - Need the maintenance engine, which is not merged.
