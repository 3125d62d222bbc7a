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

- The noninterference proof of two slices and the pointer proof of one
  slice are bounded at depths 16 and 32 from reset, at two partitions and
  64-bit lines, with stand-ins for the cipher and the SECDED coders. Their
  goals are not all reached at any depth that ends, so neither is proved and
  neither is in CI. On commit 0eee6ed both harnesses elaborate, but the
  proofs were not run. Reach runs of single goals found no read miss of the
  watched partition answered in both copies up to step 15, and no quiet
  point with a line resident up to step 21. An install is reached at step
  22. Every whole-slice result before this round was on a slice whose cipher
  stand-in never filled its random streams, so no line was ever installed;
  the stand-in is fixed and those results are withdrawn. Across rekeys and
  maintenance both properties are checked in simulation only
  (``slice_pair.alt``, ``slice_pair.rekey.alt``). See *Cutbank-SLC proofs*.
- ``port_order`` (same-ID order of cb_port and cb_xbar_ret) needs depth 13,
  because its goals are first reached at step 12. On commit 0eee6ed its
  proof solved steps 0 to 10 and did not finish step 11 within the 660 s
  limit of the entry, and abc pdr gave no answer in 480 s. It is not in CI,
  where its depth-12 proof ran before. Same-ID order is checked in CI in
  simulation only (``cb_port.order.alt``, with the proof's checker bound in).
- ``slice_persist`` is proved at 4 partitions with 2 issue credits instead
  of 14. ``mshr_lines`` takes tag misses only and runs to depth 20. The grant
  count at 16 partitions is proved with 1-bit weights only; with 8-bit
  weights k-induction gave no answer within 900 s.
- ``make pnr`` lays out cb_port and the crossbar's two units at full size
  and the slice unit by unit at the reduced configuration (see the README).
  The blocks of the slice in its table, but for the units of cb_cipher, were
  laid out on commit 15177fe and have not been laid out again on the RTL of the free-running front. cb_tag,
  cb_data, cb_mshr and cb_slice now only connect units (a few cells of glue
  each), and a config for every new unit is in ``pnr/``, but those units
  have not been laid out, except ``cb_aes_round`` (both variants clean on a
  working copy of the change). The composed reduced slice of that working
  copy times at -4,638 ps from ``u_tag.u_init.busy_q`` into every tag bank's
  RAM enables, an unbuffered fan-out that a copy of the walk register in each
  ``cb_tag_port`` would remove. That copy is not built.
- cb_cipher only connects its units too. On commit fa18df7,
  ``make pnr-account`` gives cb_cipher no cells of its own, and its largest
  unit, ``cb_cipher_stream``, has 21,565 cells. Its units, the AES units
  included, met every layout figure on commit 7b461a0 (see the README).
- Only the netlist of ``make synth`` has been simulated (``make gl-sim``, the
  reset check and ``d_read_miss_hit``), with zero delays. No routed netlist
  has been simulated, and no other top-level test has run on a netlist.
- CI runs seven of the ten proofs: ``slice_persist``, ``mshr_lines``,
  ``issue_arb_grants``, ``issue_arb_slots``, ``issue_arb_grants8``,
  ``issue_arb_grants16`` and ``queue_pointers``. They passed on commit
  0eee6ed with every goal reached, and ``make ci-formal JOBS=1`` took 238 s.
  ``noninterference``, ``pointers`` and ``port_order`` run only in
  ``make formal``, where they fail.
  In the clean-clone CI run of commit 92b7692 three of the arbiter proofs
  ended with no result, because entries of one ``.sby`` file ran in parallel
  in one folder and shared sby's status database. Each entry now runs its
  own copy of the file. ``make ci-formal JOBS=8`` then passed all seven in
  126 s, but the whole ``.ci/run`` was not repeated after that change.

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

- The 400 MHz clock is not met. ``make synth`` on commit 0eee6ed (the
  free-running front, before the return-queue destinations of e4fd818)
  composed the block from its parts into 7,194,238 cells and timed it with
  pin loads alone at a worst slack of -176.8 ps, against -512 ps on commit
  bfe6c17 and -1,685 ps on 15177fe. The run took 55 minutes on a machine
  loaded to between 10 and 50, at a 6.7 GB peak. Every failing path of the
  composed block runs from the walker's ``head_q`` in cb_rekey through the
  slice's service select (``svc_op_o``, 182 loads), the crossbar's choice of
  what may issue in a refill cycle and its install take (``inst_take_o``)
  into ``inst_q`` of ``cb_mshr_entry``, at -105 to -177 ps in the four
  slices. Registering the kind of the offered service op in the slice would
  cut it. That has not been tried. Every other unit meets in the composed
  block, the worst being cb_data at +22 ps (the K1 register into the
  free-line candidate) and cb_mem at +80 ps. This is the third redesign of
  the slice's stall paths, after the two attempts of the registered stall
  and commit.
- In their own synthesis, with the block's port delays (a fifth of the
  period) on their ports and wires by fan-out, four parts miss on the same
  commit. The synthesis tool's own layout estimate, which buffers large
  nets, is given beside each.

  .. list-table::
     :header-rows: 1
     :widths: 14 12 12 62

     * - Part
       - Slack
       - Estimate
       - Worst path
     * - ``cb_tag``
       - -362 ps
       - +61 ps
       - ``tinv_q`` of ``cb_tag_inv`` into the tag write buffer's entries,
         a fan-out that the estimate buffers. In the composed block cb_tag
         meets at +432 ps.
     * - ``cb_top``
       - -166 ps
       - +10 ps
       - Inside cb_port, the AR queue's read pointer into the order
         registers ``same_id_q``. In the composed block the ports meet at
         +471 ps or more.
     * - ``cb_data``
       - -59 ps
       - +4 ps
       - ``walk_cluster_i`` to ``walk_free_o``, port to port, whose ends are
         registers of cb_maint.
     * - ``cb_xbar``
       - -5 ps
       - +61 ps
       - ``lreq_i`` into the ingress FIFO's pointers. It was -262 ps before
         the enqueue was staged.

  The other parts meet: cb_mshr +19 ps, cb_evict +12 ps, cb_mem +128 ps,
  cb_rekey +365 ps, cb_cipher's own logic +772 ps, ``cb_aes_round`` +39 ps
  (last round) and +101 ps, ``cb_aes_keyexp`` +557 ps, cb_maint +1,087 ps,
  and cb_slice, which only connects units, +1,226 ps.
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
- The maintenance walk's free-bitmap word select (one of 2,048 words at full
  size) was timed in a netlist of ``make synth SYNTH_TOP=cb_data`` taken
  before the last candidate changes, at +18 ps from port to port with the
  port delay on both sides. In the slice both of its ends are registers of
  ``cb_maint``.
- CI time. A clean-clone ``.ci/run`` of commit 890289d with an empty
  ``HOME`` took 24 minutes (1,426 s) on eight cores and ended with 159
  passed, 0 failed and no known failure. It used 128 minutes of user and 8
  of system processor time, so on two cores it cannot take less than about
  68 minutes, against the aim of thirty. The two-hour limit is kept by that
  figure, but no clean-clone run pinned to two cores was completed on the
  final RTL. One on commit e9c22c9, before the flow-control change, had
  passed 30 of 108 checks of ``make test`` with no failure after 40
  minutes, with the machine loaded to between 11 and 24. The second
  simulator now runs in CI only where it adds to Verilator (the full-size
  runs and the runs with the proofs' checkers bound in), and two seeds of
  ``r4_fill_error_capacity`` and ``r3_tag_uncorrectable`` left CI while
  their other seeds stay. The top-level model is not built in parts,
  because the testbench's hierarchical references and binds rule out
  Verilator's hierarchical build. ``s3_noninterference.alt`` once took 45
  minutes in the second simulator, so it runs from
  ``dv/tests/top_full.list`` outside CI. It took 218 s on commit 63e20cc
  and 502 s on f7333ee, with the machine loaded to about 40, so it could
  return to CI. The same test runs in Verilator in CI.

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
  proof ends before any answer (see Not built). The ``cb_data`` unit test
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
  (+4.4 ps in cb_mshr_entry, +5.9 ps in cb_rekey). The flow repairs hold to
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
