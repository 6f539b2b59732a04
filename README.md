# Eurydome-LLC

`eyd_llc` is the coherent home node of an edge-inference SoC memory tile: an
8 MiB, 16-way, four-slice inclusive last-level cache and directory for twelve
coherent agents (cores 0 to 7, accelerators 8 to 11) and four DMA ports. Each
slice has 64 trackers, 48 outstanding memory reads, SECDED on tags and data
and an AXI4 master toward one DDR channel. One APB4 port serves the registers.
The home contains agents that send malformed, stale or unexpected messages or
stop answering.

The design is specified in `doc/interface.rst` (ports, messages, protocol
tables, ordering, DMA, errors, reset, performance) and `doc/registers.rst`
(APB map). `doc/architecture.rst` describes the microarchitecture,
`doc/design_review.rst` the review findings and the tests that cover them,
and `doc/protocol_model.rst` the protocol and pipeline model checks.

## Block diagram

```
 agents 0..11                                                DMA ports 0..3
 req / rsp_in        fwd / rsp_out                           req      rsp
    |                    ^                                    |        ^
    v                    |                                    v        |
 +----------+      +------------+                       +-------------------+
 | ingress  |      |  egress    |<----------------------|  DMA port (x4)    |
 | parity,  |      |  multicast,|                       |  burst split, ROB,|
 | format,  |      |  parity,   |                       |  stream order     |
 | source,  |      |  drain     |                       +-------------------+
 | fence,   |      |  counter   |                             |        ^
 | partition|      +------------+                             |        |
 +----------+            ^                                    v        |
      |                  |      +----------------------------------------+
      +----------------->+----->|  crossbar: slice = XOR fold of address |
                                +----------------------------------------+
                                   |          |          |          |
                                   v          v          v          v
  +---------------------------------------------------------------------+
  | eyd_slice (x4)                                                      |
  |  A: arbiter, tracker allocation   -> tracker file (64, chains,      |
  |  T1/T2: tag + RRIP arrays, SECDED,    pending masks, timeouts,      |
  |         whole-set bypass              line buffer)                  |
  |  P: protocol engine, victim choice -> AXI master + fill buffer ---->| AXI4
  |  W/D2: tag write, data array (2 banks, SECDED per 64 bits)          |
  |  O: fwd / rsp / DMA rsp outputs   <- writeback buffer (48) -------->|
  |  maintenance sequencer, patrol scrub                                |
  +---------------------------------------------------------------------+
       ^
       |  cfg, fences, maintenance, directory read, status, error events
  +-----------------------------+
  | registers + error log, APB4 |---> irq
  +-----------------------------+
```

## Layout of the repository

| Folder | Contents |
| --- | --- |
| `rtl/pkg`, `rtl/if`, `rtl/common` | shared package, unit interfaces with modports, FIFO, SECDED, RAM wrappers |
| `rtl/slice` | one slice (`eyd_slice`, also the layout top) |
| `rtl/top` | ingress, crossbar, egress, DMA ports, registers, `eyd_llc` |
| `rtl/check` | bound assertion checkers |
| `rtl/*.f` | file lists of the shipped builds |
| `sw/eyd_llc_regs.h` | register header for software |
| `dv/ref` | C reference model (DPI-C) |
| `dv/tb`, `dv/top`, `dv/tests` | top-level testbench and tests |
| `dv/unit` | unit testbenches |
| `dv/murphi` | rumur models |
| `dv/formal` | SymbiYosys proofs of the tracker file, FIFO and protocol table, with their Verilator benches |
| `dv/mutants` | mutant draw, table of deliberate test bugs and run script |
| `dv/cov` | coverage configuration and the table of exclusions |
| `syn` | elaboration checks and synthesis setup |

## Use

The test command, also run by CI:

```
make test
```

It runs Verilator `-Wall` and slang lint on every shipped build (`eyd_llc`
and `eyd_slice` at 2,048 and 256 sets), the Yosys elaboration check (no
latch, combinational loop, undriven or multiply driven net) and every
registered unit and top-level test, and ends with a line `N passed, N failed`.
Tests listed in `dv/known_failures.txt` still run and are reported as known
failures, not counted in that line.

`dv/run_tests` builds each testbench binary once and starts its tests as soon
as it is ready, side by side. Builds, tests and the C++ compiles inside the
builds share one pool of `JOBS` make job slots, which defaults to the number
of cores (`make test JOBS=2` on a shared machine). Logs go to `build/logs/`,
one per test and one per build, and the summary gives each test's run time
and each build's time. `mesi_random` and `rogue_agents` also run on four
further fixed seeds each, reported as `mesi_random_s2`, `_s3`, `_s5`, `_s7`
and `rogue_agents_s2` to `_s5`. Single runs:

| Command | Purpose |
| --- | --- |
| `make lint` | Verilator and slang lint of the shipped builds |
| `make elab` | Yosys elaboration check |
| `make test TEST=mesi_random SEED=7` | one test with one seed |
| `make coverage` | every simulation test, then the coverage check |
| `make model` | rumur protocol and pipeline models (outside CI) |
| `make formal` | SymbiYosys proofs, the same as the test `formal` |
| `make formal-unbounded` | unbounded tracker order proof (outside CI) |
| `make run-mutants` | the mutants of the enabled units and the fix removals |
| `make test-plan` | every test with the build it needs |
| `make synth` | synthesis of one slice on ASAP7 (outside CI) |
| `make area` | generic gate count per unit of one slice (outside CI) |
| `make pnr` | layout of one slice unit by unit on ASAP7 (outside CI) |
| `make gls` | the netlist of `make synth-256` in Icarus from an unknown start, with one slice test (outside CI) |

A top-level test run with `EYD_REF_TRACE=file` in its environment writes
every call into the reference model to that file. `dv/ref/eyd_ref_replay.c`,
compiled with `dv/ref/eyd_ref.c`, replays such a trace without the
simulator, which helps to decide whether a model mismatch comes from the
model, for example by rebuilding the replay with another `MAX_HYP`.

### Run time of `make test`

Every testbench binary is built once per run, and its tests start when it is
ready. The Verilator runtime objects (`verilated.o` with its DPI, thread and
timing parts) are compiled once into `build/vlrt` by `mk/vl_make` and copied
into each model folder, where every build used to compile them again. Models
built with coverage take them from `build/vlrt-cov`, compiled with coverage.
`mk/verilate` runs Verilator into a sibling folder and keeps each output whose
text did not change, so a rebuild after a source edit compiles only the C++
files that the edit touched. A mutant copy starts from the tree's own build
folder of its test binary, which `make run-mutants` builds first, so the
mutant compiles only the files its one-line fault changes. The whole-block
testbench, `top_llc` and the tracker bench are verilated with
`--unroll-count 16`, because the 64-tracker loops of `eyd_trk_chk` otherwise
unroll into most of their C++. The whole-block testbench build starts first,
because its tests make the longest chain, followed by the mutants with their
binaries, the elaboration check and lint. The summary of `dv/run_tests`
gives the wall and CPU seconds (user and system, from GNU `time`) of every
build and test, and their CPU total.

The following table lists the steps of one run before these changes, made
with `make test JOBS=4` on 8 cores that other builds shared
(load average about 28). Wall times are several times those of an idle
machine, so the CPU seconds are the figures to compare. The run was stopped
after 44 of its 116 tests, when the tests of `dv-build` had begun.

| Step | Wall (s) | CPU (s) |
| --- | ---: | ---: |
| `mutants`, 30 rows, each a full build of its test binary | 7,344 | 3,972 |
| `dv-build`, whole-block testbench | 5,904 | 827 |
| `top_llc` testbench build | 5,553 | 780 |
| `elab_yosys`, four builds | 2,783 | 436 |
| Slice testbench build | 636 | 150 |
| `proto_table` testbench build | 877 | 134 |
| `top_ingress` testbench build | 366 | 115 |
| `mem_axi` testbench build | 761 | 98 |
| `lint_verilator`, four builds | 380 | 68 |
| `mesi_random` at seeds 2, 3, 5 and 7, each | 34 to 96 | 4 to 10 |

The next table compares the steps that the changes touch. Each was measured
alone on the same shared machine, with the command given.

| Step | Before, CPU (s) | After, CPU (s) | Command |
| --- | ---: | ---: | --- |
| Verilator runtime objects, per build | 17 | 0, and 17 once per run | `c++ -Os` of the three runtime files |
| Whole-block testbench build | 827 | 425 | verilator with `DV_VFLAGS`, `make -j3` of the model |
| `top_llc` testbench build | 780 | 330 | `dv/run_tests -j 3 trk_unit top_llc top_llc_traffic` |
| `top_llc` C++ size | 221 MB | 61 MB | verilator with the `top_llc` flags |
| Tracker bench build | 229 | 55 | `dv/run_tests -j 3 trk_unit top_llc top_llc_traffic` |
| `trk_unit` run, seed 1 | 5.5 | 15 | as above |
| `mesi_random` run, seed 3 | 12.1 | 10.3 | `Vtb_eyd_llc +TEST=mesi_random +SEED=3` |
| `rogue_agents` run, seed 1 | 7.8 | 8.7 | as above |
| `part_way_masks` run, seed 1 | 10.6 | 13.1 | as above |
| `model_bypass_stall` run, seed 1 | 10.3 | 10.5 | as above |
| Mutant m04 of `trk_unit`, build | 229 | 28 | `mk/verilate` and make in a copy of the tree's tracker build |
| Mutant m20 of `proto_maint`, build and run | 46 | 5 | `dv/run_tests mutants` with only `eyd_maint.sv` enabled |
| Mutant m02 of `slice_smoke`, build and run | 150 for the build | 27 | `dv/mutants/run m02` after `dv/run_tests slice_smoke` |

The four top-level runs in the table and `trk_unit` at seeds 1 and 7 gave
the same result lines with and without `--unroll-count 16` (`trk_unit` then
failed at seed 7 either way, and it passes at seed 7 on the tree as
landed, `make test TEST=trk_unit SEED=7`). With these changes,
`bash .ci/run` on a clean clone with an empty HOME, on 8 otherwise idle
cores, took 498 s wall and 3,428 CPU-seconds for 126 tests (123 passed, 0
failed, and the three listed known failures). Its longest steps were
`elab_yosys` (247 s wall, 536 s CPU), the whole-block testbench build (344 s
wall, 407 s CPU) with its tests behind it, and `mutants` (231 s wall, 874 s
CPU). The last whole runs before the changes took 985 s wall (`bash .ci/run`
on 8 cores) and, earlier, 19.7 minutes wall and 137 CPU-minutes.

With the `coverage`, `formal` and `formal_sva` tests and the duplicate,
DMA and containment tests added since, `bash .ci/run` on a clean clone of
d57758e with an empty HOME took 755 s wall and 4,662 CPU-seconds for 143
tests (143 passed, 0 failed, no known failures), on 8 cores that one layout
run on 2 cores shared for its first nine minutes. Its longest steps were
the whole-block testbench build (594 s wall, 615 s CPU), `elab_yosys` (364
s wall, 633 s CPU) and `mutants` (257 s wall, 1,058 s CPU).

### Coverage

Every simulation build is verilated with `--coverage-line --coverage-user`
and `dv/cov/coverage.vlt`, which switches the points off in the testbenches,
their models and the bound checkers. Only the RTL under `rtl/`, outside
`rtl/check`, is counted. Verilator places a line point on each statement
block (a process, a case item, an `if` arm) and a branch point on each arm
of an `if` and a `?:`. Each test run writes `build/cov/data/TEST-SEED.dat`,
and `dv/run_tests` clears that folder at the start of a run. The test
`coverage` starts after every other test of the run. It drops the instance
path from each point, so that a source line counts once over all instances,
parameter sets and testbenches, removes the excluded lines and merges the
runs with `verilator_coverage`. It passes with 90% or more of the line points
and of the branch points and with every `cover property` of `rtl/check` hit.

```
make coverage
```

runs every test that simulates RTL and then `coverage`. The report in
`build/cov/report` holds the figures per RTL file (`files.txt`), the merged
data and the sources annotated by `verilator_coverage` (`annotate/`, with
unhit lines marked `%000000`).

The following table gives the result of the `coverage` test in the last
clean-clone run of `bash .ci/run` (commit d57758e, 134 runs). The line and
branch figures without the exclusions were 96.0% (703/732) and 97.5%
(1,162/1,192) in an earlier run of commit 1b40099 and were not taken again.

| Measure | Goal | Covered |
| --- | ---: | ---: |
| Line points | 90% | 99.3% (717/722) |
| Branch points | 90% | 98.6% (1,177/1,194) |
| Cover points | all | 31 of 31 |
| Lowest file, `eyd_proto_mnt.sv` | none | line 90.9%, branch 88.6% |

`dv/cov/exclusions.tsv` lists every excluded range with its reason. A row
finds its range by the text of its first line, and the test fails when
that text is not found exactly once. The rows cover three constant
functions that only elaboration calls (`secded_check_w`, `make_masks`,
`make_positions`), the case arms of three functions that end in `return`,
which Verilator 5.052 never counts (a small function driven through every
arm shows 0 on each), the default arms of three state registers that are
only written with named states, and the row select of a RAM tiled from more
than one row of macros, which no simulation build contains. Code in a
generate branch that no build elaborates has no points and is not counted.
A run stopped by an assertion or `$fatal` writes no data.

The cover points are the requirements' corner cases and the cells of the
transient-state table, in `rtl/check/eyd_pipe_p_cov.sv` (stage P) and
`rtl/check/eyd_pipe_wd_cov.sv` (stage D2), and five points of the arbiter,
slice and tag pipeline checkers. The following table lists them with their
hits in that run.

| Cover point | Case | Hits |
| --- | --- | ---: |
| `c_putm_crossed_fwd_getm` | PutM that waited behind a Fwd-GetM finds a new owner | 55 |
| `c_evict_m_recall` | inclusive eviction of an M line recalls it | 1,427 |
| `c_putm_after_eviction` | PutM that waited behind its line's recall misses | 8 |
| `c_miss_set_all_transient` | miss to a set whose 16 ways are busy or transient | 7 |
| `c_masked_dma_write_to_m` | byte-masked coherent DMA write to an M line | 27 |
| `c_masked_dma_write_owner_data` | owner data merged under the DMA mask | 27 |
| `c_dirty_victim_double_error` | double-bit error on a dirty victim | 1 |
| `c_read_hit_double_error` | double-bit error on a read hit | 2 |
| `c_set_double_error` | request to a set with a double-bit tag error | 2 |
| `c_sd_owner_data`, `c_sd_timeout` | SD: owner Data, timeout | 10,927, 15 |
| `c_sd_owner_ack` | SD: owner Inv-Ack | 1 |
| `c_md_owner_data`, `c_md_owner_ack`, `c_md_timeout` | MD: each answer | 7,444, 284, 9 |
| `c_sma_acks`, `c_sma_timeout` | SMA: all acks, timeout | 7,863, 23 |
| `c_sia_acks` | SIA: all acks | 408 |
| `c_sia_timeout` | SIA: timeout | 2 |
| `c_eid_mid_owner_data` | EID or MID: owner Data | 482 |
| `c_eid_mid_owner_ack`, `c_eid_mid_timeout` | EID or MID: owner Inv-Ack, timeout | 2, 3 |
| `c_victim_recall_owner_data`, `c_victim_recall_silent_owner` | victim recall answered with dirty Data, or not at all | 1,414, 2 |
| `c_put_stale` | Put from a sender that no longer owns the line | 224 |
| `c_request_fenced_owner` | request to a line whose owner is fenced | 2 |
| `c_merge`, `c_err_lost`, `c_out_stall`, `c_bypass_w`, `c_stalled_p` | points of the arbiter, slice and tag pipeline checkers | 592, 96, 758, 9,570, 81 |

The uncovered RTL that matters most is in `eyd_proto_mnt.sv`: a
maintenance step that finds its line transient, the retry of a step without
a tracker, and a set recall of a set that holds no copies. The other gaps
are a programmed forward timeout of 0 (`eyd_trk_file.sv`), the merge gap
of the arbiter's anti-starvation counter (`eyd_arb.sv`), the fill
starvation limit of the data array, the poison patches of a way whose
merge read or line buffer check found poison after its set left stage P
(`eyd_pipe_p.sv`) and a coherent DMA read whose recalled owner sent clean
poisoned Data (`eyd_proto_cpl.sv`).

Instrumenting costs little in build time and some in run time. The
whole-block testbench build took 574 CPU-seconds without coverage and 588
with it (`make dv-build JOBS=2`, one after the other, load average about
20). Six back-to-back pairs of top-level runs (`part_way_masks`,
`model_bypass_stall` and `mesi_random`, seeds 1, 1 and 3) took 4% to 52%
more CPU with coverage, 25% on average, on the same loaded machine. The
first `make coverage JOBS=2` (tree of commit b837cfd) took 2,985 s wall and
2,494 CPU-seconds with the whole-block testbench already built, and the
merge and check 11 CPU-seconds. On this tree the 79 whole-block tests took
281 s wall and 445 CPU-seconds with 2 job slots. `make test` with coverage was not run. From the figures above
it is expected near 3,700 CPU-seconds on an idle machine (3,428 before,
with a quarter more for every simulation run and the mutants' runs), about
31 minutes on 2 cores kept busy and inside the 120-minute limit.

The tools are those of this machine kind: Verilator 5.052, slang 11, Yosys
0.69 with `read_slang`, SymbiYosys, rumur (Debian package) and
OpenROAD-flow-scripts with the ASAP7 platform.

## Features

The following table lists each unit and the tests that show it. A unit test
checks the unit alone against expected values computed in its testbench. A
top-level test runs through the ports of `eyd_llc` against the reference
model.

| Unit | State | Shown by |
| --- | --- | --- |
| Shared package, interfaces, register header | complete | `regs_header` |
| Protocol engine (home-side table in one stage) | built | `proto_table`, `proto_corner`, `formal`, `formal_sva` |
| Maintenance sequencer, release sweep and patrol scrub | built | `proto_maint`, `slice_maint_flush` |
| Tracker file, line buffer RAM, tracker payload RAM | built | `trk_unit`, `trk_unit_macro`, `formal`, `formal_sva` |
| Data array, writeback buffer, lost-line table, AXI master, fill path | built | `mem_*` |
| Arbiter, tag pipeline, victim choice, stages P to O, slice top | built | `slice_*` |
| Victim writeback after the recall, set recall data to memory | built | `slice_victim_recall_wb`, `slice_set_recall_data`, `victim_dirty_s_two_acks` |
| Ingress, egress, crossbar, DMA ports, registers, error log | built | `top_ingress`, `top_egress`, `top_xbar`, `top_dma`, `top_regs` |
| Exact per-class error counters | built | `top_regs`, `top_ingress`, `error_burst_all_ports` |
| Duplicate requests, decided by the header cycle against the last beat of the live request's final message (`doc/interface.rst`, Duplicate Requests) | built | `top_xbar`, the `duplicate` group (`duplicate_*`, `gets_one_cycle_after_data`, `getm_one_cycle_after_put_ack`), `duplicate_gets_*` of the containment group, `dr15_duplicate_request`, `rogue_agents` (seeds 2 to 5 and 52 in CI, further seeds by hand) |
| Whole block `eyd_llc` | random and directed traffic pass | `top_llc`, `top_llc_traffic`, `mesi_random`, `dma_modes`, `rogue_agents` and the other tests of `dv/tests` |
| Timeouts, fences and egress drain at the top level | built | `fwd_timeout_silent_owner`, `inv_timeout_silent_sharer`, `fenced_agent_messages`, `egress_*`, `dr18` to `dr22` |
| Array errors through the ports (tag and data RAM models flipped by the testbench) | built | `ecc_*`, `dr23_tag_error_dirty_reread` |
| Maintenance, directory read, partitions, quotas, registers and reset at the top level | built | `maint_*`, `dir_read_compare`, `part_way_masks`, `src_quota_parts`, `regs_reset_access`, `err_log_irq`, `reset_all_traffic` |
| Reference model, L2 agent, DMA master, AXI memory model, RAM error injection | built | `ref_model_selftest` |
| Rogue agent modes of the L2 agent model | built | `rogue_agents` |

## Measured results

Each figure below names the make target that measured it, with SEED=1 and
256 sets per slice unless stated. Targets are the requirements' figures.

| Measurement | Target | Measured | Make target |
| --- | --- | --- | --- |
| Unloaded GetS hit, header to first data beat at the ports | 12 cycles | 10 cycles | `make test TEST=perf_hit_latency` |
| Unloaded GetS hit inside one slice, stage A to O | 7 cycles (slice share) | 7 cycles | `make test TEST=slice_smoke` |
| Random GetS hits, eight agents | 0.45 lines/cycle/slice | 0.957 | `make test TEST=perf_hit_throughput` |
| Streaming misses, 80-cycle memory, cold private caches | 0.4 lines/cycle/slice | 0.500 | `make test TEST=perf_stream_miss` |
| Streaming misses, 80-cycle memory, warm private caches | 0.4 lines/cycle/slice | 0.500 | `make test TEST=perf_stream_warm` |
| Two rogue agents, longest conforming request | 4,000 cycles | 1,047 cycles | `make test TEST=rogue_agents SEED=3` |
| Slice timing at 333 MHz, ASAP7 slow corner, Sets=256, as mapped (commit 430b625) | no negative slack | WNS +71.2 ps, 0 failing ends, 363,750 std cells, 45,387.4 um2, 89 macros | `make synth-256` |
| Slice timing at 333 MHz, ASAP7 slow corner, Sets=2048, as mapped (commit a15d153) | no negative slack | WNS -1,600.2 ps, 2,880 failing ends, 411,808 std cells, 50,029.9 um2, 509 macros | `make synth-2048` |
| Layout of the data array at 333 MHz, ASAP7, Sets=256 (commit 66abd87) | every net routed, no DRC violation, no negative slack at WC and BC | stopped in cts: setup WNS -796.9 ps, hold WNS -855.1 ps, not routed | `make pnr-data_array` |
| Layout of the AXI master with fill output at 333 MHz, ASAP7, Sets=256 (commit 66abd87), clock at the port | every net routed, no DRC violation, no negative slack at WC and BC | stopped in cts: no setup violation, hold WNS -132.1 ps after repair, not routed | `make pnr-axi_master` |
| Layout of the AXI master with fill output at 333 MHz, ASAP7, Sets=256 (commit 66abd87), port budgets from a flip-flop clock pin | every net routed, no DRC violation, no negative slack at WC and BC | not finished: passed cts (159 hold buffers) and global routing without overflow, setup WNS +1,037.0 ps and hold WNS +7.5 ps in the flow's global-route metrics, stopped in detailed routing; no routed-net, DRC or final WC/BC figures | `make pnr-axi_master` |
| Protocol model, 3 agents, 2 lines | finishes in 5 min | passes, 811,424 states | `make model` |
| Pipeline model, stages A to O | finishes in 5 min | passes, 1,874,623 states | `make model` |
| Whole-cache flush of an idle block, four slices at once, command write to DONE | none stated | 5,712 cycles | `make test TEST=maint_all_cycles` |
| Whole-cache invalidate of an idle block, as above | none stated | 5,766 cycles | `make test TEST=maint_all_cycles` |
| Whole-cache flush at 2,048 sets, as above (full-size testbench, outside CI) | none stated | 45,135 cycles | `make test TEST=maint_all_cycles_full` |
| Whole-cache invalidate at 2,048 sets, as above (outside CI) | none stated | 45,189 cycles | `make test TEST=maint_all_cycles_full` |
| RTL line points, with the exclusions of `dv/cov/exclusions.tsv` | 90% | 99.3% | `make coverage` |
| RTL branch points, with the exclusions | 90% | 98.6% | `make coverage` |
| Cover points of `rtl/check` hit | all 31 | 31 | `make coverage` |
| Tests `formal` and `formal_sva` from an empty `build/formal`, 2 job slots, load average about 20 | none stated | 175 s wall, 170 CPU-seconds, every proof passes | `dv/run_tests -j 2 formal formal_sva` |
| `make test` on 8 cores, clean clone, empty HOME, with coverage, formal and mutants (commit d57758e) | about 30 minutes | 755 s (12.6 minutes) wall, 4,662 CPU-seconds | `bash .ci/run` |

## Known issues

Every line is a test that fails, a target not yet met or a feature not yet
built. Failing tests are also listed in `dv/known_failures.txt`.

- Mutants: every enabled row is killed or waived (`dv/mutants/README.rst`).
  The fault of DR-25 costs one replay and loses nothing at the slice ports.
  `slice_victim_stale_park` replays an op right behind the completion of
  the victim of its line, and with the fix removed the slice checker's
  assertion `a_park_head_linked` fails on it (row r03), as does the victim
  lookup check of `trk_unit` (row r02). The fault of DR-24 leaves the data
  at the ports right and is caught only by the slice bench's check at stage
  P. m16 and m18 are waived as equivalent, each with a formal proof
  (`dv/mutants/eqy/run ID`, Yosys equivalence passes). The proof of m18
  replaces the RAM wrappers of the AXI master with shells whose read data
  both builds share.
  `eyd_xbar.sv` is not an enabled unit, because its test needs a top-level
  build in each copy. m13 was run by hand and is killed by `mesi_random`.
- The slice misses 333 MHz at the slow corner at Sets=2048 (`make
  synth-2048`, commit a15d153, WNS -1,600.2 ps, 2,880 failing ends). Every
  failing end is in stage W, whose worst path ends at a data array macro's
  write enable, because one bank enable, write enable and address drive
  the 120 macros of a bank (`syn/README.rst`
  section 7.2, group 6). The tag and RRIP address fanout of the earlier
  run (-5,219.9 ps, commit 195b9a7) is fixed by per-row address registers,
  and at Sets=256 `make synth-256` of commit 430b625 meets timing with
  71.2 ps of slack. The read holds of the tag pipeline and data array
  (commit a0fb7aa) were not synthesized at Sets=256. The line
  buffer, the tracker payload and the AXI read line addresses sit in macros;
  `make area` counts 1,104,564 unoptimized generic gates and 38,725
  flip-flops in a Sets=256 slice, down from 1,238,644 and 79,457 (see `syn/README.rst`).
- `make pnr` does not pass. It lays out the Sets=256 slice unit by unit
  (`syn/README.rst` section 8). The first runs took the clock at the `clk`
  port with no latency, so an input path with little logic to a register
  (50 ps minimum delay) missed hold by about the block's clock insertion
  delay, hold repair reached its maximum buffer count and both units
  stopped in the flow's cts step. The data array (`make pnr-data_array`,
  commit 66abd87, clock at the RAM macros about 936 ps after the port)
  also missed setup at its outputs (WNS -796.9 ps after repair) and was
  not run again. The port budgets are now measured from the clock at a
  flip-flop of the block, which follows the insertion delay at each
  corner (section 8.2.1). With them the AXI master
  (`make pnr-axi_master`, commit 66abd87) passes cts with 159 hold
  buffers and global routing without overflow, and the flow's metrics
  after global routing show no negative setup or hold slack, but its
  detailed routing did not finish in the time, so there is no routed-net
  count, DRC count or final slack and the target has not passed. The tracker
  file (84,730 cells of its own) and the writeback buffer (41,405) are
  over the 40,000 cells of one layout and need reduced sizes, which are
  not built. The other units were not laid out.
- `make test` on 2 cores is not measured on an idle machine. `bash .ci/run`
  on a clean clone of 9babf62 (before coverage and formal joined CI), held
  to 2 cores with `taskset` while other builds kept the 8-core machine at a
  load average of 20 to 30, took 129 minutes wall and 4,493 CPU-seconds,
  past the 120-minute limit. Those two cores were shared, so the figure is
  an upper bound; from its CPU time a run on 2 idle cores would take about
  40 minutes, and the coverage and formal tests added since then raise the
  CPU time (see the measured results). A mutant that runs into its 1,500 s
  wall-clock limit (build and run) counts as not killed, so a heavily loaded
  machine can fail the `mutants` test on time alone, as rows m04, m05 and
  m11 did once before the mutant copies started from the tree's builds.
- Inv-Set data beyond 16 lines in one recall, which only a misbehaving agent
  sends, is dropped with ERR_UNEXPECTED, and a misbehaving agent can write
  any line of the recalled set this way.
- When an agent is fenced while one of its own requests is in flight, the
  reference model stops checking the outcome on that line, because either
  outcome is allowed, and checks only that the request gets at most one
  response. In the egress timeout tests the testbench learns of the fence
  from the first error response to the fenced agent. In
  `egress_timeout_programmed` and `dr22_slow_drain` at seed 1 every error
  response answered such a request, so only that count is checked for them.
  At the end of a test the model accepts a missing error response to a
  fenced agent, because its egress may drop one that finds the queue full.
- A GetS to a line whose owner is being fenced is accepted with either
  outcome of the specification (poisoned Data(S) or Data(E)) if it arrived
  before the testbench took the fence as in force, that is eight cycles
  after the testbench set the fence or saw it in FENCE.FENCED or in an error
  response. A GetS that waited behind
  another transaction on the line is thereby also allowed Data(S), although
  the block orders it after the fence.
- Error counters are exact, but log records are not all kept: each source
  holds one record at a time, so a source with a second event before its
  first record has left loses the second record (with the log overflow bit
  set) even while the log has room.
- `make gls` fails on the ASAP7 netlist of `make synth-256` (commit
  66abd87). The netlist leaves reset with every control output known, but
  in the eviction step x from the unreset per-tracker flags of the AXI
  master's fill dispatch reaches `rsp_valid` and `dma_rsp_valid`
  (`syn/README.rst` section 9.1). The generic netlist of `make gls-netlist`
  passes. Commit 395f643 resets those flags, but no netlist of it or of a
  later commit has been synthesized and simulated, so `make gls` has not
  been run on the current RTL.
- The tracker proofs of `make formal` read a copy of the package with 8
  trackers, because the tracker count is a package constant. In CI the
  tracker file's same-line order and naming are a bounded check of 10 steps
  (with victims and unlimited requests), and its wake and completion bounds
  (`chain_bound`, `cmpl_bound`, `rsp_bound`, `life_bound`) are checked only
  by the Verilator run `formal_sva`, because they cannot fail within 10
  steps. The unbounded
  order proof (`make formal-unbounded`, two requests without victims,
  79 s on the final tree) is outside CI, because its run time ranged from
  30 s to over 600 s (no result) between netlists that differ only in logic
  it does not use. The FIFO is proved
  at depths 2 to 4 only, and the protocol table under the pipeline
  assumptions listed in `dv/formal/README.rst`.
- The protocol model with two lines runs without DMA; IM_D_I, Inv-Set, flush
  and release are not modelled (see `doc/protocol_model.rst`).
- `maint_all_cycles_full` builds a second testbench binary with 2,048 sets
  (`build/dv/obj_full`) and is not run by CI.
- Both streaming figures are exactly 0.500 lines per cycle; what bounds them
  was not analysed.
