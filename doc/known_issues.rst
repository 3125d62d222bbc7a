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

- Noninterference (two slices) and the pointer property (one slice) are not
  proved. Both start from a warm cache whose states satisfy the pointer
  invariants but are not shown to be reachable from reset. The
  noninterference goals task (depth 30) solved steps 0 to 15 with no
  assertion failed, its victim goal and the other partition's answered miss
  at step 13 and the read miss of the watched partition answered in both
  copies at step 15, and was stopped in step 16 after 27 minutes of solving;
  the hit on a line that the partition's own install wrote, which the
  simulator puts near step 28, was not reached. The pointer tasks reached
  the quiet point (3), a maintenance invalidation (13), a capacity eviction
  (14), an SAE (17), a walk-read of an old tag (7), a relocation (18) and
  the end of a rekey (16), each with no assertion failed within the steps
  solved (18, 18 and 17), but not an install, which a cover task without the
  pointer assertions first reaches at step 21; the idle task took 30 minutes
  for its step 18 alone. These long runs read the RTL of commit ae50db1 and
  were not repeated on the RTL of f7333ee, on which only the ``ci_`` entries
  ran. Tried in this round: a warm start of the tag, reverse-pointer,
  free-line and occupancy state, a rekey started inside its last pass, a
  38-bit address and 4 issue credits to shrink the model, one engine run for
  the goals and the properties, and a simulator trace that showed the late
  first answer to be the pipeline's own latency. Across full rekeys,
  maintenance and evictions both properties are checked in simulation
  (``slice_pair.alt``, ``slice_pair.rekey.alt``). See *Cutbank-SLC proofs*.
- ``port_order`` runs at depth 11 on a line of one 8-byte beat, so a burst
  of lines is a burst of beats and the data beats of a line are not split.
- ``slice_persist`` is proved at 4 partitions only, with 2 and with 14
  issue credits. ``mshr_lines`` takes tag misses only and runs to depth 20.
  The grant count at 16 partitions is proved with 1-bit weights only.
  With 8-bit weights at 16 partitions, k-induction with the rotation lemmas
  gave no answer within 900 s (yices) and 14 minutes (bitwuzla), and abc
  pdr with the same lemmas none within 1,200 s. ``slice_persist`` at 16
  partitions cannot take a queue of one entry, which cb_part_queue refuses.
- ``make pnr`` lays out the 51 blocks of its table one by one, and every one
  passes on the RTL of commit f7333ee (see the README). The composed slice
  is not laid out as one block, so the wires between its units are timed
  only by the port delays of ``pnr/block.sdc`` and by ``make synth``. For
  nine blocks the RTL holds an unknown value (a case with no matching branch,
  for example), and the equivalence proof of their routed netlists lets the
  netlist choose any value there.
- Only the netlist of ``make gl-sim`` has been simulated (the reset check and
  ``d_read_miss_hit``, on commit f7333ee), with zero delays. No routed
  netlist has been simulated, and no other top-level test has run on a
  netlist.
- CI runs ten proof entries. ``ci_noninterference`` (depth 14) and
  ``ci_pointers`` (depth 15) check the two whole-slice properties with only
  the goals that lie within their depths, and pass without proving either
  property. ``make ci-formal JOBS=2`` passed all ten on commit 24a760f in
  2,011 s on the shared machine at a load of 65 to 80. The two ``ci_``
  entries took 1,555 s and 963 s, most of it elaboration (370 s and 173 s
  of processor time), which is longer than a few minutes even on an idle
  core. The clean-clone ``.ci/run`` was not repeated on this commit.

Tests not yet written or not run
--------------------------------

- The specification gives the reverse pointer as one 25-bit codeword but
  fixes neither its fields nor the SECDED code, so the testbench cannot
  encode a chosen pointer. ``s4_rptr_mismatch`` and
  ``s4_rptr_mismatch_full_write`` instead copy the stored codeword of
  another resident line of the same cluster over the line's own, which is a
  valid pointer naming that line's tag whatever the code. A pointer that
  names a free way, or a tag whose line is in another cluster, is not tested.
- The full-size top-level tests in Verilator (``dv/tests/top_full.list``)
  have not been run to their end on the RTL of the free-running front. On
  commit f7333ee their model took 38 minutes to verilate and about 50 more
  to compile, on a machine loaded to between 30 and 85, where the memory
  limit also ended the first compile. The entries then ran one at a time,
  and ``r7_rekey_crowding``, the first, had not ended after 16 minutes when
  this list was written. The other full-size Verilator entries and the
  list's three reduced-size Verilator entries of ``rnd_stress`` did not
  run on that commit. ``r7_rekey_crowding`` earlier ran 802,091 cycles in
  Verilator with no SAE on the RTL of the relocation SAE, before the other
  changes of the same round were merged. The second simulator's entries of the list ran
  as follows, each by its command in the list.

  .. list-table::
     :header-rows: 1
     :widths: 30 14 56

     * - Entry
       - Commit
       - Result
     * - ``s3_noninterference.alt``
       - f7333ee
       - Passes in 57,812 cycles. 0 of 240 outcomes and 0 of 96 resident
         lines differ with the neighbour idle and saturating, with no SAE.
     * - ``rnd_stress_s22.alt``, ``rnd_stress_s23.alt``
       - f7333ee
       - Pass in 37,218 and 38,676 cycles, with no SAE.
     * - ``rnd_stress_sae_s25.alt``
       - f7333ee
       - Passes in 91,092 cycles with 12 SAEs.
     * - ``m_drr_weights.alt``
       - 63e20cc
       - Passes in 204,643 cycles with shares 0.5000, 0.2500, 0.1250 and
         0.1250 for weights 8:4:2:2. Not repeated on f7333ee.
     * - ``r7_rekey_crowding.alt``
       - f7333ee
       - Stopped for memory after 76 minutes, without a result.
- CI leaves out the reduced-size entries of ``dv/tests/top_alt.list``
  (``ALT_SKIP``), which Verilator runs alike. On the RTL of commit f7333ee,
  27 of those 78 entries ran in the second simulator, each through
  ``dv/run_list.sh`` with the 2,400 s limit of ``make test``, and all 27
  passed: ``c_rekey_writeback``, ``c_rekey_write_around``,
  ``c_rekey_miss``, ``c_rekey_maint``, ``c_rekey_full_sets``,
  ``c_rekey_reset``, ``f_maint_in_rekey``, ``f_maint_addr_stream``, the
  nine ``x_`` entries, ``s1_sae_forced``, ``s1_inval_reclaim``,
  ``f_sae_empty_stream``, ``f_sae_key_switch``, ``f_draws_neighbour``,
  ``d_same_id_split``, ``r11_write_order``, ``d_regs``, ``m_ops`` and
  ``r3_maint_stale_tag``. They took 20 to 1,165 s each and up to 1.6 GB
  of memory. In four of them the simulator stopped on an internal fault of
  its own and restarted the run with one of its optimizations off, and each
  then passed. The other 51 entries, ``chisq_victims.alt`` among them, did
  not run in the second simulator on that RTL.
- Review findings F5, F10, F11 and 16 of the flow-control change
  (*Cutbank-SLC design review*) are covered by ``f_sae_key_switch``,
  ``f_pop_stop_latency``, ``f_queue_buffer`` and ``f_rekey_install_rate``,
  and the write bound of a stalled port by ``x_stalled_writes``. All five
  passed in Verilator on commit 051373b and in the second simulator at the
  reduced size on commits cfab2ac and 4cdab51.
- The measurement tests ``m_hit_latency``, ``m_all_hit``,
  ``r9_port_bandwidth``, ``r12_write_hit_throughput``, ``s5_enqueue_fair``,
  ``m_rekey_lookups`` and ``r8_rekey_throughput`` run at the full size in CI
  in the second simulator. ``m_drr_weights`` at the full size takes about
  seven minutes on two cores there, so it runs from
  ``dv/tests/top_full.list``, outside CI. Each also runs at the reduced size
  in Verilator in CI (the list entries ending in ``_reduced``), with its
  clusters and working set sized from the configuration. At that size the
  latency and share targets apply as they are, and the all-hit streams check
  that every lookup hits. The rate targets are reported but not applied,
  because the reorder buffer of 32 lines per port (64 at full size) limits
  what one port can keep in flight, so the four-port all-hit stream reaches
  0.727 lookups per cycle per slice at the reduced size. The reduced build
  also has two tag banks per skew instead of 16, which we expect to explain
  most of the drop during a rekey. The figures below are from the Verilator
  runs of ``make test`` in the clean-clone CI run of commit 890289d.

  .. list-table::
     :header-rows: 1
     :widths: 40 60

     * - Run
       - Figure at the reduced size
     * - ``m_hit_latency_reduced``
       - 27 cycles from AR to the first R beat (target 28, applied)
     * - ``m_all_hit_reduced``
       - 0.727 lookups per cycle per slice
     * - ``m_drr_weights_reduced``
       - Shares 0.5000, 0.2500, 0.1250 and 0.1250 for weights 8:4:2:2
         (applied)
     * - ``s5_enqueue_fair_reduced``
       - Shares of 0.2500 for each port (applied)
     * - ``r12_write_hit_throughput_reduced``
       - 0.744 lookups per cycle per slice
     * - ``m_rekey_lookups_reduced``
       - 0.477 to 0.479 lookups per cycle per slice during a rekey
     * - ``r8_rekey_throughput_reduced``
       - 0.725 to 0.726 lookups per cycle per slice before a rekey and
         0.494 to 0.495 during it

- The MSHR buffer tests flip words through ``inject_error``. A fill can be
  flipped one cycle after the buffer stores it at the earliest, and the
  allocating read may take its answer in that cycle, so ``e_mshr_ecc`` no
  longer requires that read's SLVERR. It requires it of a read sent at the
  fill, which the MSHR or the poisoned line answers.
  ``e_mshr_merge_damaged`` covers a write merged over part and over all of a
  damaged word, and ``e_mshr_dropped_damaged`` a stash whose damaged written
  word goes to memory when REASSIGN drops its install. The B of a write
  that merges over part of a damaged word is SLVERR, as the interface
  specification now states under Errors.
- The top-level tests of the crossbar's stores (``x_queue_ecc``,
  ``x_queue_routing``, ``x_wdata_ecc``, ``x_return_ecc``) hold a queued
  request by ``MSHR_MAX`` of 1 while the partition's one MSHR waits for a
  slow fill. A response waits in a return queue only while every slice
  answers port 0 at once, so ``x_return_ecc`` flips a position in the cycle
  after it is written and tries until a response is damaged (7 of 8 at the
  first try). A request refused for its queue word may be answered before
  or after the holding miss retires, which the rule leaves open.
- A victim waits in the writeback buffer's RAM only while the memory port's
  write queue is full, so ``e_wb_buffer_ecc`` fills that queue with
  write-arounds under a held AWREADY before a CLEAN sends its lines. It
  checks the counts, the log and the other words of each line, but not
  which bits of a codeword are data, which the specification leaves open.
- ``x_stalled_master`` compares two stretches of different random traffic,
  so its 3% comparison carries their noise. ``x_stalled_replay`` plays one
  script on ports 1 to 3 twice, with port 0 idle and then stalled at its
  bounds, and measured 2.1628 and 2.1512 lines per cycle (Verilator, commit
  4cdab51). It passed in the second simulator too.
- ``f_draws_neighbour`` compares the victims of a partition at capacity, which
  the line and cluster fields of its draws choose. Its skew choices are not
  seen at the ports unless an SAE occurs, so only ``f_sae_empty_stream``
  checks tie bits against the model.
- ``f_maint_addr_stream`` finds the fall of ``MAINT_BUSY`` by reading
  ``STATUS``, which lags the fall by up to 4 cycles, and allows them.

Targets not measured or not met
-------------------------------

- The composed block's timing is not measured on commit f7333ee.
  ``make synth`` built every part on it, but on the shared machine the
  kernel's out-of-memory killer ended the timing of the composed netlist,
  which needs about 7 GB, twice, so that run has no result. A
  working tree that held the four changes of e99e78f on 63e20cc, without
  d4796e4 (the APB write decode) and without the cipher split, was composed
  by ``make synth`` into 7,213,490 cells and timed with pin loads alone at
  a worst slack of +14.5 ps, from ``d1_idx_q`` of cb_mshr's K register into
  ``inst_q`` of ``cb_mshr_entry``, in 1,584 s at a 6.8 GB peak. On commit
  0eee6ed it was -176.8 ps (-512 ps on bfe6c17). The slice now offers its
  service op from a register, so the path of 0eee6ed from the walker's
  ``head_q`` through the service select into the crossbar's install take
  is gone. The worst unit paths of that composition were cb_mshr +14.5 ps,
  cb_data +80.9 ps, cb_mem +57.1 ps, the ports +531 ps and cb_tag
  +474 ps.
- In their own synthesis, with the block's port delays (a fifth of the
  period) on their ports and wires by fan-out, two parts miss on the same
  commit. The synthesis tool's own layout estimate, which buffers large
  nets, is given beside each.

  .. list-table::
     :header-rows: 1
     :widths: 14 12 12 62

     * - Part
       - Slack
       - Estimate
       - Worst path
     * - ``cb_top``
       - -132.2 ps
       - +1 ps
       - Inside cb_port, from the AR queue's read pointer through the head
         select, the burst split and the pop into the order registers
         ``same_id_q``. About 1,200 ps of it lie between the head's fields
         and the pop. The compare for both next heads took this path from
         -166 ps, and now only the pop's select follows the pop. Other paths
         of the ports miss by up to 25 ps, into ``cur_left_q`` of
         cb_port_rob from its release register, and from the AR queue's
         read pointer into the pointer and count of that queue. In the
         composed block the ports meet (see above).
     * - ``cb_tag``
       - -233.3 ps
       - +74 ps
       - ``tinv_q`` of ``cb_tag_inv`` through the write buffer's search,
         the check of the read tag and the slot append into the write
         buffer's entries, a fan-out that the estimate buffers. In the
         composed block cb_tag meets (see above), and the layouts of
         ``cb_tag_inv`` and ``cb_tag_post`` meet.

  The other parts meet: cb_data +7.9 ps, cb_evict +12.2 ps, the crossbar
  +19.9 ps, cb_mshr +50.2 ps, cb_mem +128.0 ps, cb_rekey +365.2 ps,
  ``cb_aes_round`` +39.5 ps (last round) and +101.1 ps, ``cb_aes_keyexp``
  +556.9 ps, cb_cipher's own logic +735.6 ps or more, cb_maint
  +1,095.2 ps or more, and cb_slice, which only connects units and the
  service register, +1,442.5 ps.
- Two further changes were tried on the working tree after commit e99e78f
  and not landed, because each made its part's own path worse in this
  synthesis. In cb_port the address queues became two-entry queues whose
  head is a register, and cb_port_rob stored each entry's beat count after
  the first beat at allocation. The cb_port unit tests passed and the path
  into ``cur_left_q`` met, but the cb_top part went to -172.9 ps, because
  the pop then also enables the queues' head and spare registers. Forming
  the burst split's values for the first line when a request enters the
  queue would take the split off the pop's path. In ``cb_tag_wbuf`` the
  slots were formed with and without the invalidation's push, which then
  only chose between them. The cb_tag unit tests passed, but cb_tag went to
  -363.5 ps on a path from the ``tinv_req_i`` port through the bank check
  to the write buffer's pop, which then drove both sets of slots.
- The crossbar is above the 40,000-cell limit of ``make pnr`` for a block
  laid out whole, so its layout is taken unit by unit. The cells below count
  every macro tile as one cell, and the slacks are with wires by fan-out and
  by the estimate (``make synth SYNTH_TOP=<unit>``, with
  ``SYNTH_PARAMS=Cfg=cb_pkg::CbCfgReduced`` for the reduced size), on the
  working tree of the flow-control change before its merge.

  .. list-table::
     :header-rows: 1
     :widths: 28 36 36

     * - Unit
       - Reduced configuration
       - Full size
     * - ``cb_xbar_slice`` (one of four)
       - 14,857 cells, +19.5 ps
       - 22,671 cells, +207.5 ps
     * - ``cb_xbar_ret``
       - 20,186 cells, +311.6 ps
       - 22,507 cells, +368.7 ps
     * - ``cb_xbar`` whole
       - 73,330 cells, +61.6 ps
       - 109,716 cells, +6.0 ps

- The platform's 128-entry register-file tile (``fakeregfile_128x64``) is
  not used. Its M4 power stripes end 24 nm from its pins, and seven layouts
  of cb_xbar_slice with it left 653 to 2,109 router violations.
  ``cb_ram_1r1w`` builds such RAMs from 64-entry tiles, at about 70% more
  macro area, and cb_xbar_slice at full size then has no violation (commit
  649491c). The whole-block synthesis of commit 0eee6ed includes this
  change.
- The crossbar keeps two copies of the routing part of every partition-queue
  word and of every release word. A request whose two routing copies are
  both lost stays unanswered until reset, and a write slot whose two release
  copies are both lost stays busy until reset. Each is logged as LOST and
  interrupts. ``x_queue_routing``, ``x_release_loss`` and ``x_slot_release``
  damage one copy only, so the loss of both is tested in the unit testbench
  alone.
- A write or stash whose crossbar write data is uncorrectable is no longer
  refused at K. K decides as usual, a write hit stores nothing at D3, an MSHR
  merge, write-around or stash drops its bytes at D1, and the op is answered
  SLVERR. It counts as the hit or miss that K found. The flag's path into
  the free-line candidate is gone from the unit synthesis of cb_data.
- Errors of two crossbar stores in one cycle are counted once, and only the
  first is logged, in the order routing part, request part, release word,
  write data, response.
- The crossbar's store errors are tested in the unit testbench (the store
  phase of ``cb_xbar.arb.reduced`` and ``cb_xbar.arb.alt``) and at the top
  by ``x_queue_ecc``, ``x_queue_routing``, ``x_release_loss``,
  ``x_slot_release``, ``x_wdata_ecc`` and ``x_return_ecc`` in both
  simulators. ``x_slot_release`` releases every write slot of a port at a
  slice through a damaged release or routing copy, 128 damaged words in all,
  and then finds exactly ``WdataSlots`` slots: a write of another partition
  passes 15 held writes and waits behind 16 (commit 4cdab51).
- The maintenance walk's free-bitmap word (one of 2,048 at full size) is
  selected into a register of ``cb_data_free``, and ``cb_maint`` loads it
  a cycle after its address. cb_data meets at +7.9 ps in its own
  synthesis on commit f7333ee.
- CI time. The last clean-clone ``.ci/run``, of commit 7886ade with an empty
  ``HOME``, passed (``169 passed, 0 failed``) in 2,308 s on five and then six
  cores of the shared machine, beside other runs. It holds the ten proof
  entries, of which ``ci_noninterference`` took 782 s and ``ci_pointers``
  537 s. A clean-clone run of commit 32dcb18 pinned to two cores, before those
  proof entries were merged, took 71 minutes (4,237 s) and ended with
  ``166 passed, 0 failed``. Its checks used 7,655 s of processor time
  without the proofs and mutants, which report wall time only, so two
  cores cannot end them in under about 64 minutes. An earlier run follows.
  A clean-clone ``.ci/run`` of commit 66b049a with an empty
  ``HOME``, pinned to two cores (``taskset -c 0,1``), took 60 minutes
  (3,583 s) and ended with ``158 passed, 1 failed``, against the aim of thirty.
  The failed check was ``cb_xbar.arb.reduced``. With calls kept out of
  line its testbench saw a partition queue reported full that was not, and
  with loops of over eight turns left rolled its rewind phase lost requests,
  so since commit 0e784fd it is built with Verilator's own unrolling.
  The checks used 6,448 s of processor time, so two cores cannot end
  them in under 54 minutes. Most of it goes to the second simulator's
  full-size top-level runs (about 1,700 s, of which
  ``r8_rekey_throughput.alt`` takes 750 to 950 s), the Verilator top-level
  tests (about 1,700 s) and the top-level model's build (1,172 s). No
  check was dropped or shortened to come nearer the aim. The builds were
  made smaller instead: the unit testbenches but ``tb_cb_arb`` unroll loops
  of up to eight turns (``tb_cb_data`` fell from 53 MB of C++ to under
  6 MB), and the top-level model keeps its modules apart and joins its C++
  files into about 75 units, each of which loads a precompiled header of
  over 100 MB. A pinned run of commit 0f2ac2c with the builds as before
  took 75 minutes (4,491 s). The second simulator runs in CI only where it
  adds to Verilator (the full-size runs and the runs with the proofs'
  checkers bound in), and two seeds of ``r4_fill_error_capacity`` and
  ``r3_tag_uncorrectable`` left CI while their other seeds stay. The
  top-level model is not built in parts, because the testbench's
  hierarchical references and binds rule out Verilator's hierarchical
  build. ``s3_noninterference.alt`` once took 45 minutes in the second
  simulator, so it runs from ``dv/tests/top_full.list`` outside CI. It took
  218 s on commit 63e20cc and 502 s on f7333ee, with the machine loaded to
  about 40, so it could return to CI. The same test runs in Verilator in CI.

Mutants that survive
--------------------

No row of ``dv/mutants/mutants.tsv`` survives.
``make mutants UNITS="cb_port cb_tag cb_data cb_mem cb_mshr cb_regs"``, with
no row deferred, ended with 28 passed, 0 failed and 2 waived on the RTL of
commit 63e20cc (the per-port copies of the tag init walk, with the table of
1668b5b) and again on the frozen RTL of f7333ee (the split cipher and the
timing changes of the ports, the crossbar FIFOs, the free bitmap,
maintenance and the slice control). Every row was caught by the same check
in both runs. Of the 30 rows, 26 are caught by a test, two are proved
equivalent with eqy by scripts in ``dv/mutants/equiv`` that
``make mutants`` runs on the faulty copy, and two are waived as equivalent
by inspection. A proof that fails or does not end within the proof time-out
(2,400 s) counts as a survivor. The units cb_port, cb_mem, cb_data,
cb_mshr, cb_regs and cb_tag run their mutants in CI, and the other units
have no rows. cb_tag's proof row M003 runs only in
``make mutants`` (``CI_MUTANT_DEFER``), because it took 16 to 40 minutes on
the unsplit cb_tag. On the split cb_tag it is proved in 9 to 23 s, and
M016's proof took 149 to 222 s, with the machine loaded to about 50.

Rows M002, M006, M022 and M028 left the table when their lines were gone,
and M031 to M034 were drawn in their place. Rows whose text moved into the
split units follow it, with the same faults. The runner takes the nearest
line within 20 of a row's line that holds its old text, so on commits
1668b5b and 2fc8fd4 the rows were pointed at the lines that their drawn
lines moved to. Before that, M033 had moved 49 lines and no longer ran, and M020 landed on
another copy of its text five lines above its own. Both are killed on
their own lines. M004's line lost its text when cb_tag was split, and the
row now names the line that the runner had taken since then. The ten rows
that survived the first run were closed as follows.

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
- The free-line rule and the enqueue in arrival order make a partition's
  line choices a function of its own order. ``s3_noninterference`` compares
  outcomes and residency with a neighbour idle and saturating, and
  ``slice_pair.alt`` compares two slices request by request, but the bounded
  proof ends before a hit on a line that the partition installed itself
  (see Not built). The ``cb_data`` unit test
  checks every free-line claim against the rule.
- The free-line candidate of ``cb_data`` sees the free bitmap and the cluster
  ownership of the cycle before, so a miss can retry one more cycle after a
  line is freed. ``OCCUPANCY`` reads the registered sum of the cycle before.
- The writeback buffer re-reads its picked entry in every cycle that memory
  holds the write back, which costs RAM read power under back-pressure. A
  victim that arrives with an uncorrectable word and an uncorrectable word
  found at a send can be reported in the same cycle, and then only the
  arrival is logged.
- A crossbar ECC event in the same cycle as a slice ECC event of the same
  kind is counted once, because each counter takes one event per slice and
  cycle. The slice reports at most one error per cycle to the error log, and
  its own report goes before the crossbar's, so a second error in the same
  cycle is counted but not logged.
- A relocation breaks a placement tie with a bit of its next-key ciphertext,
  not with a drawn bit, because it belongs to no partition stream. The bit is
  secret under the key but fixed for the line.
- Entering and leaving rekey mode stops issue and drains the front of the
  pipeline, cipher stages and front buffer included, which the architecture
  puts at 26 to 42 cycles each time, and up to about 136 more at the end of
  a rekey. The drains were not measured. Up to seven SAE-started rekeys are
  queued per slice, and further ones are dropped.
- A REASSIGN waits for every MSHR that was valid in its first eight cycles,
  not only those holding a line of the cluster, so a slow fill of another
  partition delays the map change.
- A maintenance op by address that waits on a line makes new misses to that
  line retry behind it, so it ends within the bound of the interface
  specification (L + 192 cycles for a line that is not resident). The bound
  comes from reasoning. ``f_maint_addr_stream`` measured 72 cycles against
  about 252 under misses from two partitions.
- The checks of the two-port RAM wrapper are held while the logic that drives
  it is in reset. Without that, some random start states fired the range
  check of the partition-queue RAMs at the first clock edge, because a reset
  synchronizer that starts low gives the logic behind it no reset edge.

- The reference model knows which data line a miss takes only when a test
  fixes the commit order in each slice. The error-injection tests other than
  ``s4_rptr_mismatch`` do not, so they flip the same bits in every line of
  the cluster.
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
- The port delays of ``pnr/block.sdc`` are taken from the clock pin of the
  first register of each block, which stands for the neighbour's register on
  the same tree. Where the tree reaches that register early or late against
  the block's other registers, every port path of the block is shifted by
  the difference, which the composed block would not see.
- Some layouts meet hold at the fast corner by a few picoseconds only
  (+2.9 ps in cb_tag_decode, +5.6 ps in cb_rekey, +7.3 ps in
  cb_cipher_pipe, +8.5 ps in cb_port). The flow repairs hold to
  a margin of 20 ps on wires estimated before detailed routing, and on
  blocks with many inputs it stops at its buffer limit. cb_mem needed a
  second hold repair with more buffers (``pnr/hold_repair.tcl``).
- The coverage check counts each line and branch of the RTL once, summed
  over every instance, so a branch taken in one slice or port counts as
  taken in all four.

- The draw pop of an allocating miss stays in the K1 cycle, so
  ``part_pop_o`` of cb_mshr still runs from ``hold_back`` into the stream
  FIFO pop of cb_cipher in the same cycle. It is the one same-cycle path
  from a hold into another unit that the flow control keeps.
- The return-queue ready is one bit per kind (read or write) for all the
  queues of a slice. The slice names the queues its responses may enter in
  the next cycle, and the crossbar counts a push only into those, but D3 is
  still held whenever a named queue may be full. In ``m_all_hit_reduced``
  the response hold stood in 23% of the cycles of one slice (second
  simulator). A ready per port, taken for the port that D3 will answer,
  would remove most of these holds. It is not built.
- During a rekey, installs taken in refill cycles are not charged to their
  partition's issue share, and a refill cycle that the walker and
  maintenance leave goes only to installs, never to queued requests.
- The random-key generation is one bit per block. That suffices because two
  key switches are at least 13 cycles apart while a block lives 11 cycles.
  An assertion of cb_cipher checks it, and no proof covers it.
- The pipeline protocol model (``make model``) has two credits and a
  one-stage cipher, forms the holds in the cycle they act, and models
  neither the response hold nor the two-read rekey case (see
  *Cutbank-SLC protocol models*).

- ``cb_xbar.arb.reduced`` (``tb_cb_arb``) passes only when Verilator
  unrolls loops as it does by default. Built with loops of over eight turns
  left rolled (``--unroll-count 8``), its rewind phase lost 782 requests and
  saw too few retries and too little traffic after reset. Built with function
  calls kept out of line as well (``-fno-inline-funcs-eager``), or with that
  option alone, a partition queue was reported full at cycle 39 with 20
  requests in it. The cause was not found: it may be an order of evaluation
  that the testbench or the crossbar's RTL depends on, or the simulator. The
  other unit testbenches and the top-level model are built with loops of up
  to eight turns unrolled, and their tests pass so. The runs that failed were
  the CI run of commit 66b049a and runs by hand of the unit build at
  ``QUICK_BUILD=1``.

Expected to fail
----------------

No test is expected to fail, and ``dv/tests/known_fail.list`` is empty.
``f_sae_empty_stream``, ``f_merge_return`` and ``x_stalled_master`` failed
first. The first two had faults of their own (the model took the key of an
SAE-started rekey from the wrong draws, and the merge test made no line
resident), and the third checked a bound that the interface specification
now gives as ``RobEntries`` + 4 reads. ``s1_sae_forced`` with seed 307 reached
no SAE from its random traffic once the flow control changed, so it now runs
a set storm beside that traffic, as ``c_sae_rekey`` does.

``s4_rptr_mismatch`` and ``s4_rptr_mismatch_full_write`` pass since a refused
hit frees its line and every write hit is acknowledged after the pointer
check (review rows V1 and V2), and ``m_drr_weights_reduced`` passes with 32
reorder-buffer lines per port (review row T12).
