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

- The noninterference proof of two slices and the pointer proof of one slice
  are bounded at depths 14 and 22 from reset, at two partitions and 64-bit
  lines, with stand-ins for the cipher and the SECDED coders. The first depth
  ends before any request of the watched partition is answered (a hit takes
  12 to 13 cycles there and a miss 13 to 26), and neither reaches an install.
  A depth-30 run had not finished step 14 after 14 minutes. Across rekeys and
  maintenance both properties are checked in simulation only
  (``slice_pair.alt``, ``slice_pair.rekey.alt``). Same-ID order (depth 12)
  and the MSHR properties (depth 20, tag misses only) are also bounded. The
  arbiter's grant count is proved at 4 and 8 partitions, and at the slice's
  16 only with 1-bit weights. ``slice_persist`` gave no answer within 1,100 s
  on the crossbar slice with one queue RAM, so eligibility persistence is
  checked in simulation only. See *Cutbank-SLC proofs*.
- ``make pnr`` lays out cb_port alone. One slice at reduced array sizes and
  the crossbar at the reduced configuration are not laid out, no equivalence
  check of a netlist has run, and no netlist has been simulated.
- CI runs six of the ten proofs. ``noninterference``, ``pointers``,
  ``mshr_lines`` and ``slice_persist`` run only in ``make formal``. The six
  of CI passed on the final RTL in ``make ci-formal JOBS=2``, which took 437 s
  on the loaded machine, 350 s of it for ``port_order``. The last
  whole ``make formal JOBS=2`` run (10 proofs, about 22 minutes) passed 9 and
  failed ``slice_persist``. It ran with the crossbar of this round merged but
  not the other units' changes of the same round (cb_data, cb_port, cb_regs,
  cb_tag, cb_rekey, cb_cipher, cb_mshr, cb_mem) nor the crossbar's enqueue
  in arrival order. On the final RTL only the two whole-slice proofs were run
  again (``make formal JOBS=2`` with those two entries): noninterference
  passed at depth 14 in 618 s and pointers at depth 22 in 1,002 s.
  ``mshr_lines`` was run again after the MSHR split and the buffer check
  bits, before the other merges, and passed at depth 20 in 578 s.

Tests not yet written or not run
--------------------------------

- A reverse pointer that an injected error turns into another valid pointer
  (the mismatch case of the second review, case 4). Bit flips of the RAM
  model give correctable or uncorrectable words only.
- The full-size top-level tests in Verilator (``dv/tests/top_full.list``)
  have not been run on the final RTL. ``r7_rekey_crowding`` among them ran
  802,091 cycles in Verilator with no SAE on the RTL of the relocation SAE,
  before the other changes of the same round were merged.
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
  because a reorder buffer of 16 lines per port covers only about 0.59
  lookups per cycle at a hit latency of 27 cycles. The reduced build also has
  two tag banks per skew instead of 16, which we expect to explain most of
  the drop during a rekey. The figures and run times below are from the
  Verilator runs of ``make test`` in CI.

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
       - 0.560 lookups per cycle per slice
       - 3 s
     * - ``m_drr_weights_reduced``
       - Shares 0.5000, 0.2500, 0.1250 and 0.1250 for weights 8:4:2:2
         (applied)
       - 285 s
     * - ``s5_enqueue_fair_reduced``
       - Shares of 0.2500 for each port (applied)
       - 13 s
     * - ``r9_port_bandwidth_reduced``
       - 0.571 lines per cycle on one port
       - 3 s
     * - ``r12_write_hit_throughput_reduced``
       - 0.742 lookups per cycle per slice
       - 4 s
     * - ``m_rekey_lookups_reduced``
       - 0.335 to 0.337 lookups per cycle per slice during a rekey
       - 2 s
     * - ``r8_rekey_throughput_reduced``
       - 0.559 to 0.561 lookups per cycle per slice before a rekey and 0.367
         to 0.368 during it
       - 3 s

- ``e_mshr_ecc`` flips stored words of the MSHR buffer RAM models directly.
  The two-port RAM model now has the ``inject_error`` task of the
  specification, but the test has not been moved to it. It covers a read
  miss answered from the fill buffer and installed, a write-around and a
  capacity victim. A write merged into an MSHR over a damaged word and a
  dropped install with written bytes are not tested at the top level.
- ``x_stalled_master`` holds ports 1 to 3 to 90% of their rate with port 0
  idle, because the specification gives no bound for a port that stops
  taking responses.

Targets not measured or not met
-------------------------------

- The 400 MHz clock is not met in every unit. ``make synth`` at full size
  (the RTL of this list) gives these worst slacks of each part's own
  synthesis, with ideal clocks and wires by fan-out. The synthesis tool's own
  layout estimate, which buffers large nets, is given beside each. A part's
  synthesis applies the block's port delays (a fifth of the period) to its
  own ports, which overstates paths that start at a neighbour's flop.
  cb_port and cb_regs are built flat inside the ``cb_top`` part. cb_cipher
  and cb_maint give the worst of their four builds. Each path moved by up to
  300 ps between runs of nearly equal RTL. Every failing row has had two
  attempts at its cause.

  .. list-table::
     :header-rows: 1
     :widths: 14 12 12 62

     * - Part
       - Slack
       - Estimate
       - Worst path
     * - ``cb_top``
       - -100 ps
       - +4 ps
       - Inside cb_port, the AR queue's read pointer into its count. The
         reorder-buffer release, at -222 ps before, is registered now.
     * - ``cb_xbar``
       - -314 ps
       - +17 ps
       - ``lreq_i`` through the slice hash and the enqueue arbiter into an
         ingress FIFO entry. The port drives ``lreq_i`` from a flop. With
         one enqueue per port it was at -0.3 ps, and before the enqueue was
         staged at -1,363 ps.
     * - ``cb_tag``
       - -196 ps
       - +73 ps
       - ``tinv_q`` into the write buffer's ``loc_q``. The path from
         ``tinv_req_i`` onto the address pins of a bank's 28 macro tiles,
         at -1,503 ps and then -1,333 ps in the two attempts, is mostly the
         unbuffered fan-out of the bank select and address, which the
         estimate buffers. Closing it in the RTL needs a register on the RAM
         address, a cycle more on every tag access.
     * - ``cb_data``
       - -131 ps
       - +52 ps
       - ``k_i`` into the free-line candidate ``cand_q`` of
         ``cb_data_free``, through the pick of the next usable cluster (one
         of 64), which the synthesis tool builds as a chain. The bank
         address pins, at -2,138 ps before, are driven from registers of each
         bank now.
     * - ``cb_evict``
       - -65 ps
       - +3 ps
       - ``alloc_req_i`` straight to ``alloc_rsp_o``, between two ports.
     * - ``cb_mshr``
       - +40 ps
       - -2 ps
       - ``rd_token_ok_i`` to ``mem_rd_o``, between two ports. It was at
         -684 ps.
     * - ``cb_mem``
       - +128 ps
       - +342 ps
       - ``part_cfg_i`` into the registered token flags.
     * - ``cb_cipher``
       - +184 ps
       - +71 ps
       - ``rand_key_load_i`` into the refill stream choice. It was at
         -202 ps.
     * - ``cb_rekey``
       - +365 ps
       - +117 ps
       - ``head_q`` to ``svc_op_o``.
     * - ``cb_maint``
       - +1,073 ps
       - +1,098 ps
       - ``cmd_i`` into ``todo_q``.

- Across unit borders the block misses the clock by more. ``make synth``
  times the composed netlist of 6,483,692 cells with pin loads alone,
  because a wire estimate from the area of the whole block (mostly macros)
  does not fit the short nets inside a unit. The worst slack is -1,685 ps.
  Every failing path starts at bit 901 of ``k1_q`` in cb_mshr and runs
  through the commit decision, ``commit_o`` and the slice into the state of
  another unit in the same cycle. The worst of the four copies of each unit
  is: cb_mshr -1,685 ps (into ``inst_q`` of ``cb_mshr_entry``), cb_cipher
  -1,245 ps (``slot_stream``), cb_rekey -978 ps (``outstanding_q``),
  cb_xbar -841 ps (``issue_op_q``), cb_data -810 ps (``usable_q``), cb_maint
  -714 ps (``inflight_q``), cb_evict -190 ps (``occ_q``), cb_tag -87 ps and
  cb_regs -62 ps (``evt_q``). cb_mem (+89 ps) and cb_port (+461 ps) meet.
  The worst path runs from ``k1_q`` through ``commit_o`` into cb_data,
  whose tag-invalidation request ``tinv_req_o`` it forms in the same cycle,
  then through cb_tag's stall of the front, the crossbar's install take
  ``inst_take_o`` and back into cb_mshr, about 4.1 ns in all. Buffering the
  ``commit_o`` net (88 to 124 loads) saves about 140 ps. The fix needs at
  least two registers on that chain, for example on the invalidation request
  and on the install take, with the hazards of the extra cycles checked by
  the pipeline model (review finding T7). It has not been attempted. The composed netlist has no reset tree, and the
  reset synchronizer's output is cut from timing in ``syn/cb_top.sdc`` for
  that reason.
- The crossbar at the reduced configuration synthesizes to 39,922 cells
  (every macro tile counted as one cell), against the 40,000-cell limit of
  ``make pnr``, with a worst slack of -308 ps with wires by fan-out and +57 ps
  by the estimate (``make synth SYNTH_TOP=cb_xbar
  SYNTH_PARAMS=Cfg=cb_pkg::CbCfgReduced``). It was 36,382 cells before the
  enqueue in arrival order and before the synthesis script built buffer trees
  in every part. The margin is 78 cells. It has not been placed and routed.
- The crossbar's write-data and response RAMs carry no ECC, so an upset in
  one of their rows reaches the line or the port with a valid code (review
  finding X4).
- An uncorrectable release word of the crossbar releases no write slot, so
  the slot stays busy until reset. Errors in the issued and the released word
  of one cycle are counted once.
- The maintenance walk's free-bitmap word select (one of 2,048 words at full
  size) was timed in a netlist of ``make synth SYNTH_TOP=cb_data`` taken
  before the last candidate changes, at +18 ps from port to port with the
  port delay on both sides. In the slice both of its ends are registers of
  ``cb_maint``.
- CI time. The two-core time of ``.ci/run`` with coverage and the short
  proofs was not measured to its end. A clean-clone run pinned to two cores
  with an empty ``HOME`` was stopped after 32 minutes, still early in
  ``make test``, while the machine ran at a load average of about 40 on its
  eight cores. Lint had taken 7 minutes, ``cb_xbar.arb.reduced`` 829 s and
  ``cb_data`` 545 s, and the coverage build of the top-level model had
  compiled 49 of its 166 files. The profile of the flow before coverage, on
  the same machine at a load average of 10 to 37, took 3 minutes for lint and
  540 s for the top-level model, and had reached the second-simulator list
  after 55 minutes, when it was stopped. The aim of thirty minutes on two
  cores is therefore not shown for this stage. The coverage build of the
  top-level model took 973 s of CPU, and ``rnd_mixed`` runs from it in 8.6 s
  of CPU against 5.5 s from the plain model. Coverage through a model of its
  own would need a second build and a second run of every top-level test.
  ``s3_noninterference.alt`` took 45 minutes in the second simulator after
  the MSHR buffers moved to RAM, during which that simulator restarted twice
  with an internal fault, so it runs
  from ``dv/tests/top_full.list`` outside CI. The same test runs in Verilator
  in CI in about 30 s.

Mutants that survive
--------------------

No row of ``dv/mutants/mutants.tsv`` survives. Of the 30 rows, 26 are caught
by a test, two are proved equivalent with eqy by scripts in
``dv/mutants/equiv`` that ``make mutants`` runs on the faulty copy, and two are
waived as equivalent by inspection. A proof that fails or does not end within
the proof time-out (2,400 s) counts as a survivor. The units whose rows all
close quickly (cb_port, cb_mem, cb_data, cb_mshr, cb_regs) run their mutants in
CI. cb_tag does not, because its proof took 16 minutes with eqy running two
jobs and about 40 with one. The seven cb_tag rows were not run again after
cb_tag changed for its timing and the relocation SAE, so their results,
M003's proof among them, belong to the earlier RTL. The ten rows that
survived the first run were closed as follows.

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
- The coverage check counts each line and branch of the RTL once, summed
  over every instance, so a branch taken in one slice or port counts as
  taken in all four.

Expected to fail
----------------

No test is expected to fail, and ``dv/tests/known_fail.list`` is empty.
``s1_inval_reclaim`` now expects the installs that the reference model's
line choice predicts, ``rnd_stress_sae`` adds CLEAN writebacks to its SAE
victims, and ``c_rekey_full_sets`` passes with the relocation SAE.
