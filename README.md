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
for one testbench. `make synth` synthesizes the block (55 minutes and 6.7 GB on two jobs on a loaded machine), and
`make pnr` synthesizes, lays out and checks the blocks of the place-and-route table below
(`make pnr PNR_BLOCKS=cb_port` for one). `make gl-sim` runs two tests on the netlist of the block at the
reduced configuration. Which tool runs each step is
in [tools/README.rst](tools/README.rst).

Every testbench runs in Verilator in CI. The top-level testbench is built once for the reduced configuration
(`dv/tests/run_top.sh --build reduced`, the first check of `make test`), and every test of
`dv/tests/top.list` then runs from that model with its own `+TEST` and seed, up to `JOBS` at a time. A
top-level test that starts while the model is being built waits for it, and the unit tests fill the other
core meanwhile. Each list is ordered longest first, so that no long test starts near the end. Every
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

Lint, `make elab` and the mutants run beside `make test`, so that they take the time a core would otherwise
stand idle, such as while the top-level model is verilated. The proofs run after the tests, beside the
coverage report, because their time limits are wall-clock ones. In a run with the proofs beside the tests
at a lower priority, on a loaded machine, three of them ran out of time. The output of every stage is
shown once all have ended, and a stage that ends in error without a failed check of its own counts as one
failure.

CI runs the seven proofs that reach their goals and end within a few minutes on two jobs: `slice_persist`,
`mshr_lines`, `issue_arb_grants`, `issue_arb_slots`, `issue_arb_grants8`, `issue_arb_grants16` and
`queue_pointers` (`CI_PROOFS` in the `Makefile`). `noninterference`, `pointers` and `port_order` run only in
`make formal`, where they do not yet reach their goals within a depth that ends (see
[doc/proofs.rst](doc/proofs.rst) and the known issues).

A clean-clone `.ci/run` of commit 890289d with an empty `HOME` took 24 minutes on eight cores and ended
with `159 passed, 0 failed`, on a machine whose load fell from about 28 to 1 during the run. A clean-clone
run pinned to two cores was not completed on the final RTL (see the known issues).

## Measured results

Measured by the tests of `make test` at the full-size configuration, in the second simulator, in the CI run of
commit 890289d unless a row names another commit, and by `make synth` at the slow ASAP7 corner. `make synth` synthesizes each unit once for every parameter set it
is used with, composes the netlist of the whole block from them and times it whole with ideal clocks
([tools/README.rst](tools/README.rst) gives the steps). A unit's own slack is that of its synthesis, with wires
by fan-out, and the block's slack counts pin loads alone.

| Target | Figure | Test |
|---|---|---|
| Hit latency, AR acceptance to first R beat (28 cycles) | 27 cycles | `m_hit_latency` |
| All-hit four-port stream (0.9 lookups per cycle per slice) | 1.000 | `m_all_hit` |
| The same stream during a rekey (0.75) | 0.797 to 0.798 | `m_rekey_lookups` |
| All-write-hit stream in one 8-cluster partition (0.9) | 1.000 | `r12_write_hit_throughput` |
| Shares of four saturating partitions weighted 8:4:2:2 (within 3%) | 0.5000, 0.2500, 0.1250, 0.1250, on commit 63e20cc | `m_drr_weights.alt` of `dv/tests/top_full.list`, and `m_drr_weights_reduced` in `make test` |
| Chi-square of victim positions in one partition (not rejected at 1%) | p = 0.47 in slice 0 and 0.65 in slice 1 | `chisq_victims` |
| 400 MHz clock, worst slack of each part in its own synthesis (0 ps or more) | cb_tag -362 ps, cb_top with ports and registers -166 ps, cb_data -59 ps, crossbar -5 ps; cb_mshr +19 ps, cb_evict +12 ps, cb_mem +128 ps, cb_rekey +365 ps, cb_cipher +772 ps, cb_aes_round +39 ps, cb_maint +1,087 ps, on commit 0eee6ed | `make synth` |
| 400 MHz clock, worst slack of the whole block of 7,194,238 cells (0 ps or more) | -176.8 ps, from the walker's `head_q` through the slice's service select and the crossbar's install take into cb_mshr, on commit 0eee6ed (-512 ps on bfe6c17) | `make synth` |
| Crossbar units at full size under the layout limit (40,000 cells each) | `cb_xbar_slice` 22,861 cells, `cb_xbar_ret` 22,519 cells, on commit 649491c | `make pnr-synth PNR_TOP=cb_xbar_slice`, and the same for `cb_xbar_ret` |
| Blocks laid out at 400 MHz, slow and fast corner (setup and hold 0 ps or more, every net routed, no DRC violation) | the 25 blocks of the place-and-route table pass, on commits 15177fe and 649491c; the units split for the free-running front are not laid out yet (see the known issues) | `make pnr` |
| Slice at the reduced configuration under the layout limit (40,000 cells) | 463,084 cells on commit 15177fe, so laid out unit by unit | `make synth SYNTH_TOP=cb_slice SYNTH_PARAMS=Cfg=cb_pkg::CbCfgReduced` |
| Synthesis netlist of the whole block at the reduced configuration (1,998,671 cells) started from unknown register values, every control output known after reset | known for 64 cycles after reset, on commit 15177fe | `reset_x.gl` of `make gl-sim` |
| The same netlist passes a top-level test | `d_read_miss_hit` passes in 505 cycles, on commit 15177fe | `d_read_miss_hit.gl` of `make gl-sim` |
| SAEs over 500,000 random-address installs into a full slice, cipher and tags (zero) | 0 | `cb_tag_sae.alt` |
| Lines of `rtl/` hit by the Verilator runs of `make test` (90%) | 99.46% (3,717 of 3,737) | `make ci-coverage` after `make test COVERAGE=1` |
| Branches of `rtl/` hit by the same runs (90%) | 98.95% (1,229 of 1,242) | `make ci-coverage` after `make test COVERAGE=1` |
| Cover points of the top-level testbench hit (every one) | 16 of 16 | `make ci-coverage` after `make test COVERAGE=1` |

The clock is missed in several units and on paths across their borders; see the known issues.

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
cb_xbar_ret, each under the layout limit of 40,000 cells. The slice has 463,084 cells at the reduced
configuration, mostly in cb_cipher (171,776), cb_tag (146,399), cb_data (60,479) and cb_mshr (59,641), so we
lay it out unit by unit at that configuration. cb_rekey, cb_maint, cb_mem and cb_evict are laid out whole, and
cb_tag, cb_data, cb_mshr and cb_cipher by their own units, each with the parameters it has in the reduced
slice. A unit without a clock input is timed port to port on a virtual clock of the same period, and where a
block's config names `pnr/hold_repair.tcl` hold is repaired a second time with room for more buffers.

cb_ram_1r1w builds a RAM of 128 entries or more from 64-entry tiles (`fakeregfile_64x64`) rather than the
platform's 128-entry tile. The M4 power stripes of that tile end 24 nm from its pins, and in seven layouts of
cb_xbar_slice with it the router left 653 to 2,109 violations, nearly all at those pins.

The figures of cb_port, cb_xbar_slice and cb_xbar_ret were measured at full size on commit 649491c, and the
units of cb_cipher at the reduced configuration on commit 7b461a0, and the others at that configuration on
commit 15177fe, by `make pnr-block PNR_TOP=<block>` (synthesis, layout and equivalence). Slacks are in ps.

| Block | Cells in synthesis | Setup WC, BC | Hold WC, BC | Signal nets routed | Router DRC | Equivalence |
|---|---|---|---|---|---|---|
| cb_port | 32,744 | +678.8, +1,247.3 | +36.1, +16.7 | 53,432 of 53,432 | 0 | proved |
| cb_xbar_slice | 22,861 | +287.2, +934.2 | +37.0, +17.2 | 49,725 of 49,725 | 0 | proved |
| cb_xbar_ret | 22,519 | +598.7, +1,190.8 | +46.5, +18.2 | 38,681 of 38,681 | 0 | proved |
| cb_rekey | 7,276 | +987.4, +1,348.8 | +44.2, +5.9 | 14,025 of 14,025 | 0 | proved |
| cb_maint | 914 | +1,319.7, +1,390.6 | +38.2, +19.8 | 1,867 of 1,867 | 0 | proved |
| cb_mem | 14,553 | +370.1, +1,179.4 | +29.5, +15.5 | 26,765 of 26,765 | 0 | proved |
| cb_evict | 1,483 | +265.1, +869.8 | +46.1, +18.8 | 3,036 of 3,036 | 0 | proved |
| cb_mshr_entry | 16,143 | +728.1, +1,289.0 | +49.4, +4.4 | 23,403 of 23,403 | 0 | proved |
| cb_mshr_decide | 916 | +426.5, +954.1 | +87.3, +30.3 | 3,319 of 3,319 | 0 | proved |
| cb_mshr_mem | 2,012 | +475.8, +977.0 | +51.9, +20.1 | 8,347 of 8,347 | 0 | proved |
| cb_mshr_wb | 8,732 | +988.6, +1,224.7 | +53.7, +19.1 | 16,727 of 16,727 | 0 | proved |
| cb_mshr_rsp | 2,811 | +650.2, +1,061.1 | +40.7, +18.8 | 7,704 of 7,704 | 0 | proved |
| cb_mshr_buf | 17,416 | +540.7, +1,119.5 | +29.5, +16.6 | 31,903 of 31,903 | 0 | proved |
| cb_mshr_part | 2,624 | +561.8, +1,225.9 | +40.3, +19.6 | 3,918 of 3,918 | 0 | proved |
| cb_data_track | 11,664 | +682.2, +1,077.2 | +46.3, +19.0 | 20,741 of 20,741 | 0 | proved |
| cb_data_check | 3,078 | +249.3, +882.2 | +66.6, +18.8 | 6,230 of 6,230 | 0 | proved |
| cb_data_merge | 2,090 | +334.1, +901.8 | +65.0, +19.7 | 5,140 of 5,140 | 0 | proved |
| cb_data_bank | 3,105 | +1,129.9, +1,296.6 | +36.5, +17.0 | 7,820 of 7,820 | 0 | proved |
| cb_data_bank_rptr | 3,168 | +1,156.5, +1,309.2 | +45.1, +19.7 | 5,164 of 5,164 | 0 | proved |
| cb_data_free | 5,104 | +1,098.7, +1,281.3 | +44.4, +18.7 | 6,313 of 6,313 | 0 | proved |
| cb_data_resv | 1,506 | +931.6, +1,198.3 | +37.9, +20.3 | 1,823 of 1,823 | 0 | proved |
| cb_tag_wbuf | 16,578 | +471.7, +972.5 | +48.8, +18.3 | 22,887 of 22,887 | 0 | proved |
| cb_tag_bank | 24,264 | +1,332.7, +1,647.0 | +39.5, +15.6 | 41,000 of 41,000 | 0 | proved |
| cb_tag_sel | 1,283 | +647.5, +1,064.1 | +81.7, +26.9 | 3,005 of 3,005 | 0 | proved |
| cb_aes_keyexp | 6,442 | +1,114.4, +1,346.7 | +53.8, +16.7 | 11,849 of 11,849 | 0 | proved |
| cb_aes_round | 5,437 | +301.2, +1,147.7 | +71.3, +24.7 | 6,317 of 6,317 | 0 | proved |
| cb_aes_round_last | 5,019 | +313.3, +1,158.6 | +61.0, +16.7 | 5,992 of 5,992 | 0 | proved |
| cb_cipher_key | 150 | +1,306.1, +1,382.8 | +50.4, +19.5 | 846 of 846 | 0 | proved |
| cb_cipher_round_key | 1,042 | +1,548.8, +1,754.5 | +46.8, +18.7 | 3,359 of 3,359 | 0 | proved |
| cb_cipher_stream | 21,565 | +935.0, +1,261.2 | +54.7, +18.3 | 36,196 of 36,196 | 0 | proved |
| cb_cipher_pipe | 6,122 | +1,265.4, +1,363.0 | +39.7, +7.3 | 16,340 of 16,340 | 0 | proved |

`make pnr-account` checks that these blocks hold every cell of the reduced slice. It synthesizes the slice
with every laid-out unit and every parent (cb_slice, cb_tag, cb_data, cb_mshr and cb_cipher) as a part of its
own, and lists the cells of each part less the parts it instantiates. Every part with cells of its own must
be a block of the table, and a parent that only connects its units has none. On commit 649491c the slice
came to 475,549 cells this way, and five parents still held logic that no block laid out:

| Parent | Cells of its own |
|---|---|
| cb_slice | 1,250 |
| cb_tag | 32,579 |
| cb_data | 14,686 |
| cb_mshr | 10,499 |
| cb_cipher | 152,159 |

The units split from these parents, each with its config in `pnr/`, take that logic. On commit fa18df7 the
slice comes to 496,740 cells, and `make pnr-account` lists no cells of their own for cb_slice, cb_tag, cb_data,
cb_mshr and cb_cipher.


## Known issues

See [doc/known_issues.rst](doc/known_issues.rst).
