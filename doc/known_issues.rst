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
- The 400 MHz clock is not shown: no synthesis or layout target exists yet.
  Trial syntheses of single units at the slow ASAP7 corner met 2.5 ns by the
  synthesis tool's estimate with little margin (cb_data 5 ps, cb_port 7 ps,
  cb_regs 14 ps), and cb_data's ``line_ok_o`` path missed by 244 ps in one
  area-traded run. These were build-folder trials, not sign-off.

- ``make ci`` took about 35 minutes on two cores of a loaded machine
  (run of ``.ci/run`` on a clean clone), against an aim of ten. The
  full-size 200,000-cycle share measurement alone takes ten to fifteen
  minutes in the second simulator, and Verilator's lint of the whole block
  takes two to three minutes per view.
- With the top-level tests added in Verilator, ``.ci/run`` on a clean clone
  pinned to two cores (``taskset -c 0,1``, empty ``HOME``) took 108 minutes,
  on a machine whose load average stood between 25 and 60 on eight cores,
  and ended with 99 passed and 2 failed. The two failures were the Verilator
  lint checks, stopped by the 600 s limit that lint had then. The Verilator
  build of the top level took 17 minutes (about 8 minutes of processor
  time), its 28 tests about 290 s of summed run time, and
  ``m_drr_weights.alt`` 30 minutes. The time on an unloaded machine has not
  been measured.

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
  slice), and so are the partition queues. The crossbar alone is far past the
  40,000-cell limit of ``make pnr`` even at the reduced configuration.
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
