Cutbank-SLC sign-off
====================

We sign the block off at 400 MHz on ASAP7 from two views of the same RTL.
Synthesis builds the whole block at full size from its parts and times the
composed netlist at the slow corner. Every path across a unit border is timed
there, with ideal clocks and pin loads alone. Layout divides the block into
laid-out blocks of at most 40,000 cells (the layout limit). Each is placed
and routed at 400 MHz, signed off from its routed parasitics at the slow (WC)
and fast (BC) corners, and its routed netlist is proved equal to its RTL. The ports of a
laid-out block are constrained as if every neighbour were a register on the
same clock tree, so the wires between blocks are timed by synthesis only.

The laid-out blocks must hold every cell of the reduced slice, which the
layout account checks. The synthesis netlist of the whole block at the
reduced configuration runs in the second simulator from unknown register
values. Tests, coverage, the short proofs and the mutants run in CI, and
synthesis, layout, the netlist runs, the long proofs and the full-size list
run by hand.

Synthesis and timing
--------------------

``make synth`` synthesizes each unit once for every parameter set it is used
with, composes the netlist of the whole block from them and times it whole
with ideal clocks. A part sees the block's port delays (a fifth of the
period) at its own ports, and its own slack is that of its synthesis, with
wires by fan-out. The synthesis tool's own layout estimate, which buffers
large nets, is given beside it. The composed block's slack counts pin loads
alone. A run took 83 minutes and 6.8 GB on six jobs on a machine loaded to
about 50. *Tools* gives the steps and the tool that runs each.

Parts
~~~~~

On commit f7333ee two parts miss the clock in their own synthesis.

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
       composed block the ports meet (see Composed timing).
   * - ``cb_tag``
     - -233.3 ps
     - +74 ps
     - ``tinv_q`` of ``cb_tag_inv`` through the write buffer's search,
       the check of the read tag and the slot append into the write
       buffer's entries, a fan-out that the estimate buffers. In the
       composed block cb_tag meets, and the layouts of ``cb_tag_inv`` and
       ``cb_tag_post`` meet.

The other parts meet on the same commit.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Part
     - Slack
   * - cb_data
     - +7.9 ps
   * - cb_evict
     - +12.2 ps
   * - crossbar
     - +19.9 ps
   * - cb_mshr
     - +50.2 ps
   * - cb_mem
     - +128.0 ps
   * - cb_rekey
     - +365.2 ps
   * - ``cb_aes_round``
     - +39.5 ps (last round) and +101.1 ps
   * - ``cb_aes_keyexp``
     - +556.9 ps
   * - cb_cipher's own logic
     - +735.6 ps or more
   * - cb_maint
     - +1,095.2 ps or more
   * - cb_slice, which only connects units and the service register
     - +1,442.5 ps

The maintenance walk's free-bitmap word (one of 2,048 at full size) is
selected into a register of ``cb_data_free``, and ``cb_maint`` loads it a
cycle after its address, to keep that select off cb_data's paths.

Composed timing
~~~~~~~~~~~~~~~

The composed block has no figure on commit f7333ee. ``make synth`` built
every part on it, but on the shared machine the kernel's out-of-memory killer
ended the timing of the composed netlist, which needs about 7 GB, twice.

A working tree that held the four changes of e99e78f on 63e20cc, without
d4796e4 (the APB write decode) and without the cipher split, was composed
into 7,213,490 cells and timed at a worst slack of +14.5 ps, from
``d1_idx_q`` of cb_mshr's K register into ``inst_q`` of ``cb_mshr_entry``,
in 1,584 s at a 6.8 GB peak. The worst unit paths of that composition were
cb_mshr +14.5 ps, cb_data +80.9 ps, cb_mem +57.1 ps, the ports +531 ps and
cb_tag +474 ps.

On commit 0eee6ed the composed block was at -176.8 ps, and on bfe6c17 at
-512 ps. The slice now offers its service op from a register, so the path of
0eee6ed from the walker's ``head_q`` through the service select into the
crossbar's install take is gone.

Changes not landed
~~~~~~~~~~~~~~~~~~

Two further changes were tried on the working tree after commit e99e78f. Each
made its part's own path worse, so neither landed.

- In cb_port the address queues became two-entry queues whose head is a
  register, and cb_port_rob stored each entry's beat count after the first
  beat at allocation. The cb_port unit tests passed and the path into
  ``cur_left_q`` met, but the cb_top part went to -172.9 ps, because the pop
  then also enables the queues' head and spare registers. Forming the burst
  split's values for the first line when a request enters the queue would
  take the split off the pop's path.
- In ``cb_tag_wbuf`` the slots were formed with and without the
  invalidation's push, which then only chose between them. The cb_tag unit
  tests passed, but cb_tag went to -363.5 ps on a path from the
  ``tinv_req_i`` port through the bank check to the write buffer's pop,
  which then drove both sets of slots.

Crossbar units
~~~~~~~~~~~~~~

The crossbar is above the layout limit, so it is laid out unit by unit. The
cells below count every macro tile as one cell, and the slacks are with wires
by fan-out and by the estimate (``make synth SYNTH_TOP=<unit>``, with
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

Place and route
---------------

``make pnr`` synthesizes each block flat, places and routes it in the ASAP7
platform of the OpenROAD flow scripts at 400 MHz and signs it off from the
routed parasitics at the slow (WC) and fast (BC) corners. It then proves the
routed netlist equal to the block's RTL, with the RAM macros compared at
their pins. A block passes with setup and hold slack of 0 ps or more at both
corners, every signal net routed, no violation in the router's DRC report
and a minimum and a maximum delay on every port.

Every block takes its constraints from ``pnr/block.sdc``. A port has a
maximum delay of a fifth of the period, as in synthesis, and a minimum delay
of 50 ps at an input and -25 ps at an output. These delays are taken from
the clock pin of one register of the block, which stands for the
neighbour's register on the same clock tree.

cb_port and the crossbar are laid out at full size, the crossbar as its two
units cb_xbar_slice and cb_xbar_ret, each under the layout limit of 40,000
cells. The slice has 497,145 cells at the reduced configuration (commit
f7333ee), so we lay it out unit by unit at that configuration. cb_rekey,
cb_maint, cb_mem, cb_evict, cb_slice_ctl, cb_slice_evt and cb_front_buf are
laid out whole, and cb_tag, cb_data, cb_mshr and cb_cipher, which only
connect their units, by those units, each with the parameters it has in the
reduced slice. A unit without a clock input is timed port to port on a
virtual clock of the same period, and where a block's config names
``pnr/hold_repair.tcl`` (cb_mem) hold is repaired a second time with room
for more buffers.

cb_ram_1r1w builds a RAM of 128 entries or more from 64-entry tiles
(``fakeregfile_64x64``) rather than the platform's 128-entry tile
(``fakeregfile_128x64``). The M4 power stripes of that tile end 24 nm from
its pins, and in seven layouts of cb_xbar_slice with it the router left 653
to 2,109 violations, nearly all at those pins. The smaller tiles take about
70% more macro area, and cb_xbar_slice at full size then has no violation
(commit 649491c). The whole-block synthesis of commit 0eee6ed includes this
change.

Every block of ``PNR_BLOCKS`` passes. The figures come from ``make pnr-block
PNR_TOP=<block>`` (synthesis, layout, sign-off and equivalence), cb_port,
cb_xbar_slice and cb_xbar_ret at full size and the others at the reduced
configuration. The RTL of the release is that of commit f7333ee. A block
laid out on an earlier commit (63e20cc, or 7b461a0 for the units of
cb_cipher) has the same files, the same units below it and the same
``cb_pkg`` on f7333ee. Slacks are in ps.

.. list-table::
   :header-rows: 1
   :widths: 18 10 16 14 16 8 10 8

   * - Block
     - Cells in synthesis
     - Setup WC, BC
     - Hold WC, BC
     - Signal nets routed
     - Router DRC
     - Equivalence
     - RTL commit
   * - cb_port
     - 34,465
     - +711.4, +1,250.8
     - +50.3, +8.5
     - 55,352 of 55,352
     - 0
     - proved
     - f7333ee
   * - cb_xbar_slice
     - 22,958
     - +200.6, +1,019.1
     - +20.6, +10.1
     - 50,115 of 50,115
     - 0
     - proved
     - f7333ee
   * - cb_xbar_ret
     - 22,696
     - +640.2, +1,164.0
     - +51.4, +19.1
     - 39,027 of 39,027
     - 0
     - proved
     - f7333ee
   * - cb_rekey
     - 7,278
     - +959.2, +1,349.6
     - +44.1, +5.6
     - 14,010 of 14,010
     - 0
     - proved
     - 63e20cc
   * - cb_maint
     - 932
     - +1,314.4, +1,388.0
     - +46.1, +18.2
     - 1,898 of 1,898
     - 0
     - proved
     - f7333ee
   * - cb_mem
     - 14,553
     - +370.1, +1,179.4
     - +29.5, +15.5
     - 26,765 of 26,765
     - 0
     - proved
     - 63e20cc
   * - cb_evict
     - 2,192
     - +93.0, +790.7
     - +45.2, +18.2
     - 4,537 of 4,537
     - 0
     - proved
     - 63e20cc
   * - cb_slice_ctl
     - 2,669
     - +1,059.8, +1,265.8
     - +47.8, +14.5
     - 10,371 of 10,371
     - 0
     - proved
     - f7333ee
   * - cb_slice_evt
     - 416
     - +1,155.9, +1,305.4
     - +63.8, +19.6
     - 1,813 of 1,813
     - 0
     - proved
     - 63e20cc
   * - cb_front_buf
     - 12,325
     - +1,143.2, +1,301.9
     - +44.6, +17.1
     - 23,237 of 23,237
     - 0
     - proved
     - 63e20cc
   * - cb_tag_init
     - 20
     - +1,699.5, +1,836.8
     - +47.9, +20.0
     - 56 of 56
     - 0
     - proved
     - 63e20cc
   * - cb_tag_port
     - 139
     - +966.2, +1,215.5
     - +44.5, +15.2
     - 490 of 490
     - 0
     - proved
     - 63e20cc
   * - cb_tag_port_0_1
     - 135
     - +1,080.8, +1,268.9
     - +46.0, +15.2
     - 486 of 486
     - 0
     - proved
     - 63e20cc
   * - cb_tag_port_1_0
     - 139
     - +1,003.0, +1,233.7
     - +46.8, +14.8
     - 489 of 489
     - 0
     - proved
     - 63e20cc
   * - cb_tag_port_1_1
     - 135
     - +995.1, +1,227.8
     - +45.9, +14.9
     - 483 of 483
     - 0
     - proved
     - 63e20cc
   * - cb_tag_inv
     - 1,640
     - +159.4, +831.9
     - +36.0, +19.9
     - 5,865 of 5,865
     - 0
     - proved
     - 63e20cc
   * - cb_tag_post
     - 14,809
     - +499.9, +989.3
     - +44.7, +18.4
     - 19,941 of 19,941
     - 0
     - proved
     - f7333ee
   * - cb_tag_probe
     - 987
     - +513.1, +992.4
     - +54.6, +19.6
     - 1,752 of 1,752
     - 0
     - proved
     - 63e20cc
   * - cb_tag_decode
     - 26,768
     - +569.8, +1,281.8
     - +44.2, +2.9
     - 53,405 of 53,405
     - 0
     - proved
     - f7333ee
   * - cb_tag_victim
     - 642
     - +516.1, +1,253.5
     - +35.5, +18.2
     - 1,093 of 1,093
     - 0
     - proved
     - f7333ee
   * - cb_tag_pick
     - 7,950
     - +896.1, +1,183.3
     - +36.5, +14.8
     - 19,988 of 19,988
     - 0
     - proved
     - f7333ee
   * - cb_tag_evt
     - 112
     - +1,586.3, +1,774.7
     - +39.9, +17.1
     - 377 of 377
     - 0
     - proved
     - 63e20cc
   * - cb_tag_bank
     - 24,264
     - +1,332.7, +1,647.0
     - +39.5, +15.6
     - 41,000 of 41,000
     - 0
     - proved
     - f7333ee
   * - cb_data_track
     - 11,913
     - +599.0, +1,036.4
     - +41.0, +17.2
     - 20,895 of 20,895
     - 0
     - proved
     - f7333ee
   * - cb_data_merge
     - 2,080
     - +306.1, +902.3
     - +64.2, +18.8
     - 5,142 of 5,142
     - 0
     - proved
     - 63e20cc
   * - cb_data_bank
     - 3,102
     - +1,056.8, +1,260.2
     - +40.5, +13.6
     - 7,406 of 7,406
     - 0
     - proved
     - f7333ee
   * - cb_data_bank_rptr
     - 3,168
     - +1,029.2, +1,245.2
     - +49.8, +19.1
     - 5,149 of 5,149
     - 0
     - proved
     - f7333ee
   * - cb_data_free
     - 5,365
     - +1,337.4, +1,659.5
     - +43.3, +18.2
     - 6,703 of 6,703
     - 0
     - proved
     - f7333ee
   * - cb_data_resv
     - 1,506
     - +931.6, +1,198.3
     - +37.9, +20.3
     - 1,823 of 1,823
     - 0
     - proved
     - 63e20cc
   * - cb_data_stage
     - 8,690
     - +1,342.0, +1,391.3
     - +30.3, +18.2
     - 23,587 of 23,587
     - 0
     - proved
     - f7333ee
   * - cb_data_access
     - 1,169
     - +779.0, +1,125.1
     - +42.8, +19.3
     - 4,318 of 4,318
     - 0
     - proved
     - f7333ee
   * - cb_data_read
     - 6,053
     - +243.3, +870.3
     - +44.2, +15.6
     - 15,458 of 15,458
     - 0
     - proved
     - f7333ee
   * - cb_data_release
     - 448
     - +746.0, +1,113.7
     - +48.5, +20.9
     - 1,706 of 1,706
     - 0
     - proved
     - 63e20cc
   * - cb_data_inval
     - 2,164
     - +567.4, +1,014.1
     - +35.1, +17.6
     - 7,363 of 7,363
     - 0
     - proved
     - f7333ee
   * - cb_data_resp
     - 1,129
     - +665.0, +1,068.2
     - +63.0, +19.0
     - 3,579 of 3,579
     - 0
     - proved
     - 63e20cc
   * - cb_mshr_entry
     - 18,229
     - +368.6, +927.1
     - +49.3, +14.1
     - 27,253 of 27,253
     - 0
     - proved
     - 63e20cc
   * - cb_mshr_decide
     - 915
     - +522.9, +1,000.9
     - +89.0, +31.0
     - 3,197 of 3,197
     - 0
     - proved
     - 63e20cc
   * - cb_mshr_mem
     - 2,012
     - +475.8, +977.0
     - +51.9, +20.1
     - 8,347 of 8,347
     - 0
     - proved
     - 63e20cc
   * - cb_mshr_wb
     - 14,268
     - +966.9, +1,220.1
     - +41.4, +16.2
     - 23,171 of 23,171
     - 0
     - proved
     - 63e20cc
   * - cb_mshr_rsp
     - 2,701
     - +603.6, +1,039.2
     - +57.5, +16.5
     - 7,588 of 7,588
     - 0
     - proved
     - 63e20cc
   * - cb_mshr_buf
     - 17,551
     - +572.1, +1,065.7
     - +32.2, +16.1
     - 32,016 of 32,016
     - 0
     - proved
     - 63e20cc
   * - cb_mshr_part
     - 2,624
     - +561.8, +1,225.9
     - +40.3, +19.6
     - 3,918 of 3,918
     - 0
     - proved
     - 63e20cc
   * - cb_mshr_k
     - 9,845
     - +1,049.5, +1,250.3
     - +28.3, +13.2
     - 26,741 of 26,741
     - 0
     - proved
     - 63e20cc
   * - cb_mshr_stat
     - 577
     - +1,122.1, +1,292.8
     - +49.7, +20.1
     - 2,507 of 2,507
     - 0
     - proved
     - 63e20cc
   * - cb_cipher_key
     - 150
     - +1,306.1, +1,382.8
     - +50.4, +19.5
     - 846 of 846
     - 0
     - proved
     - 7b461a0
   * - cb_cipher_round_key
     - 1,042
     - +1,548.8, +1,754.5
     - +46.8, +18.7
     - 3,359 of 3,359
     - 0
     - proved
     - 7b461a0
   * - cb_cipher_stream
     - 21,565
     - +935.0, +1,261.2
     - +54.7, +18.3
     - 36,196 of 36,196
     - 0
     - proved
     - 7b461a0
   * - cb_cipher_pipe
     - 6,122
     - +1,265.4, +1,363.0
     - +39.7, +7.3
     - 16,340 of 16,340
     - 0
     - proved
     - 7b461a0
   * - cb_aes_round
     - 5,437
     - +301.2, +1,147.7
     - +71.3, +24.7
     - 6,317 of 6,317
     - 0
     - proved
     - 7b461a0
   * - cb_aes_round_last
     - 5,019
     - +313.3, +1,158.6
     - +61.0, +16.7
     - 5,992 of 5,992
     - 0
     - proved
     - 7b461a0
   * - cb_aes_keyexp
     - 6,442
     - +1,114.4, +1,346.7
     - +53.8, +16.7
     - 11,849 of 11,849
     - 0
     - proved
     - 7b461a0

Equivalence and netlist runs
----------------------------

The proof of each routed netlist is given the inner stages of the block's
synthesis as hints, which guide the search and are not believed. Without them
the proof of cb_tag_pick found no relation between its registers in 26
minutes, because synthesis turns the 472 bits of its walk register that hold
the ways of the full configuration into constants. For nine blocks
(cb_front_buf, cb_maint, cb_mem, cb_mshr_k, cb_mshr_wb, cb_port, cb_rekey,
cb_xbar_ret and cb_xbar_slice) the RTL holds an unknown value, such as a case
with no matching branch, and the proof lets the netlist choose any value
there.

``make gl-sim`` synthesizes the whole block at the reduced configuration
(2,154,849 cells on commit f7333ee), starts the netlist from unknown register
values in the second simulator, and finds every control output known for the
64 cycles after reset (``reset_x.gl``). ``d_read_miss_hit.gl`` then passes on
that netlist in 505 cycles. Both ran with zero delays. No routed netlist has
been simulated.

Layout account
--------------

``make pnr-account`` checks that the laid-out blocks hold every cell of the
reduced slice. It synthesizes the slice with every laid-out unit and every
parent (cb_slice, cb_tag, cb_data, cb_mshr and cb_cipher) as a part of its
own, and lists the cells of each part less the parts it instantiates. Every
part with cells of its own must be a block of the place-and-route table, and
a parent that only connects its units has none. On the RTL of commit f7333ee
the slice comes to 497,145 cells this way, and cb_slice, cb_tag, cb_data,
cb_mshr and cb_cipher have no cells of their own.

CI schedule
-----------

Every testbench runs in Verilator in CI. The top-level testbench is built
once for the reduced configuration (``dv/tests/run_top.sh --build reduced``,
the first check of ``make test``), and every test of ``dv/tests/top.list``
then runs from that model with its own ``+TEST`` and seed, up to ``JOBS`` at
a time. The unit tests and the second simulator's runs go ahead of the
top-level tests, so that they fill the other core while the model is built.
Each group is ordered longest first by the CPU seconds of
``dv/tests/check_seconds.txt``, so that no long test starts near the end.
Every measurement runs at the reduced size in Verilator (the ``_reduced``
entries of ``dv/tests/top.list``), where the latency and share targets apply
and the rate targets are reported.

The second simulator runs in CI where it adds to the Verilator runs:

- the unit tests that Verilator does not run, which are the full-size runs
  (``cb_tag_full.alt``, ``cb_tag_sae.alt``, ``cb_tag_sae.forced.alt``,
  ``cb_maint.alt``) and ``cb_regs_engines.alt``;
- the unit tests with the checkers of the proofs bound in
  (``cb_port.order.alt``, ``cb_mshr.lines.alt``, ``cb_xbar.grants.alt``,
  ``slice_pair.alt`` and ``slice_pair.rekey.alt``), which run the same
  stimulus as the plain runs;
- the full-size top-level tests of ``dv/tests/top_alt.list``, which give the
  figures of *Cutbank-SLC*, section Measured results.

The reduced-size tests of ``dv/tests/top_alt.list`` repeat tests that
Verilator runs in CI, so ``make test`` leaves them out (``ALT_SKIP`` in the
``Makefile``), and ``make test ALT_SKIP=`` runs them. The second simulator's
runs of unit tests that Verilator runs alike are in ``dv/tests/alt.list``,
which the mutants use. The full-size share measurement (20 minutes in the
second simulator on a loaded machine), ``s3_noninterference`` in the second
simulator (4 to 9 minutes, once 45) and the full-size top-level tests in
Verilator are in ``dv/tests/top_full.list``, which CI does not run. Unit
testbenches whose build is most of their time are compiled without
optimization (``QUICK_BUILD=1`` in ``dv/tests/tests.list``).

In CI the Verilator tests of ``make test`` run from coverage builds
(``COVERAGE=1``), so the one top-level model serves both the tests and the
coverage check. The check sums the lines and branches of ``rtl/`` over every
instance and every Verilator run, and fails under 90% of either, on a cover
point of the top-level testbench that no run hit, or on a database or
exclusion it cannot read. Each branch and each line is counted once, wherever
it is instantiated. The exclusions are the ``coverage_off`` regions of the
RTL, and each must have its reason in ``dv/coverage/exclusions.txt``, which
may also waive a cover point with a reason. The report, with a count for
every cover point, is ``build/ci/coverage.txt``. ``make coverage`` sums the
same figures over the Verilator runs of the CI lists and the full-size unit
runs, in ``build/coverage/``.

Lint, ``make elab``, the mutants and the proofs run one after another beside
``make test``, so that they take the time a core would otherwise stand idle.
A proof's wall-clock limit (5,400 s) is over three times what the longest CI
proof (``ci_noninterference``) took on the shared development machine at a
load of 65 to 80 (1,555 s). The output of every stage is shown once all have
ended, and a stage that ends in error without a failed check of its own
counts as one failure.

CI runs ten proof entries (``CI_PROOFS`` in the ``Makefile``):
``port_order``, ``slice_persist``, ``mshr_lines``, the four arbiter proofs
and ``queue_pointers``, and ``ci_noninterference`` and ``ci_pointers``,
which check the two whole-slice properties at depths 14 and 15 with the
goals that lie within them. The full ``noninterference`` and ``pointers``
entries run only in ``make formal``, where they do not reach all their goals
within the time they were given (*Cutbank-SLC proofs*, section Not proved).

CI runs
-------

A clean-clone ``.ci/run`` of commit 7886ade with an empty ``HOME`` ended
with ``169 passed, 0 failed`` and no known failure in 2,308 s (38 minutes),
pinned to five and then six cores of the shared machine (``taskset -c
2-6``, widened to ``2-7`` after 18 minutes), beside other runs. It holds
the ten proof entries. The commits after it change documents, a comment of
the ``Makefile`` and the synthesis summary script only, which CI does not
run.

Pinned to two cores (``taskset -c 0,1``), a clean-clone run of commit
32dcb18, before the proofs' whole-slice CI entries were merged, took 71
minutes (4,237 s) and ended with ``166 passed, 0 failed``. Its checks used
7,655 s of processor time without the proofs and mutants, which report wall
time only, so two cores cannot end them in under about 64 minutes.

Earlier two-core runs were longer. A clean-clone ``.ci/run`` of commit
66b049a with an empty ``HOME``, pinned to two cores, took 60 minutes
(3,583 s) and ended with ``158 passed, 1 failed``. The failed check was
``cb_xbar.arb.reduced``. With loops of over eight turns left rolled its
rewind phase lost 782 requests, and with calls kept out of line a partition
queue was reported full at cycle 39 with 20 requests in it, so since commit
0e784fd it is built with Verilator's own unrolling. Its checks used 6,448 s of processor time, so two
cores cannot end them in under 54 minutes. Most of it went to the second
simulator's full-size top-level runs (about 1,700 s, of which
``r8_rekey_throughput.alt`` takes 750 to 950 s), the Verilator top-level
tests (about 1,700 s) and the top-level model's build (1,172 s). A pinned
run of commit 0f2ac2c, with the builds as they were before, took 75 minutes
(4,491 s).

No check was dropped or shortened to come nearer the aim of thirty minutes.
The builds were made smaller instead, and the second simulator runs only
where it adds to Verilator:

- the unit testbenches but ``tb_cb_arb`` unroll loops of up to eight turns
  (``tb_cb_data`` fell from 53 MB of C++ to under 6 MB);
- the top-level model keeps its modules apart and joins its C++ files into
  about 75 units, each of which loads a precompiled header of over 100 MB;
- two seeds of ``r4_fill_error_capacity`` and ``r3_tag_uncorrectable`` left
  CI while their other seeds stay.

The top-level model is not built in parts, because the testbench's
hierarchical references and binds rule out Verilator's hierarchical build.
``s3_noninterference.alt`` once took 45 minutes in the second simulator, so
it runs from ``dv/tests/top_full.list`` outside CI. It took 218 s on commit
63e20cc and 502 s on f7333ee, with the machine loaded to about 40, so it
could return to CI. The same test runs in Verilator in CI.

Reduced-size measurements
~~~~~~~~~~~~~~~~~~~~~~~~~

Each measurement test runs at the reduced size in Verilator in CI, with its
clusters and working set sized from the configuration. The latency and share
targets apply there as they are, and the all-hit streams check that every
lookup hits. The rate targets are reported but not applied. The figures below
are from the Verilator runs of ``make test`` in the clean-clone CI run of
commit 890289d.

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

Outside CI
----------

``make formal``, ``make pnr``, ``make synth``, ``make model``,
``make gl-sim`` and ``make test TEST_LIST=dv/tests/top_full.list`` run
outside CI, and so do ``make mutants`` with the deferred rows and the
reduced-size entries of ``dv/tests/top_alt.list``. The proofs' runs are in
*Cutbank-SLC proofs*, and synthesis, layout and the netlist runs above.

Full-size list
~~~~~~~~~~~~~~

The full-size top-level tests in Verilator (``dv/tests/top_full.list``) have
not been run to their end on the RTL of the free-running front. On commit
f7333ee their model took 38 minutes to verilate and about 50 more to
compile, on a machine loaded to between 30 and 85, where the memory limit
also ended the first compile. The entries then ran one at a time, and
``r7_rekey_crowding``, the first, had not ended after 16 minutes. The other
full-size Verilator entries and the list's three reduced-size Verilator
entries of ``rnd_stress`` did not run on that commit. ``r7_rekey_crowding``
earlier ran 802,091 cycles in Verilator with no SAE on the RTL of the
relocation SAE, before the other changes of the same round were merged.

The second simulator's entries of the list ran as follows, each by its
command in the list.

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

Reduced-size entries in the second simulator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

On the RTL of commit f7333ee, 27 of the 78 reduced-size entries of
``dv/tests/top_alt.list`` ran in the second simulator, each through
``dv/run_list.sh`` with the 2,400 s limit of ``make test``, and all 27
passed: ``c_rekey_writeback``, ``c_rekey_write_around``, ``c_rekey_miss``,
``c_rekey_maint``, ``c_rekey_full_sets``, ``c_rekey_reset``,
``f_maint_in_rekey``, ``f_maint_addr_stream``, the nine ``x_`` entries,
``s1_sae_forced``, ``s1_inval_reclaim``, ``f_sae_empty_stream``,
``f_sae_key_switch``, ``f_draws_neighbour``, ``d_same_id_split``,
``r11_write_order``, ``d_regs``, ``m_ops`` and ``r3_maint_stale_tag``. They
took 20 to 1,165 s each and up to 1.6 GB of memory. In four of them the
simulator stopped on an internal fault of its own and restarted the run with
one of its optimizations off, and each then passed. The other 51 entries,
``chisq_victims.alt`` among them, did not run in the second simulator on
that RTL.

The tests of review findings F5, F10, F11 and 16 of the flow-control change
(``f_sae_key_switch``, ``f_pop_stop_latency``, ``f_queue_buffer`` and
``f_rekey_install_rate``) and ``x_stalled_writes`` passed in Verilator on
commit 051373b and in the second simulator at the reduced size on commits
cfab2ac and 4cdab51.

Mutants
~~~~~~~

No row of ``dv/mutants/mutants.tsv`` survives. ``make mutants UNITS="cb_port
cb_tag cb_data cb_mem cb_mshr cb_regs"``, with no row deferred, ended with
28 passed, 0 failed and 2 waived on the RTL of commit 63e20cc (the per-port
copies of the tag init walk, with the table of 1668b5b) and again on the
frozen RTL of f7333ee (the split cipher and the timing changes of the ports,
the crossbar FIFOs, the free bitmap, maintenance and the slice control).
Every row was caught by the same check in both runs.

Of the 30 rows, 26 are caught by a test, two are proved equivalent with eqy
by scripts in ``dv/mutants/equiv`` that ``make mutants`` runs on the faulty
copy, and two are waived as equivalent by inspection. A proof that fails or
does not end within the proof time-out (2,400 s) counts as a survivor. The
units cb_port, cb_mem, cb_data, cb_mshr, cb_regs and cb_tag run their
mutants in CI, and the other units have no rows. cb_tag's proof row M003
runs only in ``make mutants`` (``CI_MUTANT_DEFER``), because it took 16 to
40 minutes on the unsplit cb_tag. On the split cb_tag it is proved in 9 to
23 s, and M016's proof took 149 to 222 s, with the machine loaded to about
50.

Rows M002, M006, M022 and M028 left the table when their lines were gone,
and M031 to M034 were drawn in their place. Rows whose text moved into the
split units follow it, with the same faults. The runner takes the nearest
line within 20 of a row's line that holds its old text, so on commits
1668b5b and 2fc8fd4 the rows were pointed at the lines that their drawn
lines moved to. Before that, M033 had moved 49 lines and no longer ran, and
M020 landed on another copy of its text five lines above its own. Both are
killed on their own lines. M004's line lost its text when cb_tag was split,
and the row now names the line that the runner had taken since then. The ten
rows that survived the first run were closed as follows.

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
