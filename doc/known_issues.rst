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
- ``make pnr`` has no target yet, so no layout figure is claimed. ``make
  synth`` of the whole block did not finish here: the run was stopped in
  mapping after 52 minutes at 6.4 GB on the shared machine, and a run of one
  ``cb_slice`` was stopped the same way, so the units ran one at a time (see
  below). ``make coverage`` and ``make formal`` exist but are not
  in CI, and no coverage figure is claimed (see *Cutbank-SLC proofs* for
  what the proofs cover).
- The top-level tests run in CI in the second simulator only. A Verilator
  build of the whole block with its testbench takes tens of minutes, so the
  Verilator runs of the top level are in the coverage list; the complete
  reduced list has not yet been run in Verilator on the final RTL.

Tests not yet written
---------------------

- Second review, case 1 (a line freed under an install that claimed it):
  the rule is built and the pipeline model checks it, but no top-level test
  reaches the window, which needs a maintenance INVAL or a timed SAE.
- Second review, cases 4 and 6 (uncorrectable reverse pointer, partial write
  into an uncorrectable word) and review finding 10: the RAM models have an
  error-injection task, but the top-level testbench does not use it yet.
- Review findings 4, 6, 7 and 8 need the rekey walker.
- The noninterference proof with several requests outstanding.

Targets not measured or not met
-------------------------------

- Lookups during a rekey (0.75 per cycle) cannot be measured without the
  rekey walker.
- Zero SAEs over 500,000 random-address installs into a full slice has no
  test yet.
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
       - -15,030 ps
       - -13,459 ps
       - From the K-stage ``pid_q`` through the allocation decision (about 400
         two- and three-input gates in series) into the per-partition MSHR
         counts ``used_q`` of ``cb_mshr_part``. A miss this large makes the
         synthesis tool relax the whole clock, so the unit's other paths are
         not judged.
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

Of the 30 rows of ``dv/mutants/mutants.tsv``, 20 are caught by their unit's
test and 10 survive (run with ``make mutants`` over every unit). Until each
survivor has a test, or a proof that it is equivalent, only the units with no
survivor (cb_port, cb_mem) run their mutants in CI.

.. list-table::
   :header-rows: 1
   :widths: 10 12 78

   * - Row
     - Unit
     - Note
   * - M003
     - cb_tag
     - Saturation bound of the corrected-error count; the test never owes more
       than eight corrections at once.
   * - M005
     - cb_data
     - Init walk counting down; the unit tests start from cleared RAM models.
   * - M014
     - cb_data
     - Match of a tag-invalidation answer; no test sends an uncorrectable
       answer with no match.
   * - M016
     - cb_mshr
     - Writeback-buffer index from a B; likely equivalent, because the base
       is a multiple of the entry count, but not proved.
   * - M019
     - cb_data
     - Response slot search of the invalidation queue; not reached by a test.
   * - M021
     - cb_data
     - Clearing of a bank's pending write; the tests do not read the line
       that the stale pending write would forward.
   * - M024
     - cb_data
     - Forced tag invalidation after a reverse-pointer mismatch; no unit test
       makes the mismatch.
   * - M025
     - cb_regs
     - Default of the write-error flag; a write path the test does not use.
   * - M026
     - cb_mshr
     - Default of the merge-write flag; the unit test does not check the
       bytes a merged read leaves in the line buffer.
   * - M028
     - cb_mshr
     - Memory ID of a writeback-buffer write; the unit test has no SAE
       victims.

Known weaknesses
----------------

- An uncorrectable tag entry never matches and the lookup is handled as a
  miss. If that entry held a dirty line, a later read returns memory's older
  data with OKAY. The error is logged and interrupts, but the read itself is
  not marked.
- A fill that returns a memory error is not installed, and the line it had
  reserved stays out of use until a later victim draw of the same partition
  takes it, so the partition's capacity is one line short meanwhile.
- Which free line a miss takes is not specified, and the free-line queues
  are refilled at one line per cycle per cluster. The choice therefore
  depends on how closely a partition's own misses follow each other, which
  other partitions' load can change through the shared issue pipeline. The
  noninterference test passes at the sizes it runs, but the property is not
  proved.
- The stream counters are 32 bits, so a partition stream repeats after
  2^32 blocks (about 10.7 s at 400 MHz of continuous refill); firmware must
  load a new RAND_KEY before then.
- The tag unit fetches system draws ahead; a RAND_KEY load does not flush
  them, so up to four SAE choices after a load use draws of the old key.
- The MSHR line buffers and victim buffers are flops (about 70 kbit per
  slice). The partition queues are in RAM, but at the reduced configuration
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

Expected to fail
----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``d_rekey``
     - Needs the rekey walker, which is not built.
   * - ``s2_reassign_under_traffic``
     - Needs the maintenance engine, which is not built.
   * - ``r10_poison``
     - Needs an uncorrectable error injected into a data word; the
       injection path is not in the testbench yet.
