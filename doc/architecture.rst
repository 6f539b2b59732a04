=================================
Eurydome-LLC Microarchitecture
=================================

.. sectnum::

Block Structure
===============

``eyd_llc`` is built from a top level and four identical slices. The top level
turns port beats into whole messages, checks them, routes each one to the
slice that owns its line, and turns the slices' messages back into beats. A
slice (``eyd_slice``) is a complete inclusive cache and directory for one
quarter of the address space, with its own trackers, data array and AXI4
master. The whole block runs on ``clk`` with the one reset ``rst_n``.

The protocol is the extended MESI directory protocol of "Pipelining an
Open-Source Last-Level Cache" (OSCAR 2023, Table I), extended for
containment. Owners answer forwards to the home, and the home collects every
Inv-Ack and forwards data to requesters, so every answer that a tracker waits
for arrives at the tracker and can be timed out. The ports, messages and
protocol cells are specified in ``doc/interface.rst``.

The following table lists the units and what each owns.

=========================== ========== =============================================
Unit                        Where      Owns
=========================== ========== =============================================
Ingress                     top        beat assembly, parity, format, source, fence
                                       and partition checks, error responses to
                                       fenced requesters
Egress                      top        slice arbitration, forward multicast, beat
                                       splitting, parity, leaky drain counter
Crossbar                    top        hash routing to slices, per-slice input
                                       arbitration with age priority
DMA port                    top        burst split into line operations, per-stream
                                       ordering, read reorder buffer
Registers and errors        top        APB4 register file, fence vector, error
                                       aggregation, log, counters, interrupt
Arbiter and replay queue    slice      slot choice, tracker allocation, same-line
                                       chain lookup
Tag and directory pipeline  slice      tag, directory and RRIP arrays, SECDED, set
                                       bypass, victim choice
Protocol engine             slice      the protocol table, one decision per op in
                                       stage P
Tracker file                slice      64 trackers, chains, response matching,
                                       timeouts, line buffer
Data array                  slice      two banks of line storage with SECDED per
                                       64 bits, merge writes, patrol scrubber
Writeback buffer            slice      victim and flush data, ordering against
                                       memory reads
AXI master and fill path    slice      reads per tracker, fill buffer, writes,
                                       retries, lost-line table
Maintenance                 slice      flush and invalidate walks, release sweep,
                                       directory read, set recall, flag clears
=========================== ========== =============================================

Inside the block, units exchange whole messages over message-wide channels
(``eyd_chan_if``) and meet through the interfaces of ``rtl/if``. The slice has
flat ports, because it is also the top of the layout run.

Slice Pipeline
==============

Stages
------

Every operation of a slice takes one slot of a single in-order valid-ready
pipeline. An operation is a new request, a DMA line, a replay of a waiting
tracker, a completion, a fill that needs the directory, a maintenance step, a
scrub read, the write half of a merge, or an error response without a tracker.
The stages are given in the following table.

====== ====================================================================
Stage  Work
====== ====================================================================
A      arbitration, tracker allocation, same-line and duplicate lookup, line
       buffer write of request data
T1     tag, directory and RRIP read of the set, busy-way lookup in the
       tracker file
T2     SECDED check and correction of the 16 entries, tag compare
P      protocol decision, victim choice, tracker update, memory read issue,
       line and fill buffer read
W      SECDED encode and write of the set, data array read or write in the
       first cycle
D2     data SECDED check, byte merge, response assembly
O      output registers toward the forward, response, DMA and writeback paths
====== ====================================================================

Set Bypass
----------

The directory of a set is written back whole in W, as a read-modify-write of
the copy read in T1. Every directory and RRIP write is merged into each
younger operation that read the same set before the write landed, whatever
its stage and however long it has been stalled. P therefore always decides on
the newest copy of its set and re-checks its own hit against it, and
same-set operations can issue back to back. P decides only. The check bits
and the array writes are produced in W, which the bypass also covers.

Stalls and Parking
------------------

The pipeline stalls only when an output refuses its message. An operation
that finds a resource missing at P (a victim tracker, a read credit, a
writeback entry or a free way) is parked with its tracker and replayed when
the resource frees, so it never blocks the operations behind it.

Data Banks and Merges
---------------------

The data array has two banks, interleaved by set. The line buffer is read in
P, because its index is the tracker number known since A, so a write to the
data array has its data at the W edge. The array registers its enables and
addresses once per row of RAM macros, so an operation's access is decided as
it moves from P to W and made in its first cycle in W, also when W then
stalls. The tag and directory write stays in the last cycle of W. The line
read returns in the next cycle. When W stalls after the read, W keeps the
line until the operation moves to D2, and D2 keeps its own copy while it
stalls, so the line is checked and corrected in D2 as without a stall. A write that depends on a merge (a
byte-masked DMA write to a present line, or a scrub or correction write-back)
takes three slots: the read, one slot that the arbiter leaves empty, and the
write. No other operation can reach P between the read and the write of that
way. The read is checked in D2 in the cycle in which its write is in P, so a
double-bit error or line buffer parity error that it finds goes straight into
the write. The write then sets the poison bit of the line, and the DMA write
ack it sends is poisoned.

Fills
-----

A miss writes the final state of its line (E, M or V) at P, and its tracker
keeps the way busy until the fill has been written. A clean fill takes no
pipeline slot. The fill path writes the data array bank that the pipeline
leaves free and sends the response itself on two channels of its own, one for
agent responses and one for DMA lines. A fill takes the bank when no
operation moving from P to W claims it, and its line is written in the next
cycle. The slice output stage merges these
with the O stage. The pipeline goes first, and a fill that has waited 8
cycles goes next. A fill that carries an AXI error or poison, a DMA merge or a
fenced requester takes one pipeline slot (``OPK_FILL_ERR``,
``OPK_FILL_MRG``) so that the directory can be updated.

Trackers and Chains
===================

Allocation
----------

Tracker allocation in stage A is the serialization point of the slice. Sixty
trackers serve requests and DMA lines, and four are reserved for victims, set
recalls and maintenance. A slice offers ``src_full`` for every source that
holds its quota (``SRC_QUOTA``, 16 after reset), and the crossbar does not
offer requests of that source, except those already marked as duplicates.

Duplicate Requests
------------------

A request of an agent is a duplicate when its header is taken while a
request of the same agent to the same line is live, up to the cycle in which
the last beat of its final message (Data, Put-Ack or an error response other
than ERR_DUPLICATE) is taken. The check follows that message rather than the
request, in parts that meet without a gap.

* While the final message is still in the slice, stage A compares a new
  request with every requester tracker and with eight registers that can
  hold a final message after its tracker has retired: stage W and stage D2
  (one response and one Put-Ack each) and the two entries of each of the
  response and forward output queues. A fill response keeps its tracker
  until the output takes it, so the tracker covers it.
* In the cycle after the slice output hands a final message to its
  boundary queue, every request of that agent and line that waits upstream
  is marked: in the ingress header register, in the two ingress queue
  entries and in the crossbar register of the slice. The compares read a
  register that holds the final messages taken in the previous cycle,
  because the slice outputs arrive too late in the cycle for them. A request
  that leaves the crossbar register in that cycle gets the mark on
  ``req_dup`` directly. The mark is a bit beside the message (``msg_dup``,
  ``req_dup``), so the message itself stays unchanged while it waits. A
  marked request is issued in stage A as an error response with
  ERR_DUPLICATE, without a tracker and past a full quota.
* A header taken while the final message waits in a boundary queue is
  compared with its entries and marked.
* A header taken while the final message waits in the egress queue of the
  agent (two entries per plane, the head included while its beats are
  taken) is compared with those entries and marked.

A header taken in the same cycle as the last beat of the final message
still finds it in the egress queue, so it is a duplicate. The compares are
between registers, or between a port and registers, and search no RAM.

Chains
------

At allocation the line address is compared with every live tracker. A match
links the new tracker behind the youngest one of its line, where it waits. A
tracker that completes wakes its successor, which enters the replay queue
and runs the pipeline again. Same-line operations thus complete in arrival
order, and the first message for each follows that order.

A tracker that has passed P records its set and way. Victim choice never
takes a busy way or a way in a transient state. A miss takes its victim at
once in P and issues its memory read. A dirty victim gets a writeback entry
with its address at P, and its data follows from the W read. A victim with
private copies also gets a reserved tracker, placed at the head of the victim
line's chain and holding the victim's transient state, because its way now
belongs to the new line. Such a victim always takes a writeback entry, which
holds the LLC copy (or nothing, when the copy is clean) and stays out of the
write queue. The entry number travels in the victim tracker's op. Its
completion releases the entry on the writeback data port: dirty owner data
replaces the held copy, a lost owner poisons it, and a clean answer queues
the held copy if it is dirty or frees the entry. Held entries are at most
the four reserved trackers, and they keep reads of the line waiting like any
other entry. An operation on the victim line that is already
between A and P asks the tracker file at P whether a live victim tracker
(or the one taken in the cycle before) now holds its line. If one does, the
op is no longer the head and parks ahead of every other outcome, an error
answer to a fenced requester included, and the victim tracker wakes it when it
retires. The pipeline model found that a check made only from victim tags in
the bypass misses a replay that arrives after the tag write has landed.

Responses
---------

A tracker waits with a 12-bit pending mask and names the one agent that may
send Data. Inv-Ack clears its sender's bit and Data clears the owner's bit.
Any other response is unexpected and is dropped without touching the
tracker. The tracker file takes one inbound response per cycle at all times
and writes its data into the tracker's line buffer entry, so the response
plane never waits for requests or outputs. When the entry already holds DMA
write bytes, owner data is written only under the inverse of the DMA byte
mask. When a response write and a stage A write meet on the one write port of
the line buffer, the response goes first and A holds for a cycle.

The timer of a waiting tracker is loaded in the cycle after its forward, Inv
or Inv-Set leaves the slice. The slice output handshake of every forward
other than a Put-Ack names the tracker in its tag, and is registered before
it reaches the 64 timers. When the mask is empty, when the forward timeout
expires or when a fence removes the last pending agent, the tracker queues a
completion op that carries a summary of the answers (``rsp_sum_t``), but
never before its timer has started. A forward still in the slice therefore
always belongs to the current wait of its tracker. The protocol engine then
writes the final state.

Owner Recall
------------

Owners are recalled with Fwd-GetM, as the reference table does for Evict, and
sharers are invalidated with Inv. The agent can then tell a sharer
invalidation, which it acknowledges at once in every state, from a recall of
a copy it owns or is about to own, which it defers until its own data has
arrived.

Tracker File Modules
--------------------

The tracker file (``eyd_trk_file``) holds the registered inputs from P and
the fill path, the allocation handshake, the victim lookup for P, the source
quotas and the busy way lookup. The rest of its work is placed in the
following modules.

================= ===========================================================
Module            Contents
================= ===========================================================
``eyd_trk_alloc`` line compare for chains and duplicates, free tracker pick
``eyd_trk_state`` tracker states, chain links, stored fields, timeout timers
``eyd_trk_rsp``   response intake and matching against the named tracker
``eyd_trk_issue`` wake fields, payload RAM, payload of the reserved trackers
``eyd_trk_wake``  completion and replay pick, wake register
``eyd_trk_err``   error counts and timeout records
``eyd_trk_pick``  lowest set bit, pick tree of log depth
``eyd_line_buf``  line data with byte lanes and parity, DMA byte masks
================= ===========================================================

Protocol Engine
===============

The protocol engine is one combinational stage in P. Its input
(``proto_in_t``) holds the op, the corrected entry of the hit way, the victim
candidate, the fence vector and the availability of victim trackers, read
credits and writeback entries. Its output (``proto_out_t``) holds the
directory writes, the forward and response messages with their data sources,
the memory read and writeback, the data array action, the tracker action with
its pending mask and owner, and any error event or fence request. Transient
states are written into the directory at P, and the completion op writes the
final state. A miss has no transient state, as described in Fills.

The cells of the table, including races, fences and poison, are those of
``doc/interface.rst``. The rumur model of the protocol (``make model``), with
three agents and two lines, and what it covers are described in
``doc/protocol_model.rst``.

Memory Path
===========

The AXI master of a slice issues one read per missing line with the tracker
number as ``arid``, up to 48 at once. Read data is gathered in a fill buffer
of 64 lines, indexed by tracker, with the parity of each beat and a poison
bit per line. Writes come from
the writeback buffer in order on one AXI ID. A writeback entry lives until
its write has an OKAY response, and a memory read of a line that has an entry
waits for it. The buffer keeps the allocation order of its entries in an
age matrix (one bit for each pair of entries). Once an entry is sure to be
written, when its data lands or when a held entry is released with a write,
every older entry of the same line is marked stale and is freed without a
write when it is picked. Memory therefore ends with the newest data of a line
whatever order the data of its entries arrived in. A write answered with an error is issued once more with
``wuser`` poison on both beats. If that also fails, the entry is freed and the
line is recorded in the lost-line table of the slice (16 records of aligned
power-of-two blocks, widened to merge when full). A fill of a line covered by
a record, or of a set whose loss flag is set, is poisoned and marked dirty.

Maintenance, Scrubbing and Set Recall
=====================================

Each slice has one maintenance sequencer, which issues its ops through the
arbiter at low priority. A range flush or invalidate walks the line addresses
of the range and skips lines of other slices. A whole-cache op walks every
set and way. The same sequencer runs the fence release sweep, the directory
read for software, and the set loss flag and lost-line table clears. The
patrol scrubber's steps fall due every ``SCRUB_CTRL.INTERVAL`` cycles and take
the sequencer when it is free, as the register map states (Patrol Scrubber).

A double-bit error in a directory entry starts a set recall. One reserved
tracker heads every line of the set, the readable ways are evicted as usual,
and an Inv-Set naming the slice and set goes to every unfenced agent. Each
agent returns its dirty lines of that set, which are written to memory, and an
ack. The tracker file passes each accepted Inv-Set data line to the writeback
buffer, which takes it into one of 16 entries reserved when the broadcast
was sent. The line is staged for a cycle and written while the pipeline is
held for that cycle, because the buffer has one write port. The set is then rewritten as invalid with fresh check bits and its loss
flag is set. The loss flag is kept beside the RRIP bits of the set.

Top Level
=========

Ingress assembles the beats of each port into a message, checks parity,
format, source, fence and partition in that order, and drops a failing
message after logging it. A request from a fenced agent is turned into an
error response. The crossbar routes messages by the slice hash and arbitrates
per slice with an age counter per source. Egress takes forward messages with
a destination mask and replicates them into each agent's queue, splits
messages into beats with parity, and keeps the leaky drain counter that
fences an agent that stops draining. The DMA ports split bursts into line
operations with byte masks, issue the writes of a stream one line at a time
after the previous one has completed, issue the reads of a stream without
waiting for earlier ones, and return read data in order through a 16-line
reorder buffer per port. A port issues a line read only after it has reserved
space for its data. A port loads its line register only when it is empty,
because the crossbar's ready comes late from the slice, so it issues at most
one line every second cycle, the rate of its two-beat lines. The register block holds the configuration (``cfg_t``), the fence
vector, the error log and the interrupt, and drives each slice's maintenance
port.

Every forward, response, DMA response and error record that leaves a slice
enters a two-entry boundary queue in ``eyd_outbound``, whose ready toward the
slice comes from the queue's count register, so no slice output reaches a
slice input through top logic in the same cycle. The queue adds one cycle to
every forward and response. The closing messages that leave the slices are
registered there before the duplicate compares of the ingress and the
crossbar read them. The crossbar reads the quota flags of the slices one
cycle old and skips a source while its request is in the slice register and
for one cycle after, so a source sends at most one request to a slice every
third cycle. The register block reads the slice status from registered
copies, so a read returns the state of the cycle before.

A fence release ends only when its sweeps are done and a busy vector with one
bit per agent shows nothing of the released agents left in the block. The
vector gathers the ingress header register, queue and error response, the
crossbar registers, the trackers, closing messages and duplicate error
responses of every slice, the slice boundary queues and the egress queues.
A duplicate takes no tracker, so each slice counts the ERR_DUPLICATE of each
agent from stage A to its output in a 4-bit counter per agent. Every part of
the vector reaches the register block through two registers, so a message
moving from one part to the next is never missed. One cycle after a release
sweep starts, the ingress planes of the released agents drop a message that
is only partly taken, because the reset of the agent cut it short.

Error events take two paths to the register block. Counts travel without
backpressure: every ingress port and egress queue sends a one-cycle pulse
with the class of each event, and every slice sends a registered count per
class (``err_inc_t``), which adds its pipeline pulses to the per-agent
timeout count of its tracker file. The aggregator sums all of them per class
in one registered stage and adds the sum to the saturating counters. Records
travel on valid-ready links with one holding register per source, merged
round-robin into the capture and the log. A record that finds its holding
register full is dropped and its source raises a lost pulse, which sets the
log's overflow bit.

Storage
=======

Every RAM sits behind a wrapper (``eyd_ram_1rw``, ``eyd_ram_1r1w``,
``eyd_ram_1r1w_mask`` with a lane write mask) with a behavioural model for
simulation and a macro mapping for layout. A read of the address written in
the same cycle returns the old data in the model and undefined data from a
macro. Only the tag and RRIP RAMs make such reads, and T2 then takes the set
from the bypass. The following table lists the storage of one slice at full
size.

==================== =============================================== ====== ===========
RAM                  Organization                                    Ports  Bits
==================== =============================================== ====== ===========
Tag and directory    2,048 sets of 16 entries of 48 bits + 7 check   1R1W   1.8 M
RRIP and loss flag   2,048 sets of 16 x 2 bits + 1                   1R1W   67 K
Data                 2 banks of 16,384 lines of 8 x 72 bits          1RW    18.9 M
Line buffer          64 lines of 64 lanes of 9 bits, lane mask       1R1W   37 K
Tracker payload      60 entries of 33 bits, requester trackers       1R1W   2 K
AXI read lines       64 line addresses of 34 bits                    1R1W   2 K
Fill buffer          64 lines with parity and poison                 1R1W   34 K
Writeback buffer     48 lines with addresses and poison              1R1W   27 K
==================== =============================================== ====== ===========

Line and fill buffers keep the 32-bit parity of the ports. A mismatch when a
line is encoded into the data array or sent out poisons the line. The line
buffer is checked in W, after the set copy of the writing operation has left
P, so every array write from the line buffer also writes its set. W adds the
poison bit to that set write, the operation in P adds it to its own copy of
the set and to a writeback of that way, and the operation in T2 takes the set
from W.

A line buffer row is checked over the groups of its allocation mask until a
write such as owner Data has filled every byte the mask leaves out. From then
on every group is checked, and a failing group also joins the read mask, so
that a merge takes its bytes. The fill buffer stores the parity of each beat
beside it and checks a line at both of its reads. A fill failing at dispatch
is sent as an error op, as after an AXI read error, and an ordinary fill goes
back to dispatch for this, because only the pipeline can poison its directory
entry. A fill op reads its line again in P, and the check of that read
reaches W. Its flag poisons the set write, which every fill op makes, and the
response, DMA ack and writeback of the op, but not the data array write, so
that the parity tree stays off the array write path. The line is then stored
as read, under the poison bit of its directory entry. Both checks log
ERR_BUF_PARITY once per line through one event queue of eight entries,
one for each of the seven fills that can still fail a check when dispatch
stops and one to spare. The source
and line of the event of the P read come from the context RAM, which is read
in the cycle of the check and not with the buffer, to keep its read enable
off the timing path from P. That event is therefore logged a cycle after the
check, and dispatch waits in the cycle of the context read.

Buffers of 4,096 bits or less, or that map poorly to macros, may be built
from flops.

Flow Control and Progress
=========================

A slice accepts a new request only when a tracker is free for it and its
source is below its quota. Completions and replays have priority over new
work in the arbiter, and the age counters raise any source that has waited
15 cycles. A raised source that can be taken in the cycle wins over the
others. A source that cannot be taken is never granted. A request that finds
no free request tracker therefore never holds back the completions that would
free one, nor a maintenance step that takes a reserved tracker.
Forward-plane messages leave a slice once with a destination mask.

The forward timeout (1,024 cycles after reset) bounds how long a tracker
waits for an agent once its forward has left the slice, and the egress
timeout (512 after reset) bounds how long an agent that stops draining can
hold a queue full. A forward that has left the slice can wait at the top
behind a multicast copy for such an agent, so the forward timeout must be
programmed above the egress timeout as the interface specification requires
(Forward Timeout). A conforming agent
answers within the forward timeout even with the most responses queued that
the home can demand of it, and takes at least one beat in every 16 cycles
while a beat is offered. DMA read data never stalls a slice, because space for
it is reserved before the read is issued.

Budgets
=======

The following table gives the budgets against the requirements' targets.
Measured results come from the make targets of ``doc/interface.rst``.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Item
     - Budget
     - Requirement
   * - Unloaded GetS hit
     - ingress 1, crossbar 1, slice 7, egress 1 cycle for the header beat,
       first data beat 11 cycles after the request header
     - 12 cycles
   * - GetS hit throughput
     - one slot and one data read per hit, 45% occupancy
     - 0.45 lines per cycle
   * - Streaming misses, warm L2s
     - two slots per line (the miss and the Put that frees an L2 line), 80%
       occupancy, fills take no slot
     - 0.4 lines per cycle
   * - Data array under streaming
     - one fill write per line, or three accesses per line with dirty
       victims, 0.6 per bank
     - 0.4 lines per cycle
   * - Reads and trackers in flight
     - about 33 reads and 38 trackers at the 80-cycle mean latency
     - 48 reads, 60 request trackers
   * - Writeback entries
     - dirty victims hold an entry about 85 cycles, 34 entries at 0.4 lines
       per cycle
     - 48 entries
   * - Stage P timing
     - decision only, about 17 gate levels, SECDED encode in W
     - 3 ns at the slow corner
   * - Conforming request under two rogues
     - at most one request per source ahead on a line, each rogue costs at
       most one forward timeout, about 2,100 cycles
     - 4,000 cycles

The layout configuration (one slice, 256 sets) needs about 30 data macros
(``fakeram7_2048x39``), 28 tag macros (``fakeregfile_128x64``) and about 30
more for RRIP and the buffers.

Reset
=====

``rst_n`` resets all control state at once. After its release each slice
sweeps its tag, directory and RRIP arrays to invalid, one set per cycle, and
clears its lost-line table, while the agent and DMA ports stay not ready. APB
is usable during the sweep and reports it in ``STATUS``. Data array contents
are not reset, and no line is read before it is written.
