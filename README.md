# Eurydome-LLC

`eyd_llc` is the coherent home node of an edge-inference SoC memory tile: an
8 MiB, 16-way, four-slice inclusive last-level cache and directory for twelve
coherent agents (cores 0 to 7, accelerators 8 to 11) and four DMA ports. Each
slice has 64 trackers, 48 outstanding memory reads, SECDED on tags and data
and an AXI4 master toward one DDR channel. One APB4 port serves the registers.
The home contains agents that send malformed, stale or unexpected messages or
stop answering.

This tree is not yet release 1.0. Its features are built and `make test`
passes, but no layout block of the current RTL has passed the layout check
(one block of nine passed on an earlier commit), `owner_data_before_fence`
and `fence_release_random` fail, and one case of data loss after a
double-bit tag error is known (see Known issues).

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
| `dv/gls` | gate-level testbench of one slice |
| `mk` | make fragments of the tests and flows, build helpers |
| `syn`, `syn/pnr` | elaboration check, synthesis and layout setup |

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
and each build's time. `mesi_random` also runs at seeds 2, 3, 5 and 7, and
`rogue_agents` at seeds 2 to 5 and 52, each seed reported as a test of its
own (`mesi_random_s7`, `rogue_agents_s52`). Single runs:

| Command | Purpose |
| --- | --- |
| `make lint` | Verilator and slang lint of the shipped builds |
| `make elab` | Yosys elaboration check |
| `make test TEST=mesi_random SEED=7` | one test with one seed |
| `make test TEST=rogue_agents SEED=3` | two agents that inject bad traffic beside the conforming ones |
| `make test TEST=dma_modes` | coherent and software-flushed DMA |
| `make coverage` | every simulation test, then the coverage check |
| `make model` | rumur protocol and pipeline models (outside CI) |
| `make formal` | SymbiYosys proofs, the same as the test `formal` |
| `make formal-unbounded` | unbounded tracker order proof (outside CI) |
| `make run-mutants` | the mutants of the enabled units and the fix removals |
| `make test-plan` | every test with the build it needs |
| `make synth` | `synth-256`, `synth-2048` (one slice) and `synth-top` (top-level logic, slices as black boxes) on ASAP7 (outside CI) |
| `make area` | generic gate count per unit of one slice (outside CI) |
| `make pnr` | layout of one Sets=256 slice block by block on ASAP7 (outside CI) |
| `make gls` | the netlist of `make synth-256` in Icarus from an unknown start, with one slice test (outside CI) |

A top-level test run with `EYD_REF_TRACE=file` in its environment writes
every call into the reference model to that file. `dv/ref/eyd_ref_replay.c`,
compiled with `dv/ref/eyd_ref.c`, replays such a trace without the
simulator, which helps to decide whether a model mismatch comes from the
model, for example by rebuilding the replay with another `MAX_HYP`.

### Build reuse

The Verilator runtime objects are compiled once per run (`mk/vl_make`),
`mk/verilate` keeps every Verilator output whose text did not change so that
a rebuild compiles only the C++ that an edit touched, and a mutant copy
starts from the tree's own build of its test binary. The whole-block
testbench, `top_llc` and the tracker bench are verilated with
`--unroll-count 16`, because the 64-tracker loops of `eyd_trk_chk` otherwise
unroll into most of their C++. The summary of `dv/run_tests` gives the wall
and CPU seconds of every build and test.

### Coverage

Every simulation build counts Verilator line and branch points of the RTL
under `rtl/` (the checkers in `rtl/check` and the testbenches are switched
off by `dv/cov/coverage.vlt`) and the cover points of the bound cover
modules. The test `coverage` runs after every other test, drops the instance
path so that a source line counts once over all instances and builds, removes
the ranges listed with their reasons in `dv/cov/exclusions.tsv` and merges the
runs. It passes with 90% or more of the line and branch points and every
`cover property` of `rtl/check` hit. The cover points are the requirements'
corner cases and the cells of the transient-state table
(`rtl/check/eyd_pipe_p_cov.sv`, `rtl/check/eyd_pipe_wd_cov.sv`) and five
points of the arbiter, slice and tag pipeline checkers. `make coverage`
writes the report to `build/cov/report` (`files.txt` per RTL file, and
annotated sources with unhit lines marked `%000000`).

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
| Completion or slotted fill in a set with an unreadable directory way: owner Data or merged DMA line to memory, set recall, request run again (`doc/interface.rst`, Set Recall) | built | `slice_proto_err_port3`, `slice_cpl_tag_double`, `slice_cpl_tag_double_peer`, `slice_flush_tag_double`, `slice_merge_tag_double_peer`, `slice_fill_tag_double`, `slice_fill_tag_double_dma` |
| Ingress, egress, crossbar, DMA ports, registers, error log | built | `top_ingress`, `top_egress`, `top_xbar`, `top_dma`, `top_regs` |
| Exact per-class error counters | built | `top_regs`, `top_ingress`, `error_burst_all_ports` |
| Duplicate requests, decided by the header cycle against the last beat of the live request's final message (`doc/interface.rst`, Duplicate Requests) | built | `top_xbar`, the `duplicate` group (`duplicate_*`, `gets_one_cycle_after_data`, `getm_one_cycle_after_put_ack`), `duplicate_gets_*` of the containment group, `dr15_duplicate_request`, `rogue_agents` (seeds 2 to 5 and 52 in CI, further seeds by hand) |
| Whole block `eyd_llc` | random and directed traffic pass | `top_llc`, `top_llc_traffic`, `mesi_random`, `dma_modes`, `rogue_agents` and the other tests of `dv/tests` |
| Fence release, which waits until no request of a released agent waits in the block and its egress queues are empty | built | `release_queued_response`, `release_queued_request`, `dr04_fence_release_first_access`, `fence_release_keeps_other_fenced`, assertion `a_release_idle` |
| Timeouts, fences and egress drain at the top level | built | `fwd_timeout_silent_owner`, `inv_timeout_silent_sharer`, `fenced_agent_messages`, `egress_*`, `dr18` to `dr22` |
| Array errors through the ports (tag and data RAM models flipped by the testbench) | built | `ecc_*`, `dr23_tag_error_dirty_reread` |
| Maintenance, directory read, partitions, quotas, registers and reset at the top level | built | `maint_*`, `dir_read_compare`, `part_way_masks`, `src_quota_parts`, `regs_reset_access`, `err_log_irq`, `reset_all_traffic` |
| Mixed traffic beside range maintenance, partition mask changes, a fence and release under DMA writes, patrol scrub with injected errors, stalls on every output, and all of these at once | built | the `mix` group (`mix_maint_range_traffic`, `mix_part_masks_traffic`, `mix_fence_release_dma`, `mix_scrub_inject_traffic`, `mix_backpressure_all`, `mix_all_at_once`) |
| Reference model, L2 agent, DMA master, AXI memory model, RAM error injection | built | `ref_model_selftest` |
| Rogue agent modes of the L2 agent model | built | `rogue_agents` |

## Measured results

Each figure below was measured by the make target and at the commit given
where it is recorded, with SEED=1 and 256 sets per slice unless stated.
Targets are the requirements' figures. Synthesis figures are of the mapped
netlist at the slow corner (WC), before placement, wires or clock tree.
`syn/README.rst` gives the synthesis and layout results per unit,
`dv/formal/README.rst` the proofs, `dv/mutants/README.rst` the mutant table
and `doc/protocol_model.rst` the model runs.

| Measurement | Target | Measured | Make target | Commit |
| --- | --- | --- | --- | --- |
| Unloaded GetS hit, header to first data beat at the ports | 12 cycles | 11 cycles | `make test TEST=perf_hit_latency` | d818370 |
| Random GetS hits, eight agents | 0.45 lines/cycle/slice | 0.955 | `make test TEST=perf_hit_throughput` | d818370 |
| Streaming misses, 80-cycle memory, cold private caches | 0.4 lines/cycle/slice | 0.500 | `make test TEST=perf_stream_miss` | d818370 |
| Streaming misses, 80-cycle memory, warm private caches | 0.4 lines/cycle/slice | 0.500 | `make test TEST=perf_stream_warm` | d818370 |
| Streaming misses, 80-cycle memory, every victim dirty | 0.4 lines/cycle/slice | 0.500, 1,500 dirty writebacks in 3,000 cycles, at most 41 writes awaiting a response | `make test TEST=perf_stream_dirty` | d818370 |
| Two rogue agents, longest conforming request | 4,000 cycles | 1,142 cycles, every injected fault class logged | `make test TEST=rogue_agents SEED=3` | d818370 |
| Slice at 333 MHz, WC, Sets=2048 | no negative slack | WNS +219.2 ps, TNS 0, 0 failing ends of 76,287, 414,360 std cells, 50,868.2 um2, 509 macros | `make synth-2048` | 4b5af79 |
| Slice at 333 MHz, WC, Sets=256 | no negative slack | WNS +158.0 ps, TNS 0, 0 failing ends of 48,935, 364,806 std cells, 46,297.3 um2, 89 macros | `make synth-256` | 4b5af79 |
| Top-level logic at 333 MHz, WC, slices as black boxes | no negative slack | WNS +92.3 ps, TNS 0, 0 failing ends, 807,440 std cells, 107,985.6 um2, 76 macros | `make synth-top` | a0bcc91 |
| Layout of one Sets=256 slice, nine blocks, WC and BC | every net routed, no DRC violation, no negative slack | `arb_maint` passes (22,338 nets routed, 0 DRC, setup +501.6 ps WC, hold +12.8 ps BC), the other eight blocks did not finish (known issues) | `make pnr-arb_maint` and the other `pnr-<block>` | 1125b62 |
| Layout of `tag_pipe`, `out_err` and `trk_file`, WC and BC | every net routed, no DRC violation, no negative slack | not finished, all three stopped in detailed routing, no block at the layout check, hold -30.0 ps (`tag_pipe`) and -5.4 ps (`trk_file`) after global routing (known issues) | `make pnr-tag_pipe`, `make pnr-out_err`, `make pnr-trk_file` | a0bcc91 |
| Netlist of `make synth-256` from X in Icarus | leaves reset with known outputs, test passes | passes | `make gls` | 4b5af79 |
| Generic gates per slice at Sets=256, hierarchy kept | none stated | 763,197 (tracker file 251,136, writeback buffer 101,539) | `make area` | 847543c |
| Protocol model, 3 agents, 2 lines, fence release | each run within 5 min | passes, 474,031 states, 52 s | `make model` | 8a45efa |
| Pipeline model, stages A to O | within 5 min | passes, 1,874,623 states, 187 s | `make model` | 8a45efa |
| Tracker completion bound, two agents (6-tracker package copy) | proved | 40-step BMC of the 32-cycle life bound passes | `make formal` | c30f5d5 |
| Tracker same-line order, with a victim, a timeout and a replay | proved | 20-step BMC passes, its cover reaches the meeting in step 16 | `make formal` | c30f5d5 |
| `mesi_random`, `rogue_agents`, `dma_modes` and `reset_mid_traffic` on seeds 2001 to 2200 | every run passes | 200 of 200 each | `make test TEST=<test> SEED=<seed>` | c30f5d5 |
| Mutants in CI | 30, at most 2 waived | 28 killed, 2 waived with equivalence proofs, fix removals r01 to r05 killed | `make test TEST=mutants` | 7560873 |
| RTL line points, with the exclusions of `dv/cov/exclusions.tsv` | 90% | 99.1% (788/795) | `make test` (test `coverage`) | 7560873 |
| RTL branch points, with the exclusions | 90% | 98.3% (1,223/1,244) | `make test` (test `coverage`) | 7560873 |
| Cover points of `rtl/check` hit | all | 31 of 31 | `make test` (test `coverage`) | 7560873 |
| `make test`, clean clone, empty HOME, 8 job slots | about 30 minutes on 8 cores | 1,190 s wall, 8,166 CPU-seconds, 197 passed, 0 failed, 3 known failures, beside a Sets=2048 synthesis run | `bash .ci/run` | 7560873 |
| `make test` on 2 cores, clean clone, empty HOME | within the 120-minute CI limit | 4,482 s wall, 8,584 CPU-seconds, 163 passed, 0 failed, `taskset -c 6,7` and `JOBS=2`, while other jobs ran on cores 0 to 5 | `bash .ci/run` | 5113da9 |

## Known issues

Every item below is a test that fails, a target that is not met or a
sign-off check without a result on the current RTL, with its reason. The
failing tests are those of `dv/known_failures.txt`.

- `make pnr` does not pass. No block of commit a0bcc91 has reached the
  layout check `syn/pnr/pnr_check.py`, and of the earlier runs of 1125b62
  only `arb_maint` (arbiter, maintenance sequencer, lost-line table)
  passed it, on RTL that has changed since (`syn/README.rst` sections 8.5
  and 8.6). The state of each block, at WC for setup and BC for hold, is
  this:
  - `out_err` (a0bcc91, 21,359 cells): stopped at 16:27 UTC at 50 % of
    the first detailed route iteration with 913 violations open, global
    route setup +886.7 ps, hold +8.5 ps.
  - `tag_pipe` (a0bcc91, 25,663 cells, 30 macros): stopped at 16:27 UTC at
    10 % of the first detailed route iteration, global route setup
    +1,053.5 ps and hold -30.0 ps at 27 tag macro write data pins, which
    the hold repair had brought to +0.03 ps before the incremental route.
  - `trk_file` (a0bcc91, 8 trackers, 27,584 cells): stopped at 16:27 UTC
    at the start of detailed routing, global route setup +582.0 ps and
    hold -5.4 ps at 8 line buffer macro write data pins. The run of
    1125b62 was stopped in detailed routing with 3,476 violations open.
  - `wb_buf` (1125b62, 24 entries, 29,413 cells): stopped for memory at the
    start of detailed routing, setup +908.7 ps, hold -0.8 ps at six macro
    data pins.
  - `axi_master`: an earlier run passed cts (setup +415 ps, hold -15.8 ps),
    and its detailed route of the run before that left 7,779 violations
    after iteration 0.
  - `pipe_wd`: earlier runs reached global routing without a report.
  - `data_array`: has not passed cts. The macro clock pins see the clock up
    to 1.14 ns later than the flip-flops, and hold misses by 664 ps at the
    macro data pins.
  - `pipe_p`: its floorplan missed setup by 74 ps at 871 `prod_entries`
    outputs, on the set bypass from stage P back into the tag pipeline,
    which the two 600 ps port budgets cut in two. That needs a change of
    the partition or the RTL, which was not made.
- The top-level synthesis and the layout figures are of commit a0bcc91.
  The slice RTL changed after it (arbiter grant order, completion and fill
  restart on an unreadable directory way, lost-line clear rule) and the top
  RTL in style only. Of the final RTL (4b5af79, the same as the tree's)
  `make synth-256`, `make synth-2048` and `make gls` have been run.
- `make test` has not been timed on an idle machine, and on 2 cores only
  for commit 5113da9. The clean-clone run of 7560873 on 8 job slots took
  1,190 s beside a synthesis run.
- `owner_data_before_fence` fails on two counts. An owner answers a
  Fwd-GetS with dirty Data, and a FENCE_SET write for that owner ends its
  access phase at the clock edge at which the last Data beat is taken on
  `rsp_in`. The block drops that Data, completes the GetS as after a
  timeout with a poisoned Data(S) from the LLC copy and logs ERR_UNEXPECTED
  with the Data opcode. The write takes effect at that edge
  (`doc/registers.rst`, APB4 Port, Timing), so the Data came from an
  unfenced agent, and the interface specification (Fences) gives no window
  in which such an answer may be dropped. Data taken one edge or more before the
  write's edge is used. Data taken one edge after it is dropped as it should
  be, but it is logged as ERR_UNEXPECTED, where the specification (Fences)
  says that the responses of a fenced agent are dropped with ERR_FENCED.
  Either the block or the specification must change.
- `fence_release_random` fails with SEED=1, 3 and 5 and passes with SEED=2
  and 4 (`make test TEST=fence_release_random SEED=n`, 41 s to 54 s of wall
  time each on the shared machine). Every failure is the case of
  `owner_data_before_fence` for Data of the fenced agent 8. With SEED=3 the
  DMA read data of line 0x200800 is poisoned where the model expects the
  agent's data, and with SEED=1 and 5 the error log holds ERR_UNEXPECTED for
  Data of agent 8 (syndromes 0xc121 and 0x8321). It runs in `make test` at
  SEED=1 as a known failure.
- `mix_backpressure_all` fails at SEED=1 with a model limit: under stalls on
  every output plane and AXI channel, the reference model needs more than
  its 512 closure states for the Data of line 0x4a0300 at cycle 1,511. A
  run ends at its first model limit, because the model cannot judge the rest
  of it. The test passed on the earlier model, which dropped orders at its
  limits without failing, so whether the model or the block is wrong has not
  been decided.
- A completion that finds its owner's copy lost (no Data, the line was E
  or M) on a readable way of a set with an unreadable way cannot record d
  and p, because the set keeps its old copy until the recall, and the
  recall may write the older LLC copy back unpoisoned. This was found by
  reading `eyd_proto_cpl` and has no test.
- The wake queue of the tracker file (`eyd_trk_wake`) always offers a
  completion ahead of a replay, without ageing, so a parked request can wait
  as long as completions keep arriving. No test shows a replay held long
  enough to matter, and the longest conforming request of `rogue_agents`
  stays at 1,142 cycles. This was found by reading and has no test.
- `dma_modes` with SEED=3118 and LENGTH=16, run by hand, fails its end
  check: the reference model still expects a memory write of line
  0x0000200400 (S, sharers 0 and 3, dirty) that the block never issued.
  The model had dropped 7,054,979 orders at its limit of 8,192 open orders
  on one line by then, and it can refuse a legal trace after such drops, so
  whether the model or the design is wrong has not been decided. The same
  test passed with SEED=3112 and LENGTH=16 after 7,244,864 drops, and with
  shorter runs. These runs used the model of commit a0bcc91, which dropped
  orders at its limit. The model now fails a run that reaches its limit,
  and this seed has not been run on it.

### Limits of the checks

- The tracker completion bound of 32 cycles is proved only by a 40-step BMC
  on a 6-tracker package copy with short waits and at most three requests.
  With 64 trackers, the same waits and unlimited requests, a Verilator run
  of the harness by hand saw lives of 32 and 33 cycles, so the bound holds
  only within the proof's budget. The per-step bounds (`chain_bound`,
  `cmpl_bound`, `rsp_bound`) and the bound with the default waits are
  checked only by the Verilator run `formal_sva` (`dv/formal/README.rst`).
- The unbounded same-line order proof (`make formal-unbounded`, two
  requests, no victims) runs outside CI, because its run time is not
  predictable. The order proof in CI is a 20-step BMC.
- The reference model keeps at most 8,192 orders per line and 512 states
  per closure, and a call that would drop one fails with "model limit". A
  closure serves unseen at most two requests other than DMA lines ahead of
  the message it explains. A trace that needs more is refused as a
  mismatch, not reported as a limit.
- The model takes an eviction as an explanation only in a set recall,
  while a maintenance command of the slice runs, or when it has met more
  lines of the set since the start than the smallest way mask written to
  PART_WAYS allows. A line installed after the write of a whole-cache
  command and then reached by it is therefore checked as an eviction. It learns the masks from the
  testbench's register writes, so a test that writes PART_WAYS by another
  path must tell it. A set that once held many lines therefore stays open
  to evictions.
- A test hands a FENCE_SET write to the model at the falling edge after
  the write's access phase, in an order against the port events of that
  edge that the simulator picks. In the runs seen here the events taken at
  the write's edge reach the model first, as the specification orders them,
  but nothing in the testbench enforces it.
- The reference model checks the outcome of a fenced agent's request in
  flight only when the request still waited for answers or its fill as the
  testbench took the fence as in force. Otherwise it checks that the request
  gets at most one response, because the specification allows either
  outcome there.
- No test shows a fence release that must wait for a request held in an
  ingress queue or a crossbar register. `release_queued_request` passes with
  and without that wait.
- `mix_fence_release_dma` stops the fenced agent from answering forwards
  16 cycles before its fence is written. An answer taken while a fence comes
  into force may be used or dropped (the tracker then completes from the
  fence, and a run with SEED=12 also logged ERR_UNEXPECTED), and the reference
  model keeps only the outcome of the order in which it saw the answer and
  the fence, so the test keeps out of that window.
- The protocol model never runs fence release together with DMA, a third
  request or a set recall, because those runs exceed or come close to the
  five-minute limit of a model run (`doc/protocol_model.rst`).
- The multi-row data array of Sets=2048 in its macro form has run only in
  testbenches built by hand, which are not make targets (`syn/README.rst`
  section 4). The slice tests that flip bits in the tag RAM model
  (`slice_set_recall_data`, `slice_set_recall_foreign`,
  `slice_proto_err_port3`, `slice_cpl_tag_double`,
  `slice_cpl_tag_double_peer`, `slice_flush_tag_double`,
  `slice_merge_tag_double_peer`, `slice_fill_tag_double`,
  `slice_fill_tag_double_dma`) do not run on the macro build of the slice
  testbench.
- The carved synthesis netlist is compared with the flat elaboration
  structurally only, without a formal equivalence check.
- Each layout block is timed alone against port budgets, and the assembled
  slice has no timing run (`syn/README.rst` section 8.4).
- A completion in a set with an unreadable directory way that finds the
  recall queue full or no writeback entry free parks and runs again as a
  completion. A fill whose own way is unreadable and that finds the recall
  queue full restarts its request at once, and the request asks for the
  recall again. No test reaches these cases. The tracker harness of
  `make formal` and `formal_sva` never issues the restart action
  (`TRK_RESTART`), so the order and bound proofs do not cover it.
