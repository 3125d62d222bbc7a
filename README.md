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
| `tools/` | every command of the synthesis, simulation and equivalence tools, with their versions |

## Building and testing

The test command is `make ci`, which `.ci/run` calls after installing what it needs. It runs `make lint`,
`make test`, the coverage check, `make elab`, the short proofs and the mutants of the units whose own tests
pass, and ends with a line `N passed, N failed`. Single steps: `make lint`, `make test`, `make elab`,
`make model`, `make formal`, `make coverage`, `make mutants UNITS="..."`, and `make sim TB=... FLIST=...`
for one testbench. `make synth` synthesizes the
block (about 15 minutes and 6.3 GB on two cores), and `make pnr` lays out cb_port from the netlist of
`make synth SYNTH_TOP=cb_port`. Which tool runs each step is
in [tools/README.rst](tools/README.rst).

Every testbench runs in Verilator in CI. The top-level testbench is built once for the reduced configuration
(`dv/tests/run_top.sh --build reduced`, the first check of `make test`), and every test of
`dv/tests/top.list` then runs from that model with its own `+TEST` and seed, up to `JOBS` at a time. A
top-level test that starts while the model is being built waits for it, and the unit tests fill the other
core meanwhile. Each list is ordered longest first, so that no long test starts near the end. The
top-level tests run again in the second simulator (`dv/tests/top_alt.list`), where the full-size tests of the
measured results below also run, except the share measurement, whose full-size run takes about seven minutes on
two cores. Every measurement also runs at the reduced size in Verilator (the `_reduced` entries of
`dv/tests/top.list`), where the latency and share targets apply and the rate targets are reported (see the
known issues). `s3_noninterference` runs in the second simulator only from `dv/tests/top_full.list`, because it
takes about 45 minutes there. The full-size share measurement and the full-size top-level tests in Verilator
are in `dv/tests/top_full.list`, which CI does not run (`make test TEST_LIST=dv/tests/top_full.list`).
Unit testbenches whose build is most of their time are compiled without optimization (`QUICK_BUILD=1` in
`dv/tests/tests.list`).

In CI the Verilator tests of `make test` run from coverage builds (`COVERAGE=1`), so the one top-level model
serves both the tests and the coverage check. The check sums the lines and branches of `rtl/` over every
instance and every Verilator run, and fails under 90% of either, on a cover point of the top-level
testbench that no run hit, or on a database or exclusion it cannot read. Each branch and each line is
counted once, wherever it is instantiated. The exclusions are the `coverage_off` regions of the RTL, and
each must have its reason in `dv/coverage/exclusions.txt`, which may also waive a cover point with a
reason. The report, with a count for every cover point, is `build/ci/coverage.txt`. `make coverage` sums the
same figures over the Verilator runs of the CI lists and the full-size unit runs, in `build/coverage/`.

CI runs the proofs that end within a few minutes on two jobs: `issue_arb_grants`, `issue_arb_slots`,
`issue_arb_grants8`, `issue_arb_grants16`, `queue_pointers` and `port_order` (`CI_PROOFS` in the
`Makefile`). `noninterference`, `pointers`, `mshr_lines` and `slice_persist` take ten minutes or more each
and run only in `make formal`.

The two-core time of `.ci/run` with these stages was not measured to its end on the loaded machine (see
the known issues).

## Measured results

Measured by the tests of `make test` at the full-size configuration, in the second simulator, and
by `make synth` at the slow ASAP7 corner. `make synth` synthesizes each unit once for every parameter set it
is used with, composes the netlist of the whole block from them and times it whole with ideal clocks
([tools/README.rst](tools/README.rst) gives the steps). A unit's own slack is that of its synthesis, with wires
by fan-out, and the block's slack counts pin loads alone.

| Target | Figure | Test |
|---|---|---|
| Hit latency, AR acceptance to first R beat (28 cycles) | 27 cycles | `m_hit_latency` |
| All-hit four-port stream (0.9 lookups per cycle per slice) | 1.000 | `m_all_hit` |
| The same stream during a rekey (0.75) | 0.772 to 0.773 | `m_rekey_lookups` |
| All-write-hit stream in one 8-cluster partition (0.9) | 1.000 | `r12_write_hit_throughput` |
| Shares of four saturating partitions weighted 8:4:2:2 (within 3%) | 0.5000, 0.2500, 0.1250, 0.1250 | `m_drr_weights.alt` of `dv/tests/top_full.list`, and `m_drr_weights_reduced` in `make test` |
| Chi-square of victim positions in one partition (not rejected at 1%) | p = 0.76 | `chisq_victims` |
| 400 MHz clock, worst slack of each part in its own synthesis (0 ps or more) | crossbar -314 ps, cb_top with ports and registers -100 ps, cb_mem +128 ps, cb_evict -65 ps, cb_cipher +184 ps, cb_tag -196 ps, cb_mshr +40 ps, cb_data -131 ps, cb_rekey +365 ps, cb_maint +1,073 ps | `make synth` |
| 400 MHz clock, worst slack of the whole block of 6,483,692 cells (0 ps or more) | -1,685 ps, from cb_mshr's K1 register through the commit into other units | `make synth` |
| Crossbar at the reduced configuration under the layout limit (40,000 cells) | 39,922 cells | `make synth SYNTH_TOP=cb_xbar SYNTH_PARAMS=Cfg=cb_pkg::CbCfgReduced` |
| cb_port laid out at 400 MHz, slow and fast corner (setup and hold 0 ps or more, every net routed, no DRC violation) | setup +621.3 ps and +1,274.2 ps, hold +93.4 ps and +17.1 ps, 51,364 of 51,364 signal nets routed, 0 violations | `make pnr` |
| SAEs over 500,000 random-address installs into a full slice, cipher and tags (zero) | 0 | `cb_tag_sae.alt` |
| Lines of `rtl/` hit by the Verilator runs of `make test` (90%) | 99.10% (3,286 of 3,316) | `make ci-coverage` after `make test COVERAGE=1` |
| Branches of `rtl/` hit by the same runs (90%) | 98.70% (1,062 of 1,076) | `make ci-coverage` after `make test COVERAGE=1` |
| Cover points of the top-level testbench hit (every one) | 16 of 16 | `make ci-coverage` after `make test COVERAGE=1` |

The clock is missed in several units and on paths across their borders; see the known issues.

The layout takes the crossbar (`cb_xbar`) as a unit at the reduced configuration (`CbCfgReduced`), which
has 24 queue entries per partition, no ingress FIFO, 16 write-data slots per port and slice and 2
return-queue entries per slice and port. At these sizes every 512-bit store of the crossbar maps to the same
macros as at full size. The SAE figure comes from cb_cipher and cb_tag in a testbench that stands in for the
data store.

## Known issues

See [doc/known_issues.rst](doc/known_issues.rst).
