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
(APB map, also `sw/eyd_llc_regs.h`). `doc/architecture.rst` describes the
microarchitecture, `doc/design_review.rst` the review findings and their
tests, and `doc/protocol_model.rst` the protocol and pipeline model checks.
The RTL is in `rtl/` with one `.f` file list per shipped build, the
testbenches, reference model, models, proofs and mutants in `dv/`, and the
synthesis and layout setup in `syn/`.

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

## Use

`make test` is the CI command. It runs Verilator `-Wall` and slang lint on
every shipped build (`eyd_llc`, and `eyd_slice` at 2,048 and 256 sets), the
Yosys elaboration check (no latch, combinational loop, undriven or multiply
driven net) and every registered test, and ends with `N passed, N failed`.
Tests in `dv/known_failures.txt` still run and are reported apart. Builds,
tests and C++ compiles share `JOBS` make job slots (default the number of
cores), and logs go to `build/logs/`. `mesi_random` also runs at seeds 2, 3,
5 and 7, `rogue_agents` at seeds 2 to 5 and 52, `fence_active_random` at 2 and
3 and `fence_stalled_random` at 2, each as a test of its own
(`mesi_random_s7`). The main commands are listed below.

| Command | Purpose |
| --- | --- |
| `make lint`, `make elab` | lint of the shipped builds, Yosys elaboration check |
| `make test TEST=mesi_random SEED=7` | one test with one seed (default SEED=1) |
| `make test TEST=rogue_agents SEED=3` | two agents that inject bad traffic beside the conforming ones |
| `make test TEST=dma_modes` | coherent and software-flushed DMA |
| `make test-plan` | every test with the build it needs |
| `make coverage` | every simulation test, then the coverage check (report in `build/cov/report`) |
| `make formal` | SymbiYosys proofs, the same as the test `formal` |
| `make run-mutants` | the mutants of the enabled units and the fix removals |
| `make model` | rumur protocol and pipeline models (outside CI) |
| `make formal-unbounded` | unbounded tracker order proof (outside CI) |
| `make synth`, `make synth-256`, `make synth-2048`, `make synth-top` | ASAP7 synthesis of one slice and of the top-level logic (outside CI) |
| `make area` | generic gate count per unit of one slice (outside CI) |
| `make pnr`, `make pnr-<block>`, `make pnr-status` | layout of one Sets=256 slice block by block on ASAP7, and the last verdict of each block with whether its block netlist or flow settings changed since (outside CI) |
| `make pnr-budgets` | the port budgets of the layout blocks, balanced on the flow's synthesis of every block (outside CI) |
| `make gls` | the netlist of `make synth-256` in Icarus from an unknown start (outside CI) |

`make pnr` lays out one Sets=256 slice from one config and SDC, unit by unit
in nine blocks, the slice module's own logic (`glue`) among them. The
tracker file block is cut from a slice with 8 trackers and the writeback
buffer block from one with 24 entries (`syn/README.rst`, Layout). The two
blocks on every net between blocks share the 3 ns cycle, by port budgets
that sum to the period and leave the sender and the receivers of each net
the same worst slack on the synthesized blocks. `make pnr` lays out every
block and fails unless each has a valid pass; `tag_p` runs on two threads
and takes about 21 GB.

The test `coverage` runs after every other test and passes with 90 % or more
of the Verilator line and branch points of `rtl/` and every `cover property`
of `rtl/check` hit. The exclusions, each with its reason, are in
`dv/cov/exclusions.tsv`. A top-level run with `EYD_REF_TRACE=file` in its
environment writes every call into the reference model to that file, and
`dv/ref/eyd_ref_replay.c` replays it without the simulator, and can be
rebuilt with other limits (`MAX_HYP`, `MAX_STATES`).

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
| Tracker file with replay ageing, line buffer RAM with parity, tracker payload RAM | built | `trk_unit`, `trk_unit_macro`, `trk_unit_replay_age`, `formal`, `formal_sva`, `slice_lb_owner_parity`, `slice_lb_victim_parity` |
| Data array, writeback buffer, lost-line table, AXI master, fill path with fill buffer parity | built | `mem_*` (`mem_fb_parity`, `mem_fb_late_parity`, `mem_set_drop`, `mem_rd_err_beat`, `mem_exokay`), `slice_fb_late_parity` |
| Arbiter, tag pipeline, victim choice, stages P to O, slice top | built | `slice_*` and their `_macro` builds, `slice_cfg_reset` |
| Victim writeback after the recall, set recall data to memory | built | `slice_victim_recall_wb`, `slice_set_recall_data`, `victim_dirty_s_two_acks` |
| Completion or fill in a set with an unreadable directory way (`doc/interface.rst`, Set Recall) | built | `slice_proto_err_port3`, `slice_cpl_tag_double`, `slice_cpl_tag_double_peer`, `slice_flush_tag_double`, `slice_merge_tag_double_peer`, `slice_fill_tag_double`, `slice_fill_tag_double_dma`, `slice_fill_tag_double_peer`, `slice_fill_tag_double_wb_full`, `slice_lost_tag_double_peer`, `slice_cpl_park_recall`, `slice_cpl_park_wb`, `slice_fill_restart_recall` |
| Ingress, egress, crossbar, DMA ports, registers, error log | built | `top_ingress`, `top_egress`, `top_xbar`, `top_dma`, `top_regs` |
| Exact per-class error counters | built | `top_regs`, `top_ingress`, `error_burst_all_ports` |
| Error log record of each class at the ports (class, source, slice, address, syndrome, first-error capture, status, counter, interrupt and mask) | built | the `errlog` group (`errlog_*`) |
| Duplicate requests (`doc/interface.rst`, Duplicate Requests) | built | `top_xbar`, the `duplicate` group (`duplicate_*`, `gets_one_cycle_after_data`, `getm_one_cycle_after_put_ack`), `duplicate_gets_*` of the containment group, `dr15_duplicate_request`, `rogue_agents` (seeds 2 to 5 and 52 in CI, further seeds by hand) |
| Whole block `eyd_llc` | random and directed traffic pass | `top_llc`, `top_llc_traffic`, `mesi_random`, `dma_modes`, `rogue_agents` and the other tests of `dv/tests` |
| Fence release, also of an agent reset in the middle of a message (`doc/interface.rst`, Fences) | built | `release_queued_response`, `release_request_behind_full_slice`, `release_reset_mid_request`, `dr04_fence_release_first_access`, `fence_release_keeps_other_fenced`, `top_llc_fence`, assertion `a_release_idle` |
| Timeouts, fences with their answer window, and egress drain at the top level | built | `fwd_timeout_silent_owner`, `inv_timeout_silent_sharer`, `fenced_agent_messages`, `owner_data_before_fence`, `fence_answer_*`, `fence_release_random`, `fence_rsp_under_load`, `fence_getm_rsp_under_load`, `fence_active_random` (seeds 1 to 3), `fence_stalled_random` (seeds 1 and 2), `fence_gets_behind_miss`, `egress_*`, `dr18` to `dr22`, `timer_start_rsp_stall`, `timer_start_fwd_hold` |
| Array errors through the ports (tag and data RAM models flipped by the testbench) | built | `ecc_*`, `dr23_tag_error_dirty_reread` |
| Maintenance, directory read, partitions, quotas, registers and reset at the top level | built | `maint_*`, `dir_read_compare`, `part_way_masks`, `src_quota_parts`, `regs_reset_access`, `err_log_irq`, `reset_all_traffic` |
| Mixed traffic beside range maintenance, partition mask changes, a fence and release under DMA writes, patrol scrub with injected errors, stalls on every output, and all of these at once | built | the `mix` group (`mix_maint_range_traffic`, `mix_part_masks_traffic`, `mix_fence_release_dma`, `mix_scrub_inject_traffic`, `mix_backpressure_all`, `mix_all_at_once`) |
| Reference model, L2 agent, DMA master, AXI memory model, RAM error injection | built | `ref_model_selftest`, `dma_modes_s3118` |
| Rogue agent modes of the L2 agent model | built | `rogue_agents` |

## Measured results

Each figure below was measured by the make target and at the commit given,
with SEED=1 and 256 sets per slice unless stated. Targets are the
requirements' figures. Synthesis figures are of the mapped netlist at the
slow corner (WC), before placement. `syn/README.rst` gives the synthesis and
layout results per unit and block, `dv/formal/README.rst` the proofs,
`dv/mutants/README.rst` the mutant table and `doc/protocol_model.rst` the
model runs.

| Measurement | Target | Measured | Make target | Commit |
| --- | --- | --- | --- | --- |
| Unloaded GetS hit, header to first data beat at the ports | 12 cycles | 11 cycles | `make test TEST=perf_hit_latency` | d818370 |
| Random GetS hits, eight agents | 0.45 lines/cycle/slice | 0.955 | `make test TEST=perf_hit_throughput` | d818370 |
| Streaming misses, 80-cycle memory, cold private caches | 0.4 lines/cycle/slice | 0.500 | `make test TEST=perf_stream_miss` | d818370 |
| Streaming misses, 80-cycle memory, warm private caches | 0.4 lines/cycle/slice | 0.500 | `make test TEST=perf_stream_warm` | d818370 |
| Streaming misses, 80-cycle memory, every victim dirty | 0.4 lines/cycle/slice | 0.500, 1,500 dirty writebacks in 3,000 cycles, at most 41 writes awaiting a response | `make test TEST=perf_stream_dirty` | d818370 |
| Two rogue agents, longest conforming request, header handshake to last beat of the answer | 4,000 cycles | 1,140 cycles, every injected fault class logged | `make test TEST=rogue_agents SEED=3` | 16ab2ff |
| Slice at 333 MHz, WC, Sets=2048 | no negative slack | WNS +190.6 ps, 0 failing ends of 77,215, 433,387 std cells, 511 macros | `make synth-2048` | 1fe23fc |
| Slice at 333 MHz, WC, Sets=256 | no negative slack | WNS +197.5 ps, 0 failing ends of 49,863, 384,525 std cells, 91 macros | `make synth-256` | 0958294 |
| Top-level logic at 333 MHz, WC, slices as black boxes | no negative slack | WNS +137.3 ps, 0 failing ends, 797,116 std cells, 76 macros | `make synth-top` | 204e7b5 |
| Layout of one Sets=256 slice, nine blocks, WC and BC, port budgets summing to the period on every net between blocks | every net routed, no DRC violation, no negative slack | `glue` (WC setup +54.3 ps, BC hold +31.7 ps), `arb_maint` (+44.6 ps, +41.3 ps) and `out_err` (+63.0 ps, +34.1 ps) pass with 0 DRC against the balanced budgets, which leave every block at least 164.4 ps at its edge without wires (`make pnr-budgets`); the other six blocks have no finished layout against them (`syn/README.rst`, 8.6) | `make pnr-<block>`, `make pnr-status` | f25eca4 |
| Netlist of `make synth-256` from X in Icarus | known outputs from reset, test passes | passes | `make gls` | 1fe23fc |
| Protocol model, 3 agents, 2 lines, fence release | each run within 5 min | passes, 474,031 states, 52 s | `make model` | 8a45efa |
| Pipeline model, stages A to O | within 5 min | passes, 1,874,623 states, 187 s | `make model` | 8a45efa |
| Tracker wake queue order and waits (6-tracker package copy) | proved | unbounded (abc pdr) proof `wake_prove` passes | `make formal` | 3da96af |
| Tracker waits of the completion bound, two agents (6-tracker package copy) | proved | 24-step BMC `trk_bound` passes | `make formal` | 3da96af |
| Tracker life bound, two agents, two live requests (4-tracker package copy, 144 cycles) | proved | unbounded abc pdr `trk_life_parts` and 4-induction `trk_life` pass | `make formal` | 48fc6dd |
| Tracker same-line order, with a victim, a timeout and a replay | proved | 20-step BMC passes | `make formal` | c30f5d5 |
| `mesi_random`, `rogue_agents`, `dma_modes`, `reset_mid_traffic` on seeds 2001 to 2200 | every run passes | 200 of 200 each | `make test TEST=<test> SEED=<seed>` | c30f5d5 |
| Mutants | 30, at most 2 waived | 28 killed, 2 waived with equivalence proofs, fix removals r01 to r05 killed | `make test TEST=mutants` | eda9064 |
| RTL line and branch points, with the exclusions | 90 % | 99.3 % lines (833/839), 98.8 % branches (1,314/1,330) | `make test` (test `coverage`) | eda9064 |
| Cover points of `rtl/check` hit | all | 38 of 38 | `make test` (test `coverage`) | eda9064 |
| `make test`, clean clone, empty HOME, 6 job slots | about 30 minutes | 982 s wall, 6,272 CPU-s, 265 passed, 0 failed | `bash .ci/run` (`JOBS=6`) | 75357be |
| `make test`, clean clone, empty HOME, 6 job slots beside two layout runs | within the 120-minute CI limit | 1,596 s wall, 7,906 CPU-s, 265 passed, 0 failed | `bash .ci/run` (`JOBS=6`) | 53c86d2 |

## Known issues

Each item is a failing test, a missed target, a feature not built or a
weakness found without a test, with its reason. The failing tests are those
of `dv/known_failures.txt`. This tree is not release 1.0, because `make pnr`
has a valid pass for three of its nine blocks.

- `make pnr` does not pass. Of the nine blocks only `glue`, `arb_maint` and `out_err` have a layout against the balanced port budgets of `syn/pnr/budgets.txt`, and all three pass; `tag_p`, `pipe_wd`, `trk_file`, `wb_buf`, `axi_master` and `data_array` have not been run on them. The other layouts were made against the former net-by-net split and settings, which no longer hold: `arb_maint` failed WC setup by 39.5 ps there (it passes now) and `trk_file` by 9.8 ps on paths through the block that the split starved, and `tag_p` at commit 0958294 on two threads failed WC setup by 371.8 ps, BC setup by 27.4 ps and BC hold by 48.6 ps (53 max slew violations, 21.4 GB, 171 minutes). Its global route had no overflow and -81.6 ps after repair, so most of that miss arises in or after the detailed route, and the cause was not found. `data_array` failed detailed routing twice at 7fa0760 (`DRT-0255`) before the macro shift of `syn/pnr/macro_clock_side.tcl`, which has had no full run. Plain `make pnr` runs the nine blocks one after another, which takes many hours on this machine.
- The balanced budgets are timed on the synthesized blocks without wires, and the slice assembled from its laid out blocks has no timing run. Nets that Yosys numbers are due at half the period in `trk_file` and `wb_buf`, the fence bits of the configuration copy (`_0896_`) among them. `syn/pnr/budgets.py` is 645 lines, more than a thin script.
- The tracker life bound of `doc/interface.rst` (Tracker Progress) is proved at one small size only (4 trackers, two live requests, no victim, `dv/formal/README.rst`). In the random block tests the life checker holds every life to the bound at the longest waits the run has shown, because the waits derived from the testbench models give a bound above 2.7 x 10^8 cycles, and its waits have no term yet for *S*, the time a forward spends in the slice before its timer starts.
- In the first cycle with `rst_n` low, `m_axi_rready`, `m_axi_bready`, the valid outputs and `irq` still show their state before the reset (`doc/interface.rst`, Reset), so an R or B beat can be taken at the edge that resets the logic behind it. Only `req_ready`, `rsp_in_ready`, `dma_req_ready` and `pready` are gated by `rst_n` itself. The requirement that no port accepts a transfer while the logic behind it is in reset is therefore met at the AXI ready outputs only from that edge on, and no test drives an R or B beat in that cycle.
- Style findings of the last read of the RTL not applied: struct fields that are written and never read, and unreset row selects of the RAM wrappers.


### Limits of the checks

- The `errlog` tests leave open what the specification does not give: the source of array and AXI events, the slice of an event at an input port (checked only when SLICE_VALID is set), the address of an egress timeout and of a header that failed parity, and whether a failed repeated write counts as ERR_AXI_WRITE besides ERR_AXI_WRITE_LOST. ERR_BUF_PARITY cannot be reached through the ports and is shown only by the slice and memory unit tests.
- `fence_rsp_under_load` and `fence_getm_rsp_under_load` hold the error response to a request of a fenced agent that takes every beat to 4,000 cycles from its header, the bound that the specification gives for conforming agents, because it gives none for a refusal. Where the error log sets OVERFLOW, the records of single requests are checked only as at most one each, and ERR_COUNT between the bounds that the answers seen allow.
- The random tests hold every request of a conforming agent to 4,000 cycles from the handshake of its header to the last beat of its answer. DMA bursts and the requests of fenced or rogue agents are not held to a time limit, except that `fence_active_random` holds the error response to every request that an agent fenced by software sends while it takes every beat to the same 4,000 cycles, a bound that the specification does not state for this case.
- The offer bounds of a forward that waits at the top behind a copy for another agent (96 cycles, or `EGRESS_TIMEOUT` + 128 cycles, `doc/interface.rst`, Forward Timeout) are reasoned, and `timer_start_fwd_hold` measures one case.
- The tracker same-line order proof in CI is a 20-step BMC, and the unbounded order proof runs outside CI (`make formal-unbounded`).
- The life proof at 4 trackers rests on the unbounded pdr proof `trk_life_parts`, whose wall time has ranged from 165 s to 594 s on a loaded machine.
- The tracker proofs issue `TRK_RESTART` only with `RES_NONE` (the case of a full recall queue, which replays at once), and a restart that parks on its set is not driven.
- The reference model keeps at most 8,192 orders per line and 4,096 states per closure, and a run that reaches either fails with "model limit". A closure for the answer to a request keeps only the states in which that request still waits.
- The reference model fails a run in which an agent that is still fenced at its end was owed a response and never got it, unless the testbench's own drain count of that agent's `rsp_out` reached `EGRESS_TIMEOUT`, after which every response to it is excused until its release. A response lost before a release cannot be told apart from one the release discards, and only `fence_active_random` and the two `_under_load` tests fill the response queue of a fenced agent that keeps taking beats.
- The testbench holds the model's events for 25 cycles before each FENCE_SET write and hands the fence to the model ahead of the port events of the second edge after the write. A test must not call the model from another thread while such a write is on its way.
- Inside the fence window the model gives Data and Inv-Ack answers both outcomes, but takes an Inv-Set answer as used.
- The release bound (24 x Sets + 256 cycles) is measured only at Sets=256, and the ERR_DUPLICATE release cases pass on the tree before the release change too.
- The park of a completion on a readable way of a set with an unreadable way is shown only by `proto_table`.
- The park of a fenced requester's op that lost its head place to a victim tracker, ahead of its error answer, is shown only by the `proto_corner` cell `fenced_head_lost_parks`. `fence_active_random` at seed 1 reached it at the ports only with the egress timing before the response-plane repair, and no top-level test reaches it now.
- A fill on a readable way of a set with an unreadable way that finds no writeback entry free (`doc/interface.rst`, Set Recall) is driven in a slice only by `slice_fill_tag_double_wb_full`, a byte-masked DMA write whose fill is clean. A poisoned DMA merge dropped in this way is driven only by the `proto_table` cells, no directed test drops a fill made dirty by lost-line-table poison in this way, and no top-level test holds every writeback entry while such a fill arrives.
- The protocol model never runs fence release together with DMA, a third request or a set recall (`doc/protocol_model.rst`).
- `mem_set_drop` holds the write responses at the memory model until the recall's 16 reserved Inv-Set lines are in, and sends the 17th line in the cycle in which the SLVERR response is taken, so it meets its case at every seed (seeds 1 to 20 pass). It drives that case once per run and with the error event queue always ready, so an error response that waits behind a held drop record or a full event queue is not driven.
- The slice tests that flip line buffer bits have no macro build, and the Sets=2048 data array in macro form has run only in a testbench built by hand.
- The carved synthesis netlist is compared with the flat elaboration structurally, without a formal equivalence check.
- Each layout block is timed alone against port budgets. The budgets of the two sides of every net between blocks sum to the period (`budgets.py check`), and the blocks of the reduced slice find theirs by signal name. A layout verdict is keyed to its block netlist, its flow settings and its own port budgets, not to the flow installation or the report scripts.
