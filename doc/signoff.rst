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
alone. *Tools* gives the steps and the tool that runs each.

The parts build two at a time, each as soon as the part above it names it.
On commit ff64192 with four jobs (``SYNTH_PARALLEL=2 JOBS=4``), beside other
work on six cores, the whole run took 7 minutes, and on commit 9bed032 at a
higher load 28 minutes. cb_data is the largest part (3.8 GB), and the timing
of the composed netlist took 167 s at a peak of 6.8 GB. Earlier runs built the parts one after another and took 83
minutes, and on the shared machine the out-of-memory killer twice ended the
timing of commit f7333ee while other builds ran beside it.

Parts
~~~~~

On commit ff64192 two parts miss the clock in their own synthesis.

.. list-table::
   :header-rows: 1
   :widths: 14 12 12 62

   * - Part
     - Slack
     - Estimate
     - Worst path
   * - ``cb_top``
     - -46.2 ps
     - +23 ps
     - Inside cb_port_wtrack of port 3, from ``release_idx_q`` of its order
       lists through the head flags and the B arbiter into ``b_q``. The
       same path was at +9.4 ps on commit 2ea32a1, whose worst path (-43.8
       ps) ran from the AR queue's read pointer through the read/write
       turn-taking into the write tracker. That path now starts at a
       register of the next head's bad flag and is at +389 ps.
   * - ``cb_tag``
     - -25.8 ps
     - +8 ps
     - From the op leaving C11 through the tag-stage conflict and the front
       buffer's take into its head register.

The paths these parts missed by before this release meet now. In cb_port the
burst split of the AR queue's head went from -132.2 ps to +223.2 ps (into
``same_id_q``), and in cb_tag the write buffer's append from ``tinv_q`` went
from -233.3 ps to +23.5 ps (commit 03299e1). The synthesis moves untouched
paths of both parts by 50 to 125 ps from build to build, so one build shows
no smaller margin.

Tried and not landed:

- Registering the B arbiter's requests in cb_port_wtrack gave the cb_top
  part +29.7 ps, and the port's unit tests and eleven top-level tests
  passed, but every B took a cycle more and the same-ID order proof needs
  depth 12 instead of 11.
- In cb_front_buf, writing the storage on every op from C11 without a head
  register moved cb_tag's worst path to the T2 capture at -128.7 ps, and a
  head register holding only the fields the conflict reads gave -283.2 ps.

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
   * - cb_mshr
     - +12.4 ps
   * - crossbar
     - +19.9 ps
   * - ``cb_aes_round``
     - +39.5 ps (last round) and +101.1 ps
   * - cb_mem
     - +128.0 ps
   * - cb_rekey
     - +365.2 ps
   * - ``cb_aes_keyexp``
     - +556.9 ps
   * - cb_cipher's own logic
     - +664.4 ps or more
   * - cb_maint
     - +1,095.2 ps or more
   * - cb_slice, which only connects units and the service register
     - +1,420.7 ps

The maintenance walk's free-bitmap word (one of 2,048 at full size) is
selected into a register of ``cb_data_free``, and ``cb_maint`` loads it a
cycle after its address, to keep that select off cb_data's paths.

Composed timing
~~~~~~~~~~~~~~~

On commit ff64192 the composed block of 7,204,380 cells meets at +62.1 ps,
inside cb_mem (``rd_token_ok_q`` into itself). The worst path into each unit
instance of slice 0 is below, with the ports, the registers and the rekey and
maintenance engines of every slice.

.. list-table::
   :header-rows: 1
   :widths: 30 20

   * - Unit
     - Slack
   * - cb_mem
     - +62.1 ps
   * - cb_mshr
     - +102.4 ps
   * - cb_data
     - +146.8 ps
   * - cb_evict
     - +148.5 ps
   * - crossbar
     - +314.1 ps
   * - cipher
     - +342.0 ps
   * - ports
     - +539.2 ps or more
   * - rekey
     - +584.7 ps or more
   * - cb_tag
     - +607.1 ps
   * - registers
     - +677.6 ps
   * - cb_maint
     - +736.2 ps or more

On commit 9bed032 (before the last port and front-buffer changes) the block
met at +62.1 ps as well, and on the RTL of f7333ee at +14.5 ps
(7,209,846 cells). Commit 0eee6ed was at -176.8 ps and bfe6c17 at -512 ps.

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
cells. The slice has 502,877 cells at the reduced configuration (commit
ff64192), so we lay it out unit by unit at that configuration. cb_rekey,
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
configuration. The RTL is that of commit ff64192. A block laid out on an
earlier commit (63e20cc, 7b461a0 for the units of cb_cipher, f7333ee, 812eb2d
or 03299e1) has the same files and the same units below it on ff64192, and
the same ``cb_pkg`` but for one comment. Slacks are in ps.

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
     - 34,715
     - +549.7, +1,271.3
     - +40.2, +16.5
     - 56,724 of 56,724
     - 0
     - proved
     - ff64192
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
     - 3,273
     - +931.2, +1,189.7
     - +46.3, +5.9
     - 14,534 of 14,534
     - 0
     - proved
     - 812eb2d
   * - cb_slice_evt
     - 416
     - +1,155.9, +1,305.4
     - +63.8, +19.6
     - 1,813 of 1,813
     - 0
     - proved
     - 63e20cc
   * - cb_front_buf
     - 13,231
     - +1,212.2, +1,339.1
     - +35.6, +16.2
     - 24,353 of 24,353
     - 0
     - proved
     - ff64192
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
     - 16,557
     - +808.0, +1,142.3
     - +44.3, +17.5
     - 21,643 of 21,643
     - 0
     - proved
     - 03299e1
   * - cb_tag_probe
     - 987
     - +513.1, +992.4
     - +54.6, +19.6
     - 1,752 of 1,752
     - 0
     - proved
     - 63e20cc
   * - cb_tag_decode
     - 26,728
     - +531.9, +1,273.9
     - +49.5, +8.5
     - 52,636 of 52,636
     - 0
     - proved
     - ff64192
   * - cb_tag_victim
     - 647
     - +653.6, +1,266.4
     - +47.3, +19.4
     - 1,089 of 1,089
     - 0
     - proved
     - 03299e1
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
     - 14,352
     - +977.6, +1,221.0
     - +37.8, +16.6
     - 23,318 of 23,318
     - 0
     - proved
     - ff64192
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
     - 9,848
     - +1,017.0, +1,232.5
     - +41.2, +11.3
     - 26,359 of 26,359
     - 0
     - proved
     - 812eb2d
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
     - 23,987
     - +724.1, +1,099.2
     - +59.2, +16.4
     - 38,024 of 38,024
     - 0
     - proved
     - 812eb2d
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
(cb_cipher_stream, cb_front_buf, cb_maint, cb_mem, cb_mshr_k, cb_port,
cb_rekey, cb_xbar_ret and cb_xbar_slice) the RTL holds an unknown value, such
as a case with no matching branch, and the proof lets the netlist choose any
value there. cb_mshr_wb left that list when its entry indices were cut to the
entries built.

``make gl-sim`` synthesizes the whole block at the reduced configuration
(2,170,865 cells on commit ff64192), starts the netlist from unknown register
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
a parent that only connects its units has none. On commit ff64192 the slice
comes to 502,877 cells this way, and cb_slice, cb_tag, cb_data,
cb_mshr and cb_cipher have no cells of their own.

CI schedule
-----------

``make ci`` runs six stages on the cores that ``nproc`` reports. The test
stage starts with the build of the top-level model, because every top-level
test waits for it and it heads the longest chain. The second simulator's
runs and then the unit tests take the other core during the build, and the
Verilator runs of the top level follow. Each group runs longest first by the
processor time of ``dv/tests/check_seconds.txt``, and a check without a
figure there goes ahead of its group. Lint, elaboration, the proofs and the
mutants run one after another beside the test stage, and the coverage report
waits for the tests. At the end of its output ``make ci`` gives the wall and
processor time of every stage (``ci.times``).

Every testbench runs in Verilator in CI. The top-level testbench is built
once for the reduced configuration, and every test of
``dv/tests/top.list`` runs from that model with its own test name and seed.
The second simulator runs where it adds to Verilator: the full-size unit
runs, the unit runs with the proofs' checkers bound in (``cb_port.order.alt``,
``cb_mshr.lines.alt``, ``cb_xbar.grants.alt``, ``slice_pair.alt``,
``slice_pair.rekey.alt``) and the full-size top-level tests of
``dv/tests/top_alt.list``, which give the rate figures of the README.

In CI the Verilator tests run from coverage builds (``COVERAGE=1``), so one
top-level model serves both the tests and the coverage check. The check
sums the lines and branches of ``rtl/`` over every instance and every
Verilator run, and fails under 90% of either, on a cover point of the
top-level testbench that no run hit, or on a database or exclusion it cannot
read. The exclusions are the ``coverage_off`` regions of the RTL, each with
its reason in ``dv/coverage/exclusions.txt``.

CI runs nine proof entries (``CI_PROOFS``, one a line): ``ci_noninterference``
(noninterference to depth 11, where both copies claim a line and draw a
victim), ``port_order``, ``slice_persist``, ``mshr_lines``, the four arbiter
proofs and ``queue_pointers``. An entry joins them only if it ends within ten
minutes on one core and reaches every goal of its tasks. The mutants of every
unit with rows run in CI, M003's equivalence proof included, which takes
seconds on the split cb_tag.

We cut the processor time of CI rather than the checks that carry a target:

- ``ci_pointers`` left CI. It proves no pointer property and took 537 s on
  six cores. ``issue_arb_pairs16`` stays out as well, because its abc pdr
  task ended in 75 s on an idle core but gave no answer in 13 minutes on the
  loaded machine.
- ``r8_rekey_throughput.alt`` (750 to 950 s) and ``s5_enqueue_fair.alt``
  moved to ``dv/tests/top_full.list``. ``m_rekey_lookups.alt`` applies the
  target of 0.75 lookups per cycle during a rekey at the full size in CI, over
  a window of 5,000 cycles rather than a whole rekey, and
  ``s5_enqueue_fair_reduced`` applies the share target.
- ``cb_xbar.arb.reduced`` is built without optimization. One function of its
  unrolled model has about 110,000 lines. Pinned to two cores, the test took
  648 s of processor time built with optimization and 343 s without, with
  the same output line for line.
- The top-level model was left as it is. Its coverage build took 401 s of
  processor time and 222 s of wall time on two cores. The testbench is 2 MB
  of its 87 MB of C++, and the cache of ccache starts empty in a clean clone.

The stated targets are applied in CI: the hit latency by
``m_hit_latency.alt`` and ``m_hit_latency_reduced``, the all-hit rate by
``m_all_hit.alt``, the rate during a rekey by ``m_rekey_lookups.alt``, the
shares for 8:4:2:2 by ``m_drr_weights_reduced``, the SAE count by
``cb_tag_sae.alt`` and the victim positions by ``chisq_victims``.

CI runs
-------

We ran ``.ci/run`` in a clean clone of commit 877733f, pinned to cores 0 and 1
(``taskset -c 0,1``), with ``env -i HOME=$(mktemp -d) PATH="$PATH"
TERM=dumb``. No other variable is needed. The run took 1,952 s (33
minutes) and ended with ``178 passed, 0 failed``, with no known failure. During its
first 17 minutes the other six cores ran one proof, and then stood idle.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 40

   * - Stage
     - Wall time
     - Processor time
     - Runs
   * - lint
     - 288 s
     - 126 s
     - 5 checks, one at a time, beside the test stage
   * - elab
     - 19 s
     - 9 s
     - 1 check
   * - formal
     - 669 s
     - 487 s
     - 9 proof entries
   * - mutants
     - 115 s
     - 85 s
     - 30 mutant rows run or waived
   * - test
     - 1,934 s
     - 3,154 s
     - 134 checks, the top-level build first
   * - coverage
     - 17 s
     - 18 s
     - 1 check, after the test stage
   * - all
     - 1,952 s
     - 3,879 s
     - 178 passed

Earlier pinned two-core runs of the same kind: commit ff64192, the same
RTL before the full-size share measurement joined CI, took 1,880 s with
``177 passed, 0 failed``; commit d126d58 took 1,868 s and failed lint (a width warning in an assertion, since fixed) and the
stepwise grant count (since left out of CI); the shorter schedule on commit
719747e took 1,602 s with ``165 passed, 0 failed``; commit 32dcb18, before the
cut, took 4,237 s (71 minutes). The processor time of the same checks has
varied by about two with the load of the rest of the machine, so a heavily
loaded machine may take near an hour.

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

``make release-test`` runs every test list, CI's included, with nothing
skipped, and builds the full-size top-level model ahead as well: the
full-size top-level tests in Verilator, ``r8_rekey_throughput.alt``,
``s5_enqueue_fair.alt``, the rest of ``dv/tests/top_full.list`` and the
reduced-size entries of ``dv/tests/top_alt.list``. ``make formal`` runs the
full ``noninterference`` and ``pointers`` entries, ``ci_pointers`` and
``issue_arb_pairs16``. ``make pnr``, ``make synth``, ``make model`` and
``make gl-sim`` run outside CI as well. The proofs' runs are in *Cutbank-SLC
proofs*, and synthesis, layout and the netlist runs above.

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
