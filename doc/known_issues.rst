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
  in CI, and no coverage figure is claimed (see *Cutbank-SLC proofs* for
  what the proofs cover).
- The top-level tests run in CI in the second simulator only. A Verilator
  build of the whole block with its testbench takes tens of minutes, so the
  Verilator runs of the top level are in the coverage list; the complete
  reduced list has not yet been run in Verilator on the final RTL.

Tests not yet written
---------------------

- The noninterference proof with several requests outstanding.
- A reverse pointer that an injected error turns into another valid pointer
  (the mismatch case of the second review, case 4). Bit flips of the RAM
  model give correctable or uncorrectable words only.

Targets not measured or not met
-------------------------------

- Lookups during a rekey (0.75 per cycle) cannot be measured without the
  rekey walker.
- Zero SAEs over 500,000 random-address installs into a full slice has no
  test yet. ``r7_rekey_crowding`` installs 32,768 lines into a full slice
  during a rekey. Its fill of a full-size slice did not finish in 47 minutes
  in the second simulator. In Verilator, against the rekey engine's branch
  before its merge, it ran 801,840 cycles in about 30 minutes and saw no SAE.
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
     - Note
   * - M003
     - cb_tag
     - Proved equivalent (``M003.eqy``). At a corrected-error total of eight
       both bounds leave seven owed. The proof runs at the reduced
       configuration with the tag RAMs and SECDED coders as empty boxes, and
       keeps the owed count in one partition with the correction flag that
       it depends on.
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
- Which free data line a miss takes is not known to the testbench, so the
  error-injection tests flip the same bits in every line of the cluster.
  ``e_tag_ecc`` computes the tag's skew from draw 0 of the partition's stream
  and needs the block format of the stream it runs against.
- ``rnd_stress_sae`` reaches the writeback-buffer limit through SAEs of lines
  chosen to crowd two tag sets under the reset index key. Once an SAE starts
  a rekey, later installs go to other sets, so the test will need
  maintenance writebacks to reach that limit.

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
   * - ``c_rekey_miss``, ``c_rekey_writeback``, ``c_rekey_write_around``,
       ``c_sae_rekey``, ``c_rekey_reset``,
       ``r4_rekey_probe``, ``r6_rekey_random``, ``r7_rekey_crowding``,
       ``r8_rekey_throughput``
     - Need the rekey engine, which is not merged.
   * - ``r3_maint_stale_tag``, ``s1_inval_reclaim``, ``m_ops``,
       ``m_traffic``, ``m_reset_mid``
     - Need the maintenance engine, which is not merged.
