# Cutbank-SLC

Cutbank-SLC is a 16 MiB memory-side system-level cache for a many-core processor whose tenants share the
cache but must not see each other through it. It sits between four 512-bit AXI4 upstream ports and four
512-bit AXI4 memory ports, in four slices of 4 MiB. Each request carries one of 16 partition IDs. A partition
owns whole clusters of data lines, its lines are evicted at random from its own clusters, and its queues,
MSHR quota, random stream and memory bandwidth are its own.

```
 AXI up0..3 --> cb_port x4 --> cb_xbar: route by slice hash, per-partition queues, DRR issue
                  ^ reorder buffer             |
                  |                            v                     one cb_slice per slice
                  |   +-----------------------------------------------------------------+
                  |   | cb_cipher --> cb_tag --> cb_mshr (K) --> cb_data (D1..D3)         |
                  +---| AES-128 x2    2 skews    MSHRs, writeback   data banks, reverse    |
   responses via      | index, RNG    reserve    buffer, responses  pointers, free bitmaps |
   cb_xbar return     |               ways       cb_evict           cb_mem ---------------|--> AXI mem0..3
                      | cb_rekey: rekey walker        cb_maint: CLEAN, INVAL, REASSIGN     |
                      +-----------------------------------------------------------------+
 APB --> cb_regs: partition configuration, keys, counters, interrupts --> irq
```

## Features

- Tags in two skews indexed by disjoint fields of one AES-128 encryption of the line address, with reserve
  ways and load-aware placement; a set-associative eviction (SAE) is counted, interrupts and starts a rekey.
- Rekey under traffic: a walker moves every tag to the next key's sets while lookups probe both epochs, and
  data never moves.
- Data placed anywhere in the partition's own clusters through forward and reverse pointers; a partition at
  capacity evicts a uniformly random line of its own.
- All randomness from AES in counter mode, one stream per partition plus a system stream, refilled in a fixed
  rotation that does not depend on demand.
- Per-partition queues with deficit round-robin issue, MSHR minimum and maximum, and memory token buckets.
- SECDED on tags, reverse pointers and data; uncorrectable data returns SLVERR and a partial write into such a
  word writes the poison pattern.
- Maintenance (CLEAN, INVAL, CLEAN_INVAL) of one address, one partition or the whole cache, and REASSIGN of a
  cluster to another partition, all under traffic in the slots reserved for service work.

The specification is [doc/interface.rst](doc/interface.rst), the microarchitecture
[doc/architecture.rst](doc/architecture.rst), the review findings [doc/design_review.rst](doc/design_review.rst)
and the protocol models [doc/models.rst](doc/models.rst). The C register header is
[sw/cb_slc_regs.h](sw/cb_slc_regs.h).

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog, one module per file; `cb_top.f` lists the whole block |
| `rtl/common/` | RAM wrappers, SECDED, FIFO, arbiter, reset synchronizer |
| `dv/` | unit testbenches, the top-level testbench, the C reference model, mutants |
| `model/` | Murphi protocol models (`make model`) |
| `doc/` | specification and design notes |
| `sw/` | register header |
| `syn/` | timing constraints of the block |
| `pnr/` | layout settings of each block laid out and the constraints of every layout |
| `tools/` | every command of the synthesis, simulation and equivalence tools, with their versions |

## Building and testing

The test command is `make ci`, which `.ci/run` calls after installing what it needs. It runs `make lint`,
`make test`, the coverage check, `make elab`, the short proofs and the mutants of the units whose own tests
pass, and ends with a line `N passed, N failed`. Single steps: `make lint`, `make test`, `make elab`,
`make model`, `make formal`, `make coverage`, `make mutants UNITS="..."`, and `make sim TB=... FLIST=...`
for one testbench. `make synth` synthesizes the block (83 minutes and 6.8 GB on six jobs on a machine loaded to about 50), and
`make pnr` synthesizes, lays out and checks the blocks of the place-and-route table below
(`make pnr PNR_BLOCKS=cb_port` for one). `make gl-sim` runs two tests on the netlist of the block at the
reduced configuration. Which tool runs each step is
in [tools/README.rst](tools/README.rst).

Every testbench runs in Verilator in CI. The top-level testbench is built once for the reduced configuration
(`dv/tests/run_top.sh --build reduced`, the first check of `make test`), and every test of
`dv/tests/top.list` then runs from that model with its own `+TEST` and seed, up to `JOBS` at a time. The
unit tests and the second simulator's runs go ahead of the top-level tests, so that they fill the other core
while the model is built. Each group is ordered longest first, so that no long test starts near the end. Every
measurement runs at the reduced size in Verilator (the `_reduced` entries of `dv/tests/top.list`), where the
latency and share targets apply and the rate targets are reported (see the known issues).

The second simulator runs in CI where it adds to the Verilator runs:

- the unit tests that Verilator does not run, which are the full-size runs (`cb_tag_full.alt`,
  `cb_tag_sae.alt`, `cb_tag_sae.forced.alt`, `cb_maint.alt`) and `cb_regs_engines.alt`,
- the unit tests with the checkers of the proofs bound in (`cb_port.order.alt`, `cb_mshr.lines.alt`,
  `cb_xbar.grants.alt`, `slice_pair.alt` and `slice_pair.rekey.alt`), which run the same stimulus as the
  plain runs,
- the full-size top-level tests of `dv/tests/top_alt.list`, which give the measured results below.

The reduced-size tests of `dv/tests/top_alt.list` repeat tests that Verilator runs in CI, so `make test`
leaves them out (`ALT_SKIP` in the `Makefile`), and `make test ALT_SKIP=` runs them. The second simulator's
runs of unit tests that Verilator runs alike are in `dv/tests/alt.list`, which the mutants use. The full-size
share measurement (20 minutes in the second simulator on a loaded machine), `s3_noninterference` in the
second simulator (4 to 9 minutes, once 45) and the full-size top-level tests in Verilator are in
`dv/tests/top_full.list`, which CI does not run (`make test TEST_LIST=dv/tests/top_full.list`). Unit
testbenches whose build is most of their time are compiled without optimization (`QUICK_BUILD=1` in
`dv/tests/tests.list`).

In CI the Verilator tests of `make test` run from coverage builds (`COVERAGE=1`), so the one top-level model
serves both the tests and the coverage check. The check sums the lines and branches of `rtl/` over every
instance and every Verilator run, and fails under 90% of either, on a cover point of the top-level
testbench that no run hit, or on a database or exclusion it cannot read. Each branch and each line is
counted once, wherever it is instantiated. The exclusions are the `coverage_off` regions of the RTL, and
each must have its reason in `dv/coverage/exclusions.txt`, which may also waive a cover point with a
reason. The report, with a count for every cover point, is `build/ci/coverage.txt`. `make coverage` sums the
same figures over the Verilator runs of the CI lists and the full-size unit runs, in `build/coverage/`.

Lint, `make elab`, the mutants and the proofs run one after another beside `make test`, so that they
take the time a core would otherwise stand idle. `make test` builds the top-level model first, runs the
unit tests and the second simulator's runs beside the build, and then the Verilator runs of the top level.
Each group runs longest first by the CPU seconds of `dv/tests/check_seconds.txt`. A proof's wall-clock
limit (5,400 s) is over three times what the longest CI proof (`ci_noninterference`) took on the shared
development machine at a load of 65 to 80 (1,555 s). The output of every stage is shown once all have ended, and a stage that ends in error
without a failed check of its own counts as one failure.

CI runs ten proof entries (`CI_PROOFS` in the `Makefile`): `port_order`, `slice_persist`, `mshr_lines`,
the four arbiter proofs and `queue_pointers`, and `ci_noninterference` and `ci_pointers`, which check the two
whole-slice properties at depths 14 and 15 with the goals that lie within them. The full `noninterference`
and `pointers` entries run only in `make formal`, where they do not reach all their goals within the time
they were given (see [doc/proofs.rst](doc/proofs.rst) and the known issues).

A clean-clone `.ci/run` of commit 7886ade with an empty `HOME` ended with `169 passed, 0 failed` and no
known failure in 2,308 s (38 minutes), pinned to five and then six cores of the shared machine
(`taskset -c 2-6`, widened to `2-7` after 18 minutes), beside other runs. The commits after it change
documents, a comment of the `Makefile` and the synthesis summary script only, which CI does not run. Pinned
to two cores (`taskset -c 0,1`), a clean-clone run of commit 32dcb18, before the proofs' whole-slice CI
entries were merged, took 71 minutes (4,237 s) and ended with `166 passed, 0 failed`, over the aim of thirty
minutes (see the known issues).

## Measured results

Measured by the tests of `make test` at the full-size configuration, in the second simulator, in the CI run of
commit 890289d unless a row names another commit, and by `make synth` at the slow ASAP7 corner. `make synth` synthesizes each unit once for every parameter set it
is used with, composes the netlist of the whole block from them and times it whole with ideal clocks
([tools/README.rst](tools/README.rst) gives the steps). A unit's own slack is that of its synthesis, with wires
by fan-out, and the block's slack counts pin loads alone.

| Target | Figure | Test |
|---|---|---|
| Hit latency, AR acceptance to first R beat (28 cycles) | 27 cycles, on commit 7886ade | `m_hit_latency` |
| All-hit four-port stream (0.9 lookups per cycle per slice) | 1.000, on commit 7886ade | `m_all_hit` |
| The same stream during a rekey (0.75) | 0.803 in every slice, on commit 7886ade | `m_rekey_lookups` |
| All-write-hit stream in one 8-cluster partition (0.9) | 1.000, on commit 7886ade | `r12_write_hit_throughput` |
| Shares of four saturating partitions weighted 8:4:2:2 (within 3%) | 0.5000, 0.2500, 0.1250, 0.1250, on commit 63e20cc | `m_drr_weights.alt` of `dv/tests/top_full.list`, and `m_drr_weights_reduced` in `make test` |
| Chi-square of victim positions in one partition (not rejected at 1%) | p = 0.47 in slice 0 and 0.65 in slice 1 | `chisq_victims` |
| 400 MHz clock, worst slack of each part in its own synthesis (0 ps or more) | cb_top with ports and registers -132.2 ps, cb_tag -233.3 ps; cb_data +7.9 ps, cb_evict +12.2 ps, crossbar +19.9 ps, cb_mshr +50.2 ps, cb_mem +128.0 ps, cb_rekey +365.2 ps, cb_aes_round +39.5 ps, cb_cipher +735.6 ps, cb_maint +1,095.2 ps, on commit f7333ee (see the known issues) | `make synth` |
| 400 MHz clock, worst slack of the whole block (0 ps or more) | not measured on commit f7333ee, whose composed timing ran out of memory; +14.5 ps over 7,213,490 cells on a working tree of e99e78f's four changes without d4796e4 and the cipher split, and -176.8 ps on commit 0eee6ed (see the known issues) | `make synth` |
| Crossbar units at full size under the layout limit (40,000 cells each) | `cb_xbar_slice` 22,958 cells, `cb_xbar_ret` 22,696 cells, on commit f7333ee | `make pnr-block PNR_TOP=cb_xbar_slice`, and the same for `cb_xbar_ret` |
| Blocks laid out at 400 MHz, slow and fast corner (setup and hold 0 ps or more, every net routed, no DRC violation, routed netlist proved equal to the RTL) | all 51 blocks of the place-and-route table pass on the RTL of commit f7333ee; the least margins are +93.0 ps of setup (cb_evict, WC) and +2.9 ps of hold (cb_tag_decode, BC) | `make pnr` |
| Slice at the reduced configuration under the layout limit (40,000 cells) | 497,145 cells on commit f7333ee, so laid out unit by unit, every cell in a laid-out unit | `make pnr-account` |
| Synthesis netlist of the whole block at the reduced configuration (2,154,849 cells) started from unknown register values, every control output known after reset | known for 64 cycles after reset, on commit f7333ee | `reset_x.gl` of `make gl-sim` |
| The same netlist passes a top-level test | `d_read_miss_hit` passes in 505 cycles, on commit f7333ee | `d_read_miss_hit.gl` of `make gl-sim` |
| SAEs over 500,000 random-address installs into a full slice, cipher and tags (zero) | 0 | `cb_tag_sae.alt` |
| Lines of `rtl/` hit by the Verilator runs of `make test` (90%) | 99.37% (3,771 of 3,795), on commit 7886ade | `make ci-coverage` after `make test COVERAGE=1` |
| Branches of `rtl/` hit by the same runs (90%) | 98.97% (1,251 of 1,264), on commit 7886ade | `make ci-coverage` after `make test COVERAGE=1` |
| Cover points of the top-level testbench hit (every one) | 16 of 16, on commit 7886ade | `make ci-coverage` after `make test COVERAGE=1` |

The clock is missed in the own synthesis of two parts (cb_top's port paths and cb_tag's write buffer), and
the composed block was not timed on the final RTL; see the known issues. Every laid-out block meets it.

The layout takes the ports and the crossbar at full size and the slice at the reduced configuration
(`CbCfgReduced`). The SAE figure comes from cb_cipher and cb_tag in a testbench that stands in for the data store.

## Place and route

`make pnr` synthesizes each block flat, places and routes it in the ASAP7 platform of the OpenROAD flow
scripts at 400 MHz and signs it off from the routed parasitics at the slow (WC) and fast (BC) corners. It then
proves the routed netlist equal to the block's RTL, with the RAM macros compared at their pins. A block passes
with setup and hold slack of 0 ps or more at both corners, every signal net routed, no violation in the
router's DRC report and a minimum and a maximum delay on every port.

Every block takes its constraints from `pnr/block.sdc`. A port has a maximum delay of a fifth of the period,
as in synthesis, and a minimum delay of 50 ps at an input and -25 ps at an output. These delays are taken from
the clock pin of one register of the block, which stands for the neighbour's register on the same clock tree.

cb_port and the crossbar are laid out at full size, the crossbar as its two units cb_xbar_slice and
cb_xbar_ret, each under the layout limit of 40,000 cells. The slice has 497,145 cells at the reduced
configuration (commit f7333ee), so we lay it out unit by unit at that configuration. cb_rekey, cb_maint,
cb_mem, cb_evict, cb_slice_ctl, cb_slice_evt and cb_front_buf are laid out whole, and cb_tag, cb_data, cb_mshr
and cb_cipher, which only connect their units, by those units, each with the parameters it has in the reduced
slice. A unit without a clock input is timed port to port on a virtual clock of the same period, and where a
block's config names `pnr/hold_repair.tcl` hold is repaired a second time with room for more buffers.

cb_ram_1r1w builds a RAM of 128 entries or more from 64-entry tiles (`fakeregfile_64x64`) rather than the
platform's 128-entry tile. The M4 power stripes of that tile end 24 nm from its pins, and in seven layouts of
cb_xbar_slice with it the router left 653 to 2,109 violations, nearly all at those pins.

Every block of `PNR_BLOCKS` passes. The figures come from `make pnr-block PNR_TOP=<block>` (synthesis,
layout, sign-off and equivalence), cb_port, cb_xbar_slice and cb_xbar_ret at full size and the others at the
reduced configuration. The RTL of the release is that of commit f7333ee. A block laid out on an earlier
commit (63e20cc, or 7b461a0 for the units of cb_cipher) has the same files, the same units below it and the
same `cb_pkg` on f7333ee. Slacks are in ps.

| Block | Cells in synthesis | Setup WC, BC | Hold WC, BC | Signal nets routed | Router DRC | Equivalence | RTL commit |
|---|---|---|---|---|---|---|---|
| cb_port | 34,465 | +711.4, +1,250.8 | +50.3, +8.5 | 55,352 of 55,352 | 0 | proved | f7333ee |
| cb_xbar_slice | 22,958 | +200.6, +1,019.1 | +20.6, +10.1 | 50,115 of 50,115 | 0 | proved | f7333ee |
| cb_xbar_ret | 22,696 | +640.2, +1,164.0 | +51.4, +19.1 | 39,027 of 39,027 | 0 | proved | f7333ee |
| cb_rekey | 7,278 | +959.2, +1,349.6 | +44.1, +5.6 | 14,010 of 14,010 | 0 | proved | 63e20cc |
| cb_maint | 932 | +1,314.4, +1,388.0 | +46.1, +18.2 | 1,898 of 1,898 | 0 | proved | f7333ee |
| cb_mem | 14,553 | +370.1, +1,179.4 | +29.5, +15.5 | 26,765 of 26,765 | 0 | proved | 63e20cc |
| cb_evict | 2,192 | +93.0, +790.7 | +45.2, +18.2 | 4,537 of 4,537 | 0 | proved | 63e20cc |
| cb_slice_ctl | 2,669 | +1,059.8, +1,265.8 | +47.8, +14.5 | 10,371 of 10,371 | 0 | proved | f7333ee |
| cb_slice_evt | 416 | +1,155.9, +1,305.4 | +63.8, +19.6 | 1,813 of 1,813 | 0 | proved | 63e20cc |
| cb_front_buf | 12,325 | +1,143.2, +1,301.9 | +44.6, +17.1 | 23,237 of 23,237 | 0 | proved | 63e20cc |
| cb_tag_init | 20 | +1,699.5, +1,836.8 | +47.9, +20.0 | 56 of 56 | 0 | proved | 63e20cc |
| cb_tag_port | 139 | +966.2, +1,215.5 | +44.5, +15.2 | 490 of 490 | 0 | proved | 63e20cc |
| cb_tag_port_0_1 | 135 | +1,080.8, +1,268.9 | +46.0, +15.2 | 486 of 486 | 0 | proved | 63e20cc |
| cb_tag_port_1_0 | 139 | +1,003.0, +1,233.7 | +46.8, +14.8 | 489 of 489 | 0 | proved | 63e20cc |
| cb_tag_port_1_1 | 135 | +995.1, +1,227.8 | +45.9, +14.9 | 483 of 483 | 0 | proved | 63e20cc |
| cb_tag_inv | 1,640 | +159.4, +831.9 | +36.0, +19.9 | 5,865 of 5,865 | 0 | proved | 63e20cc |
| cb_tag_post | 14,809 | +499.9, +989.3 | +44.7, +18.4 | 19,941 of 19,941 | 0 | proved | f7333ee |
| cb_tag_probe | 987 | +513.1, +992.4 | +54.6, +19.6 | 1,752 of 1,752 | 0 | proved | 63e20cc |
| cb_tag_decode | 26,768 | +569.8, +1,281.8 | +44.2, +2.9 | 53,405 of 53,405 | 0 | proved | f7333ee |
| cb_tag_victim | 642 | +516.1, +1,253.5 | +35.5, +18.2 | 1,093 of 1,093 | 0 | proved | f7333ee |
| cb_tag_pick | 7,950 | +896.1, +1,183.3 | +36.5, +14.8 | 19,988 of 19,988 | 0 | proved | f7333ee |
| cb_tag_evt | 112 | +1,586.3, +1,774.7 | +39.9, +17.1 | 377 of 377 | 0 | proved | 63e20cc |
| cb_tag_bank | 24,264 | +1,332.7, +1,647.0 | +39.5, +15.6 | 41,000 of 41,000 | 0 | proved | f7333ee |
| cb_data_track | 11,913 | +599.0, +1,036.4 | +41.0, +17.2 | 20,895 of 20,895 | 0 | proved | f7333ee |
| cb_data_merge | 2,080 | +306.1, +902.3 | +64.2, +18.8 | 5,142 of 5,142 | 0 | proved | 63e20cc |
| cb_data_bank | 3,102 | +1,056.8, +1,260.2 | +40.5, +13.6 | 7,406 of 7,406 | 0 | proved | f7333ee |
| cb_data_bank_rptr | 3,168 | +1,029.2, +1,245.2 | +49.8, +19.1 | 5,149 of 5,149 | 0 | proved | f7333ee |
| cb_data_free | 5,365 | +1,337.4, +1,659.5 | +43.3, +18.2 | 6,703 of 6,703 | 0 | proved | f7333ee |
| cb_data_resv | 1,506 | +931.6, +1,198.3 | +37.9, +20.3 | 1,823 of 1,823 | 0 | proved | 63e20cc |
| cb_data_stage | 8,690 | +1,342.0, +1,391.3 | +30.3, +18.2 | 23,587 of 23,587 | 0 | proved | f7333ee |
| cb_data_access | 1,169 | +779.0, +1,125.1 | +42.8, +19.3 | 4,318 of 4,318 | 0 | proved | f7333ee |
| cb_data_read | 6,053 | +243.3, +870.3 | +44.2, +15.6 | 15,458 of 15,458 | 0 | proved | f7333ee |
| cb_data_release | 448 | +746.0, +1,113.7 | +48.5, +20.9 | 1,706 of 1,706 | 0 | proved | 63e20cc |
| cb_data_inval | 2,164 | +567.4, +1,014.1 | +35.1, +17.6 | 7,363 of 7,363 | 0 | proved | f7333ee |
| cb_data_resp | 1,129 | +665.0, +1,068.2 | +63.0, +19.0 | 3,579 of 3,579 | 0 | proved | 63e20cc |
| cb_mshr_entry | 18,229 | +368.6, +927.1 | +49.3, +14.1 | 27,253 of 27,253 | 0 | proved | 63e20cc |
| cb_mshr_decide | 915 | +522.9, +1,000.9 | +89.0, +31.0 | 3,197 of 3,197 | 0 | proved | 63e20cc |
| cb_mshr_mem | 2,012 | +475.8, +977.0 | +51.9, +20.1 | 8,347 of 8,347 | 0 | proved | 63e20cc |
| cb_mshr_wb | 14,268 | +966.9, +1,220.1 | +41.4, +16.2 | 23,171 of 23,171 | 0 | proved | 63e20cc |
| cb_mshr_rsp | 2,701 | +603.6, +1,039.2 | +57.5, +16.5 | 7,588 of 7,588 | 0 | proved | 63e20cc |
| cb_mshr_buf | 17,551 | +572.1, +1,065.7 | +32.2, +16.1 | 32,016 of 32,016 | 0 | proved | 63e20cc |
| cb_mshr_part | 2,624 | +561.8, +1,225.9 | +40.3, +19.6 | 3,918 of 3,918 | 0 | proved | 63e20cc |
| cb_mshr_k | 9,845 | +1,049.5, +1,250.3 | +28.3, +13.2 | 26,741 of 26,741 | 0 | proved | 63e20cc |
| cb_mshr_stat | 577 | +1,122.1, +1,292.8 | +49.7, +20.1 | 2,507 of 2,507 | 0 | proved | 63e20cc |
| cb_cipher_key | 150 | +1,306.1, +1,382.8 | +50.4, +19.5 | 846 of 846 | 0 | proved | 7b461a0 |
| cb_cipher_round_key | 1,042 | +1,548.8, +1,754.5 | +46.8, +18.7 | 3,359 of 3,359 | 0 | proved | 7b461a0 |
| cb_cipher_stream | 21,565 | +935.0, +1,261.2 | +54.7, +18.3 | 36,196 of 36,196 | 0 | proved | 7b461a0 |
| cb_cipher_pipe | 6,122 | +1,265.4, +1,363.0 | +39.7, +7.3 | 16,340 of 16,340 | 0 | proved | 7b461a0 |
| cb_aes_round | 5,437 | +301.2, +1,147.7 | +71.3, +24.7 | 6,317 of 6,317 | 0 | proved | 7b461a0 |
| cb_aes_round_last | 5,019 | +313.3, +1,158.6 | +61.0, +16.7 | 5,992 of 5,992 | 0 | proved | 7b461a0 |
| cb_aes_keyexp | 6,442 | +1,114.4, +1,346.7 | +53.8, +16.7 | 11,849 of 11,849 | 0 | proved | 7b461a0 |

The proof of each routed netlist is given the inner stages of the block's synthesis as hints, which guide the
search and are not believed. Without them the proof of cb_tag_pick found no relation between its registers in
26 minutes, because synthesis turns the 472 bits of its walk register that hold the ways of the full
configuration into constants. For nine blocks (cb_front_buf, cb_maint, cb_mem, cb_mshr_k, cb_mshr_wb,
cb_port, cb_rekey, cb_xbar_ret and cb_xbar_slice) the RTL holds an unknown value, such as a case with no
matching branch, and the proof lets the netlist choose any value there.

`make gl-sim` synthesizes the whole block at the reduced configuration (2,154,849 cells on commit f7333ee),
starts the netlist from unknown register values in the second simulator, and finds every control output
known for the 64 cycles after reset (`reset_x.gl`). `d_read_miss_hit.gl` then passes on that netlist in 505
cycles. Both ran with zero delays. No routed netlist has been simulated.

`make pnr-account` checks that these blocks hold every cell of the reduced slice. It synthesizes the slice
with every laid-out unit and every parent (cb_slice, cb_tag, cb_data, cb_mshr and cb_cipher) as a part of its
own, and lists the cells of each part less the parts it instantiates. Every part with cells of its own must
be a block of the table, and a parent that only connects its units has none. On the RTL of commit f7333ee
the slice comes to 497,145 cells this way, and cb_slice, cb_tag, cb_data, cb_mshr and cb_cipher have no cells
of their own.


## Known issues

See [doc/known_issues.rst](doc/known_issues.rst).
