============================
Eurydome-LLC Design Review
============================

.. sectnum::

Findings
========

The microarchitecture was reviewed before design work by reviewers who had
only the requirements and the plan. Each finding below was shown with a
concrete failing case, and the plan was changed as the Fix column states.
Rows DR-18 to DR-23 record six further failing cases and the fixes taken
for them, rows DR-24 and DR-25 two faults that the pipeline model found
in the plan, and row DR-26 a fault of the release rule that the protocol
model found. Rows DR-27 to DR-41 are cases found after the review. The
specification that results is ``doc/interface.rst``, and the
microarchitecture is ``doc/architecture.rst``.

The last column names the tests and runs that cover each case. Every named
test is registered in ``make test`` (``make test-plan`` lists them), and each
passed in the ``bash .ci/run`` of commit d818370 (seed 1). A run outside CI
is named by its make target, and its result and commit are given in the
README. Where a named test cannot show the fault of its row, a run is not of
the current RTL, or no test covers the case, the row says so.

Review Table
============

The following table lists the findings.

.. list-table::
   :header-rows: 1
   :widths: 7 37 8 28 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - A tracker on line Y waits for Data from agent 8. Another tracker times
       out on agent 8 and fences it. Clearing bit 8 empties the first
       tracker's pending mask, so it completes normally and serves stale Y
       without poison. An egress-timeout fence, or a later request to a line
       that agent 8 owns, fails the same way.
     - high
     - A fence acts on every tracker waiting for the agent as that tracker's
       own timeout would. A line the fenced agent owns in E or M is completed
       from the LLC copy and poisoned, at once or when it is next used.
     - ``proto_table`` (fenced-owner cells), ``trk_unit``,
       ``dr01_two_forwards_silent_owner``, ``rogue_agents``
   * - DR-02
     - A coherent DMA write invalidates sharers 0 and 9. Rogue agent 9
       answers with Data carrying the right tracker ID, the pending mask takes
       it, and its bytes overwrite the DMA bytes in the line buffer and reach
       the LLC.
     - high
     - Each tracker names the one agent allowed to send Data. Sharers may
       only send Inv-Ack. Any other response is unexpected, dropped and
       logged.
     - ``trk_unit``, ``dr02_data_from_sharer``, ``rogue_agents``
   * - DR-03
     - A byte-masked DMA write hits way 3 and reads it. In the next slot a
       miss in the same set, whose partition allows only way 3, takes way 3
       and moves the unmerged data to the writeback buffer. The merged write
       then lands in the new line's way and the fill overwrites it, so the DMA
       write is lost. A scrub write-back racing a PutM fails the same way.
     - high
     - A merge write takes three slots: the read, an empty slot, the write.
     - ``proto_table`` (merge-write cells),
       ``dr03_masked_write_one_way_partition``, ``slice_dma_evict``,
       pipeline model (``make model``)
   * - DR-04
     - Agent 9 is fenced while it holds X in S. Core 0 takes X in M and
       writes it. Software releases agent 9, which still holds stale X. A
       request of agent 9 that completes after the release sweep also
       re-registers it as a sharer.
     - high
     - Release requires the agent to be reset with an empty cache. The sweep
       waits until no tracker names the agent. A fenced requester is left out
       of the directory and gets an error response.
     - ``proto_table`` (release cells), ``dr04_fence_release_first_access``
   * - DR-05
     - A dirty victim's write gets SLVERR and its entry is freed. A later miss
       reads the old line from memory with OKAY and serves it unpoisoned.
     - high
     - The writeback entry lives until OKAY. A failed write is repeated once
       with ``wuser`` poison. A second failure is logged as lost and raises
       the interrupt (see also DR-21).
     - ``dr05_write_slverr_reread``
   * - DR-06
     - An op stalls for three cycles on output backpressure. A write to its
       set, made after its tag read, falls out of a bypass that counts cycles.
       The op then writes back its old copy of the set and an M line returns
       to V.
     - high
     - Every directory and RRIP write is merged into each op that read the
       same set before it landed, whatever the op's stage or stall.
     - pipeline model (``make model``, with a cycle-counting variant that
       must fail), ``dr06_bypass_under_stall``, ``model_bypass_stall``,
       ``slice_stall``
   * - DR-07
     - B's GetS hits in S and its data leaves on the response plane. D's GetM
       sends Inv to B on the forward plane, which overtakes the data. B acks,
       D writes, and B then installs stale data in S.
     - high
     - An Inv that arrives while a GetS waits for data is acked at once. The
       data serves one load and the line ends in I (see DR-18 for a grant of
       E). This is an agent obligation of the interface.
     - protocol model, ``dr07_inv_overtakes_data``
   * - DR-08
     - A miss on X picks dirty V line Y, with no private copies, as victim.
       B's GetS on Y, one slot behind, misses and issues its read before Y's
       data reaches the writeback buffer. The read overtakes the write and B
       gets old Y.
     - high
     - The writeback entry and its address are recorded at the evicting op's
       stage P, and memory reads are checked against it from then on.
     - ``dr08_dirty_victim_reread``
   * - DR-09
     - Core A holds Y in M. A coherent DMA writes 16 bytes of Y. A's recalled
       Data overwrites the DMA bytes in the line buffer and the DMA write is
       lost.
     - high
     - Owner data is written only under the inverse of the DMA byte mask.
     - ``trk_unit``, ``proto_corner`` (masked DMA cells),
       ``dr09_masked_dma_to_m``
   * - DR-10
     - With the private caches full, each streamed line costs a miss slot, a
       fill slot and a Put slot, 1.2 slots per cycle at 0.4 lines per cycle,
       so the pipeline tops out at 0.33 lines per cycle.
     - high
     - Fills take no pipeline slot. The miss writes the final state, its
       tracker keeps the way busy and the fill path writes the bank that the
       pipeline leaves free. The data array has two set-interleaved banks.
     - ``perf_stream_warm``
   * - DR-11
     - Dirty victims hold a writeback entry for about 85 cycles, so 16
       entries sustain only 0.19 lines per cycle.
     - high
     - 48 writeback entries per slice.
     - ``perf_stream_dirty`` (``make test TEST=perf_stream_dirty``). Every
       way of slice 0 is first filled with a line written by an agent and
       given back with PutM, and streamed GetS misses then evict only these
       dirty lines, with reads and writes answered after 80 cycles. It
       measures 0.500 lines per cycle, the limit of the AXI read channel,
       and each of its 1,728 misses writes one victim, with up to 41 writes
       awaiting a response (commit 1125b62). ``mem_wb`` runs 1,400
       writebacks through the writeback buffer but measures no rate.
   * - DR-12
     - Stage P holding the bypass, victim choice, entry update and SECDED
       encode is about 23 gate levels (3.35 ns), and splitting it breaks
       back-to-back same-set issue.
     - high
     - P only decides. Encode and array writes move to W, which the bypass
       covers. A younger op learns at P from the tracker file whether a
       victim tracker now heads its line (see DR-24).
     - ``make synth-2048`` (stage P meets 333 MHz at WC with 325.9 ps of
       slack, commit a0bcc91)
   * - DR-13
     - A data array write sourced from a buffer read in the same stage has
       no data at the write edge, so every buffer-sourced write hides a
       second slot.
     - high
     - The line buffer is read in P. The merge write follows two slots
       behind its read.
     - ``make synth-2048`` (stages P and W meet 333 MHz at WC with 325.9
       and 474.3 ps of slack, commit a0bcc91), pipeline model (``make
       model``)
   * - DR-14
     - A PutM in stage A and an owner Data response in the same cycle both
       need the one write port of the line buffer.
     - medium
     - The response wins and A holds for a cycle.
     - ``dr14_putm_and_owner_data_same_cycle``
   * - DR-15
     - Two slow rogue agents each keep many requests chained on one line and
       answer each forward just before the timeout, so a conforming request
       behind them waits far beyond 4,000 cycles.
     - medium
     - One live request per source and line. A second gets an error response
       and ERR_DUPLICATE. A request is live until the last beat of its final
       message is taken, wherever the two requests wait.
     - ``proto_table`` (duplicate cells), ``dr15_duplicate_request``,
       ``rogue_agents``, ``top_xbar`` (marks), the ``duplicate_*`` tests of
       the duplicate group, ``duplicate_gets_crowded_slice``,
       ``duplicate_gets_at_quota``
   * - DR-16
     - The partition ID is taken unchecked from the header, so a rogue agent
       can evict lines from any partition's ways.
     - medium
     - Each source has a register of the partitions it may name (SRC_PARTS).
       Any other is dropped with ERR_PARTITION.
     - ``dr16_forbidden_partition``
   * - DR-17
     - With a forward timeout shorter than the time an owner needs to send
       every answer the home can demand of it, a busy conforming owner is
       fenced and its lines are poisoned.
     - medium
     - Forward timeout of 1,024 cycles and egress timeout of 512 after reset,
       with the rule that a conforming agent answers within the forward
       timeout.
     - ``dr17_full_load_no_timeout``, ``mesi_random``
   * - DR-18
     - A core still listed as a stale sharer of X sends GetS and acks at once
       an Inv of an older eviction that arrives first (IS_D_I). Its GetS is
       then served as a miss and granted E, so the directory records the core
       as owner. Under the rule of DR-07 the data serves one load and the line
       ends in I. The next Fwd-GetS to the core goes unanswered, the core is
       fenced and the line poisoned, although the core conformed.
     - high
     - Data granting E in IS_D_I serves one load. The agent then sends a
       clean PutS as owner and keeps the data to answer forwards until the
       Put-Ack (EI_A). Data granting S still ends in I.
     - protocol model, ``dr18_early_inv_then_e_grant``, ``mesi_random``
   * - DR-19
     - The requester of a GetM is fenced while its tracker waits in MD. The
       conforming owner returns dirty Data. Under the rule of DR-04 the
       tracker writes nothing to the directory, so the only current copy of
       the line is discarded.
     - high
     - The tracker still collects every answer, writes the returned data and
       a directory state that reflects them (an owner that gave up its copy
       leaves V, dirty if the data was dirty), leaves the requester out and
       sends it an error response.
     - ``proto_table`` (requester-fenced cells),
       ``mem_fence``, ``dr19_fenced_requester_owner_data``
   * - DR-20
     - An E or M copy is lost to a timeout, fence, victim recall or release
       sweep while the LLC copy is clean. Only the poison bit is set, so the
       eviction of the clean line writes nothing, and a later miss reads the
       old data from memory without poison.
     - high
     - A lost copy sets the dirty bit together with the poison bit, so the
       eviction writes the line with ``wuser`` poison.
     - ``proto_table`` (timeout and release cells), ``proto_corner``,
       ``mem_loss``, ``dr20_lost_copy_evict_reread``
   * - DR-21
     - Memory answers both a write and its poisoned repeat with SLVERR. Under
       the rule of DR-05 the entry waits for OKAY forever. After 48 such
       lines the slice can no longer evict a dirty line and stops.
     - high
     - After the second failure the entry is freed and its line recorded in
       a 16-record lost-line table of the slice. Fills of recorded lines are
       poisoned. A full table merges the new line into the record with the
       nearest base, widened to the smallest aligned power-of-two block
       covering both. LOST_CLEAR empties the table.
     - ``mem_retry``, ``mem_lost``, ``mem_wb_order``,
       ``dr21_write_fails_twice``
   * - DR-22
     - An agent takes one beat just before each egress timeout expires. It
       never stays idle for a whole timeout, yet holds its queue full almost
       all the time and stalls its slice without limit.
     - high
     - Each egress queue keeps a leaky counter: +1 for each cycle the queue
       is full and its head beat is refused, -16 for each beat taken, floor
       0. The agent is fenced when the counter reaches EGRESS_TIMEOUT. A
       conforming agent takes a beat at least every 16 cycles.
     - ``top_egress`` (drain counter against a model),
       ``dr22_slow_drain``, ``egress_drain_within_limit``,
       ``egress_timeout_programmed``
   * - DR-23
     - A double-bit tag error hits a way holding a dirty line. The set recall
       rewrites the set as invalid, the dirty data is lost, and a later miss
       reads old data from memory without poison.
     - high
     - Each set has a loss flag beside its RRIP bits, set by a set recall.
       While it is set, memory fills for the set are poisoned. LOSS_CLEAR
       clears it.
     - ``proto_corner`` (dirty victim tag error cells), ``proto_table``
       (loss clear cell), ``mem_loss``, ``dr23_tag_error_dirty_reread``
   * - DR-24
     - Found by the pipeline model. A woken replay enters stage A one cycle
       after a miss in P chose its line as victim. Replays do no same-line
       lookup, and the victim tag has left the bypass once its tag write
       lands, so the replay misses and installs a second copy while the
       recall is still open.
     - high
     - Whether a victim tracker heads the op's line is looked up in the
       tracker file at P (live victim trackers, and the one taken in the
       cycle before), not taken from victim tags in the bypass.
     - pipeline model (``make model``, with a bypass-only head check that
       must fail), ``slice_victim_replay``, ``model_victim_replay``
   * - DR-25
     - Found by the pipeline model. An op picks up a victim tag from the
       bypass, the owner answers the recall at once, and the victim tracker
       retires before the op reaches P. The op parks behind a tracker that
       no longer exists and is never woken.
     - high
     - The head check of DR-24 sees only live victim trackers. A retiring
       victim tracker wakes the head of its line, which may already be in
       the pipeline and then proceeds.
     - pipeline model (``make model``), ``trk_unit`` (lookup on a retiring
       victim), ``model_victim_stale_park``, assertion
       ``a_park_head_linked``, ``slice_victim_stale_park`` and its macro
       build (fix removal r03)
   * - DR-26
     - Found by the protocol model. Agent 1 is fenced while its Data(E)
       waits at the head of its rsp_out queue, or while one of its requests
       still waits in the block. Software resets the agent and releases it.
       The sweep ends, the fence clears, and the reset agent takes the old
       Data(E), or the old request is served as a new one, with no request
       of the agent live.
     - high
     - The release finishes only when every sweep is done and no request of
       a released agent waits in an ingress queue, a crossbar register, a
       tracker or a closing message, and its egress queues are empty.
     - protocol model (``make model``, run ``protocol_drain`` without the
       wait must fail), ``release_queued_response``,
       ``release_request_behind_full_slice`` (fails with the ingress and
       crossbar terms of the wait removed), ``release_queued_request``,
       assertion ``a_release_idle``,
       ``release_put_ack_held``, ``top_regs_release_queue``
   * - DR-27
     - An owner answers a Fwd-GetS with dirty Data whose last beat is taken at
       the edge at which a FENCE_SET write for it takes effect. The Data
       reaches its tracker after the fence has completed that tracker, so it
       is dropped and logged as ERR_UNEXPECTED, and the GetS is answered
       from the LLC copy, poisoned. No rule said whether such an answer is
       used, and a later answer of the fenced agent was also logged as
       ERR_UNEXPECTED.
     - medium
     - A fence is in force at the ingress and in the slices from the second
       edge after it is set, by a write or a timeout alike. An answer taken
       in the 25 edges before that may be used or dropped, earlier ones are
       used and later ones dropped. A dropped answer leaves the line as a
       timeout would, and every dropped message of a fenced agent is logged
       as ERR_FENCED (Fences).
     - ``owner_data_before_fence``, ``fence_answer_before_window``,
       ``fence_answer_in_window``, ``fence_answer_after_fence``,
       ``fence_release_random`` (seeds 1, 3 and 5 failed before the fix),
       ``top_llc_fence``, ``trk_unit``, ``mix_fence_release_dma``
   * - DR-28
     - Line L is dirty in the LLC and agent 2 holds it in M with newer data.
       Agent 1's GetS waits on the Fwd-GetS, a clean way of the set takes a
       double-bit tag error, and agent 2 is fenced. The completion answers
       Data(S) poisoned, but the set keeps L's old entry until the recall,
       which writes the older LLC copy to memory with ``wuser`` = 0, so a
       read after LOSS_CLEAR returns it unpoisoned.
     - high
     - A completion on a readable way of such a set writes every dirty
       outcome to memory with its new poison bit, a lost copy with ``wuser``
       = 1, and parks for a writeback entry when none is free. The recall
       writes back only readable ways in a stable state that are dirty, or
       owned in E or M by a fenced agent (``wuser`` = 1), never a way left
       transient (Set Recall).
     - ``slice_lost_tag_double_peer`` and its ``_macro`` build (failed
       before the fix), ``proto_table`` (``*_tag_double_peer``,
       ``recall_way_transient*``, ``recall_way_fenced_owner``), cover point
       ``c_lost_copy_tag_double_peer``, ``slice_cpl_park_recall``,
       ``slice_cpl_park_wb``, ``slice_fill_restart_recall``
   * - DR-29
     - The wake queue takes every completion ahead of every replay, so a
       steady stream of completions holds a parked request without limit.
       With that order, ``trk_unit_replay_age`` holds replays behind 192
       other wake operations.
     - medium
     - After two completions in a row while a replay waits, the next wake
       operation is a replay. A queued replay waits for at most 191 other
       operations and a completion for at most 95 (Tracker Progress).
     - ``wake_prove`` (fails at step 8 with the old order),
       ``trk_unit_replay_age``, ``trk_unit``, assertions ``a_replay_turn``
       and ``a_queue_wait``
   * - DR-30
     - An agent is reset while one of its requests is in the block and its
       error response waits in the egress queue. The reset agent never takes
       it, so the release waits for the queue to drain and does not finish.
       Where a queued ERR_DUPLICATE held the release was not stated.
     - high
     - From the start of the sweep both egress planes of a released agent
       drop every message not yet offered, and a request still in the block
       ends as for a fenced requester. The release ends within 24 x Sets +
       256 cycles of the sweep start when nothing else runs (Fences).
     - ``release_reset_mid_request``, ``top_egress``, ``top_llc_fence``,
       ``release_duplicate_response``, ``release_duplicate_in_ingress``
       (these two pass on the older tree too),
       ``release_request_behind_full_slice`` (fails with the ingress and
       crossbar terms of the release wait removed, as DR-26 needs)
   * - DR-31
     - The 32-cycle tracker life bound was proved only by a 40-step BMC on a
       6-tracker copy with three requests, and a run of the harness with 64
       trackers saw lives of 33 cycles.
     - medium
     - The bound is stated as a formula in the tracker count, the ageing
       limit, the waits of the pipeline and memory and ``FWD_TIMEOUT``
       (Tracker Progress). Its tracker-file parts are proved.
     - ``wake_prove`` (unbounded), ``trk_bound`` (24-step BMC, two agents),
       ``trk_life_parts`` and ``trk_life`` (whole bound, unbounded, 4
       trackers with two requests live, added to ``formal`` after the CI run
       named above), ``formal_sva`` (whole bound, 64 trackers),
       ``eyd_trk_life_chk`` in the random block tests. The whole bound is
       not proved at a larger size.
   * - DR-32
     - Owner Data for a GetS is written whole into the line buffer, and one
       bit of its row flips before the completion reads it. The parity check
       covered only the groups of a DMA byte mask, so the requester and the
       data array got the wrong data unpoisoned and nothing was logged.
     - medium
     - A row written whole has every failing parity group checked, so the
       line is poisoned and ERR_BUF_PARITY logged.
     - ``slice_lb_owner_parity``, ``slice_lb_victim_parity`` (both failed
       before the fix), ``trk_unit``
   * - DR-33
     - A fill buffer bit flips between the R beat and the fill. The fill
       buffer kept no parity, so the fill went out unpoisoned.
     - medium
     - Beat parity is stored beside the fill buffer and checked when the fill
       is dispatched. A failing fill becomes an error op that poisons the
       line and logs ERR_BUF_PARITY. The second read of a fill op by the
       pipeline was left unchecked (DR-36).
     - ``mem_fb_parity`` (failed before the fix)
   * - DR-34
     - A 17th Inv-Set data line of one recall is dropped in the cycle in
       which a SLVERR write response is taken. Its error record and count
       were lost, and OVERFLOW was not set.
     - low
     - The drop record is held one cycle, so both events are recorded and
       counted.
     - ``mem_set_drop`` (failed before the fix)
   * - DR-35
     - The slice's copy of the configuration had no reset, so after a
       one-edge reset it held the values from before the reset for a cycle.
     - low
     - It is reset to the register file's reset values.
     - ``slice_cfg_reset`` (failed before the fix)
   * - DR-36
     - A masked DMA write misses, its clean fill passes the parity check at
       dispatch and goes to the pipeline as a merge op, and a fill buffer bit
       flips before stage P reads the line again. That read was not checked,
       so the merged line reached the data array and its DMA ack unpoisoned,
       a later read and the dirty eviction returned it unpoisoned, and
       nothing was logged.
     - medium
     - The pipeline read takes the same parity check as dispatch. A failing
       line poisons the directory entry written in W, the op's response, DMA
       ack and writeback, and logs ERR_BUF_PARITY as dispatch does. The data
       array write itself keeps the data as read, to keep the parity tree off
       its path.
     - ``mem_fb_late_parity``, ``slice_fb_late_parity`` and its ``_macro``
       build (all failed before the fix), run with ``make test TEST=<test>``
       and not yet in a run of ``bash .ci/run``
   * - DR-37
     - The tracker life checker of the random block tests held every life
       to the bound with *L* = 64 and allowances for the environment waits,
       2,452,160 cycles at the reset ``FWD_TIMEOUT``, above the
       150,000-cycle watchdog, so it could never fire. The bound also had no
       wait for a park on the set, which lasts until another tracker of the
       set retires.
     - medium
     - Each random test derives every wait from its models, and the checker
       measures each wait and fails when one passes its stated value. Every
       life is held to the bound at the longest waits seen so far (15,092
       to 142,728 cycles in the runs of ``dv/formal/README.rst``). *R*
       covers the park on the set, and *N*, the requests live on one line,
       takes the place of *L* where fewer can be (Tracker Progress).
     - ``mesi_random``, ``rogue_agents``, ``dma_modes``,
       ``fence_release_random``, ``dr17_full_load_no_timeout``; a tracker
       held in the wake queue on a copy of the RTL fails ``mesi_random``
       through ``a_life_bound`` (Fault Runs of ``dv/formal/README.rst``)
   * - DR-38
     - A conforming agent answers a set recall with an Inv-Set ack whose
       address bits 5:0 are not zero. The ack names no line and unused fields
       are ignored, yet the ingress dropped it as a misaligned address
       (ERR_FORMAT), so the recall timed out and fenced the agent.
     - high
     - The alignment check applies only to agent messages that name a line.
       The ingress passes the part, poison, dirty and grant fields on as zero
       where the opcode does not use them.
     - ``inv_set_ack_unaligned_addr`` (failed before the fix: 12 ERR_FORMAT,
       12 forward timeouts, every agent fenced), ``unused_fields_random``,
       ``top_ingress``
   * - DR-39
     - A pointer fault in one of 144 of the 160 FIFO instances of
       ``eyd_llc`` (ingress, egress, DMA port, slice outputs, AXI master,
       writeback buffer) reorders, loses or repeats entries without any
       assertion firing, because only the 16 slice boundary queues had an
       order and level check. It showed only where a test reached its effect
       at the ports.
     - medium
     - ``eyd_fifo_chk`` and ``eyd_fifo_peek_chk`` are bound to every
       instance of ``eyd_fifo`` and ``eyd_fifo_peek`` in every simulation
       build that has one. The peek checker learns the slot of each entry
       from ``slot_valid`` and applies the set bits itself. The response
       ingress checks that its ready depends only on reset, the port hold,
       the cut of a release and its own queue level, and the crossbar that a
       response waits at most 11 cycles.
     - ``top_ingress``, ``top_egress``, ``top_dma``, ``top_xbar``,
       ``top_llc``, the ``mem_*`` and ``slice_*`` tests and every top-level
       test. Faults planted by hand in copies of the two FIFOs, of the
       ingress and of the crossbar were caught by these checkers (not a CI
       run)
   * - DR-40
     - The forward timer started when the op left stage P. Agent 10 took one
       rsp_out beat in 100 cycles, so the full response queues of the slice
       held a Fwd-GetM to agent 1 in stage D2 for 300 cycles with
       ``FWD_TIMEOUT`` at 200. The tracker timed out before the forward was
       offered, fenced agent 1, and the GetM got poisoned data.
     - high
     - The timer starts when the forward leaves the slice, and a tracker
       completes only after that. A forward can still wait at the top
       behind a copy for a stuck agent until its egress timeout, so
       ``FWD_TIMEOUT`` must exceed ``EGRESS_TIMEOUT`` by 256 cycles and the
       answer time of the agents (``doc/interface.rst``, Forward Timeout).
     - ``timer_start_rsp_stall`` (failed before the fix),
       ``timer_start_fwd_hold``, ``trk_unit``
   * - DR-41
     - A byte-masked DMA write missed, memory returned its line with
       ``ruser`` set, and another way of the set became unreadable before
       the fill. The fill merged in its readable way, but the set kept the
       entry of the miss (V, d = 1, p = 0), so the recall wrote the zeros of
       the poisoned array line to memory with ``wuser`` = 0, and a read after
       LOSS_CLEAR returned them unpoisoned.
     - high
     - A fill on a readable way of such a set writes its dirty outcome to
       memory with its poison bit, as a completion does, and is dropped for
       a rerun after the recall when no writeback entry is free. The entry
       of a DMA write that reads memory stays clean until its fill, so the
       recall never writes the unmerged copy (``doc/interface.rst``, Set
       Recall).
     - ``slice_fill_tag_double_peer_poison`` and its ``_macro`` build (both
       failed before the fix), ``slice_fill_tag_double_peer``,
       ``slice_fill_tag_double_wb_full`` (the drop without a writeback
       entry), the four ``fill_*_tag_double_peer*`` cells of ``proto_table``

Loss Flag Test
==============

``dr23_tag_error_dirty_reread`` runs the case of DR-23 through ``eyd_llc``
against the reference model. The block has no error injection of its own, so
the testbench flips two bits in each of two directory entries of one set in
the behavioral tag RAM model. One entry holds a line that an agent has in M
and the other a line that is dirty in the LLC alone, while other agents hold
further lines of the set in E and S and a third dirty line stays readable.

The next request to the set must recall it with one Inv-Set to every agent,
write the readable dirty line and the M data returned by Inv-Set data to
memory, log ERR_TAG_DOUBLE and one ERR_SET_LOSS with the set and both ways,
and poison every fill of the set, the lost dirty line included, until
LOSS_CLEAR clears the flag. A fill after LOSS_CLEAR must be clean.
