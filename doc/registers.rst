=============================
Eurydome-LLC Register Map
=============================

.. sectnum::

APB4 Port
=========

The register file of ``eyd_llc`` sits at the top level and is reached through
one APB4 slave port with a 16-bit byte address and 32-bit data. It runs on
``clk`` and is reset by ``rst_n`` together with the rest of the block. All
registers are 32 bits wide and word aligned. Software sees the same map through
the C header ``sw/eyd_llc_regs.h``, whose names are the register names below
with the prefix ``EYD_``.

Timing
------

Every transfer completes with zero wait states. ``pready`` is the AND of the
``rst_n`` input and a flop, which reset clears and the second rising edge with
``rst_n`` sampled high sets. The path from ``rst_n`` to ``pready`` is
combinational, so ``pready`` is low in every cycle in which ``rst_n`` is low,
from the start of that cycle. It is also low in the first cycle after
``rst_n`` is sampled high, and high in every later cycle. A transfer whose
setup phase is in the first cycle after reset therefore completes in the next
cycle without a wait state, and only an access phase in that first cycle is
held for one cycle. Every register can be read and written from then on,
including while the tag sweep (Reset and Tag Sweep) runs.

A read returns the register value of the access-phase cycle. Reads never have
a side effect. A write takes effect at the clock edge that ends the access
phase, and a read in the next access phase returns the new value. A write
that reaches the slices (way masks, allowed partitions, quotas, timeouts,
fences, scrubber control) is in force in every slice no later than four cycles
after that edge. Operations already past stage A of a slice may use either the
old or the new value.

Transfer Errors
---------------

``pslverr`` is asserted in the access phase of the transfers listed in the
following table. A transfer with ``pslverr`` changes no register and starts no
command, and a read with ``pslverr`` returns zero.

=============================================== ===========================
Transfer                                        Reads and writes affected
=============================================== ===========================
Address not word aligned (``paddr[1:0]`` != 0)  both
Address outside the Register Summary            both
Write to a register whose every field is RO     write
Write with ``pstrb`` other than ``4'b1111``     write
Write with ``pprot[0]`` = 0 (unprivileged)      write
Write of a value that a register refuses        write
=============================================== ===========================

The refused values are listed with each register. ``pstrb`` and ``pprot`` are
ignored on reads. ``pprot[1]`` and ``pprot[2]`` are ignored on writes.
Registers that mix RO and writable fields ignore writes to their RO fields
without an error.

Access Types
------------

The access types used in the field tables are defined below.

====== ==================================================================
Type   Behaviour
====== ==================================================================
RO     Read only. Written by hardware.
RW     Read and write.
W1C    Reads the sticky state. Writing 1 clears a bit, writing 0 has no effect.
W1S    Writing 1 sets a bit or starts an action, writing 0 has no effect.
       The bit reads as the state that the action maintains.
WO     Write only. A write performs an action and a read returns zero.
WC     Any write clears the whole register to zero, whatever the data.
====== ==================================================================

Reserved bits read as zero and ignore writes.

Reset and Tag Sweep
-------------------

After ``rst_n`` rises, each slice sweeps its tag, directory and RRIP arrays to
invalid, one set per cycle (2,048 cycles at full size, 256 cycles in the layout
configuration). ``STATUS.SWEEP`` shows the sweep of each slice, and
``STATUS.READY`` is set when all four have finished. No agent or DMA port
accepts a beat before then. Maintenance and directory read commands written
during the sweep are held and start when the sweep of their slice ends.

Register Summary
----------------

The following table gives the address map. Arrays of registers take one word
per element, at the base offset plus four times the index.

======= ==================== ====== ===========================================
Offset  Name                 Words  Contents
======= ==================== ====== ===========================================
0x0000  ID                   1      identification
0x0004  CONFIG               1      build configuration
0x0008  STATUS               1      tag sweep and readiness
0x0020  PART_WAYS            8      way mask of partition 0 to 7
0x0040  SRC_PARTS            16     allowed partitions of source 0 to 15
0x0080  SRC_QUOTA            16     tracker quota of source 0 to 15
0x00C0  FWD_TIMEOUT          1      forward and invalidation timeout
0x00C4  EGRESS_TIMEOUT       1      egress drain timeout
0x00D0  FENCE                1      fenced agents and released agents
0x00D4  FENCE_SET            1      software fence
0x00D8  FENCE_RELEASE        1      release sweep start and busy
0x00E0  SCRUB_CTRL           1      patrol scrubber enable and interval
0x00E4  SCRUB_STATUS         1      patrol scrubber running per slice
0x00F0  SCRUB_COUNT          4      lines scrubbed by slice 0 to 3
0x0100  MAINT_CMD            1      maintenance command
0x0104  MAINT_START_LO       1      range start, address bits 31:0
0x0108  MAINT_START_HI       1      range start, address bits 39:32
0x010C  MAINT_END_LO         1      range end, address bits 31:0
0x0110  MAINT_END_HI         1      range end, address bits 39:32
0x0114  MAINT_STATUS         1      maintenance busy and done per slice
0x0120  DIR_READ_CTRL        1      directory read slice and set
0x0124  DIR_READ_STAT        1      directory read busy and done
0x0180  DIR_READ_DATA        32     directory read result, two words per way
0x0200  ERR_STATUS           1      sticky error status per class
0x0204  ERR_MASK             1      interrupt mask per class
0x0208  ERR_FIRST_INFO       1      first error: class, source, slice, valid
0x020C  ERR_FIRST_ALO        1      first error: address bits 31:0
0x0210  ERR_FIRST_AHI        1      first error: address bits 39:32
0x0214  ERR_FIRST_SYND       1      first error: syndrome
0x0218  ERR_LOG_STATUS       1      log FIFO fill level and overflow
0x021C  ERR_LOG_POP          1      log FIFO pop
0x0220  ERR_LOG_INFO         1      log head: class, source, slice, valid
0x0224  ERR_LOG_ALO          1      log head: address bits 31:0
0x0228  ERR_LOG_AHI          1      log head: address bits 39:32
0x022C  ERR_LOG_SYND         1      log head: syndrome
0x0230  IRQ_STATUS           1      interrupt causes
0x0234  IRQ_ENABLE           1      interrupt cause enables
0x0280  ERR_COUNT            32     event counter per class (18 used)
0x0300  SLICE_STATUS         4      occupancy of slice 0 to 3
======= ==================== ====== ===========================================

Every offset below 0x0400 that the table does not cover is unmapped. Words 18
to 31 of ERR_COUNT are reserved for later error classes. They read as zero and
ignore writes without an error.

Identification and Status
=========================

The slice status fields of STATUS, SCRUB_STATUS, SCRUB_COUNT and SLICE_STATUS
are read from registers that follow the slices, so a read returns the state
of the cycle before its access phase.

ID (0x0000)
-----------

The identification register reads 0x4559_4401.

======= ========== ==== ========== ============================================
Bits    Field      Type Reset      Description
======= ========== ==== ========== ============================================
31:8    MAGIC      RO   0x455944   ASCII "EYD"
7:0     REVISION   RO   0x01       register map revision
======= ========== ==== ========== ============================================

CONFIG (0x0004)
---------------

CONFIG describes the built configuration. It reads 0x0C44_100B at full size
and 0x0C44_1008 in the layout configuration (``Sets`` = 256).

======= ========== ==== ========== ============================================
Bits    Field      Type Reset      Description
======= ========== ==== ========== ============================================
27:24   AGENTS     RO   12         coherent agents
23:20   DMA_PORTS  RO   4          DMA ports
18:16   SLICES     RO   4          slices
12:8    WAYS       RO   16         ways per set
4:0     SET_BITS   RO   11 or 8    log2 of the sets per slice
======= ========== ==== ========== ============================================

STATUS (0x0008)
---------------

======= ========== ==== ========== ============================================
Bits    Field      Type Reset      Description
======= ========== ==== ========== ============================================
4       READY      RO   0          all tag sweeps done, ports accept beats
3:0     SWEEP      RO   0xF        bit s set while slice s sweeps its tags
======= ========== ==== ========== ============================================

SLICE_STATUS[s] (0x0300 + 4s)
-----------------------------

Each slice reports its occupancy. The register block samples the slice
status every cycle, so a read returns the state of the cycle before its
access phase. ``STATUS`` and ``SCRUB_COUNT`` are sampled the same way.

======= ============ ==== ====== ==============================================
Bits    Field        Type Reset  Description
======= ============ ==== ====== ==============================================
25      MAINT_BUSY   RO   0      maintenance sequencer busy
24      SWEEP        RO   1      tag sweep in progress
22:16   READS_LIVE   RO   0      memory reads in flight (0 to 48)
14:8    WB_LIVE      RO   0      writeback entries in use (0 to 48)
6:0     TRK_LIVE     RO   0      live trackers (0 to 64)
======= ============ ==== ====== ==============================================

Configuration
=============

PART_WAYS[p] (0x0020 + 4p)
--------------------------

Each of the eight partitions has a mask of the ways in which its misses may
allocate. A hit is found in any way. The partition of a request is the
partition field of its header.

======= ========== ==== ========== ============================================
Bits    Field      Type Reset      Description
======= ========== ==== ========== ============================================
15:0    WAYS       RW   0xFFFF     bit w allows allocation in way w
======= ========== ==== ========== ============================================

A write with WAYS = 0 is refused.

SRC_PARTS[n] (0x0040 + 4n)
--------------------------

Each source (agents 0 to 11, DMA ports 0 to 3 as sources 12 to 15) has a mask
of the partitions it may name. A message naming any other partition is
dropped at ingress and logged as ERR_PARTITION.

======= ========== ==== ========== ============================================
Bits    Field      Type Reset      Description
======= ========== ==== ========== ============================================
7:0     PARTS      RW   0xFF       bit p allows partition p
======= ========== ==== ========== ============================================

A mask of zero is accepted and blocks every GetS, GetM and DMA burst of
that source.

SRC_QUOTA[n] (0x0080 + 4n)
--------------------------

The quota is the number of trackers that source n may hold in each slice at
once. A slice does not take a new request or DMA line from a source at its
quota until one of its trackers retires. A request of an agent held at its
quota in one slice also holds the later requests of that agent to other
slices, because the requests of one agent leave in order. When a quota is
lowered below the count a source already holds, the source waits until it is
below the new value.

======= ========== ==== ========== ============================================
Bits    Field      Type Reset      Description
======= ========== ==== ========== ============================================
6:0     QUOTA      RW   16         trackers per slice, 1 to 60
======= ========== ==== ========== ============================================

A write with QUOTA = 0 or QUOTA > 60 is refused.

FWD_TIMEOUT (0x00C0)
--------------------

======= ========== ==== ========== ============================================
Bits    Field      Type Reset      Description
======= ========== ==== ========== ============================================
15:0    CYCLES     RW   1024       forward and invalidation timeout in cycles
======= ========== ==== ========== ============================================

A write with CYCLES = 0 is refused. The timeout applies to every tracker that
waits for an answer from an agent, as defined in the interface specification
(Timeouts and Fences), which also gives the least value of CYCLES for a
given EGRESS_TIMEOUT (Forward Timeout).

EGRESS_TIMEOUT (0x00C4)
-----------------------

======= ========== ==== ========== ============================================
Bits    Field      Type Reset      Description
======= ========== ==== ========== ============================================
15:0    LIMIT      RW   512        drain counter limit that fences an agent
======= ========== ==== ========== ============================================

A write with LIMIT = 0 is refused. The drain counter is defined in the
interface specification (Timeouts and Fences).

Fences
======

An agent is fenced by a forward or invalidation timeout, by an egress timeout
or by a write to FENCE_SET. A fence stays until its release sweep finishes.
While the sweep for an agent runs, the agent stays fenced. The sweep runs in
all four slices, waits in each until no tracker names the agent, removes the
agent from every sharer vector, handles every line it still owns as a lost
copy (poisoned and dirty), and then clears the fence once no request of the
agent waits in the block and its egress queues are empty. From the start of
the sweep the egress planes of the agent discard every message not yet
offered. Software must reset the agent with an empty cache before it writes
FENCE_RELEASE. The interface specification (Fences) gives the time a release
takes.

FENCE (0x00D0)
--------------

======= ========== ==== ========== ============================================
Bits    Field      Type Reset      Description
======= ========== ==== ========== ============================================
27:16   RELEASED   W1C  0          bit a set when the release of agent a ends
11:0    FENCED     RO   0          bit a set while agent a is fenced
======= ========== ==== ========== ============================================

FENCE_SET (0x00D4)
------------------

======= ========== ==== ========== ============================================
Bits    Field      Type Reset      Description
======= ========== ==== ========== ============================================
11:0    FENCE      W1S  0          writing 1 fences agent a, reads as FENCED
======= ========== ==== ========== ============================================

The fence is set at the edge that ends the access phase of the write. It is
in force at the agent's ingress from the second edge after it and in the
slices from the third, as the interface specification (Fences) states.

A 1 written for an agent whose release sweep is running has no effect,
because the agent is still fenced, and the fence clears when the sweep ends.
Software that must keep such an agent fenced writes FENCE_SET again after
FENCE.RELEASED[a] is set.

FENCE_RELEASE (0x00D8)
----------------------

Writing 1 to bit a starts the release sweep of agent a. The bit reads as 1
from that write until the sweep has finished in every slice. In the cycle the
bit clears, FENCE.FENCED[a] clears and FENCE.RELEASED[a] is set. A 1 written
for an agent that is not fenced, or whose sweep is already running, is
ignored. Requests for several agents are gathered into one sweep when they
are written before it starts. A 1 written while a sweep runs, including in
the cycle in which it starts, for an agent outside that sweep starts the next
sweep when the running one ends.

======= ========== ==== ========== ============================================
Bits    Field      Type Reset      Description
======= ========== ==== ========== ============================================
11:0    RELEASE    W1S  0          start release of agent a, reads as busy
======= ========== ==== ========== ============================================

Patrol Scrubber
===============

Each slice has a patrol scrubber that steps through its sets and ways in
order. A step reads the directory of the next set, or reads the
data of one valid way of the set read last. Invalid ways and ways in a
transient state are not visited, so a set with n valid ways takes n + 1 steps
and an empty set takes one. A single-bit data error is corrected and written
back and a double-bit error poisons the line.

A step falls due every INTERVAL cycles. At most one due step waits, and it
starts when the maintenance sequencer of the slice is free. In an idle slice
a directory step holds the sequencer for 21 cycles, and moving past a set
with no step left takes one more cycle.

SCRUB_CTRL (0x00E0)
-------------------

======= ========== ==== ========== ============================================
Bits    Field      Type Reset      Description
======= ========== ==== ========== ============================================
31:16   INTERVAL   RW   256        cycles between due steps (below 16 acts
                                   as 16)
0       ENABLE     RW   0          scrubber enabled in every slice
======= ========== ==== ========== ============================================

SCRUB_STATUS (0x00E4)
---------------------

======= ========== ==== ========== ============================================
Bits    Field      Type Reset      Description
======= ========== ==== ========== ============================================
3:0     RUNNING    RO   0          bit s set while slice s scrubs (ENABLE and
                                   its tag sweep done)
======= ========== ==== ========== ============================================

SCRUB_COUNT[s] (0x00F0 + 4s)
----------------------------

======= ========== ==== ========== ============================================
Bits    Field      Type Reset      Description
======= ========== ==== ========== ============================================
31:0    LINES      RO   0          data steps of slice s that read a line,
                                   directory steps not counted, wraps at 2^32
======= ========== ==== ========== ============================================

Maintenance
===========

Each slice has one maintenance sequencer. It runs maintenance commands,
release sweeps and directory reads one at a time, each as a string of
low-priority pipeline operations. A slice that gets a command while its
sequencer is busy holds it until the sequencer is free. The order in which one
slice runs a held release sweep, maintenance command and directory read is
free.

MAINT_CMD (0x0100)
------------------

A write starts the command in the selected slices. A range command covers
every line with an address from MAINT_START to MAINT_END, both inclusive and
both rounded down to a line, and each slice skips lines that map to other
slices. A range with MAINT_END below MAINT_START completes at once. A whole
cache command (ALL = 1) covers every set and way of the selected slices. It
reaches each line once, and a line that a request installs after that point
is not covered, as the meeting points of ``doc/interface.rst`` state.

======= ========== ==== ========== ============================================
Bits    Field      Type Reset      Description
======= ========== ==== ========== ============================================
26:16   SET        RW   0          set for LOSS_CLEAR with ALL = 0
11:8    SLICES     RW   0          bit s selects slice s
4       ALL        RW   0          whole cache, or every set for LOSS_CLEAR
2:0     OP         RW   0          command, see below
======= ========== ==== ========== ============================================

The command codes are the values of ``maint_op_e``.

==== ============== ============================================================
OP   Name           Action
==== ============== ============================================================
0    FLUSH          recall private copies, write dirty lines back, invalidate
1    INVALIDATE     recall private copies, discard, invalidate
5    LOSS_CLEAR     clear the set loss flag of SET, or of every set with ALL
6    LOST_CLEAR     clear the lost-line table of each selected slice
==== ============== ============================================================

A write is refused when OP is 2, 3, 4 or 7, when SLICES is 0, or when
MAINT_STATUS.BUSY is not zero. Release sweeps are started through
FENCE_RELEASE and directory reads through DIR_READ_CTRL. Set bits above the
set index width of the configuration are ignored.

MAINT_START_LO, MAINT_START_HI, MAINT_END_LO, MAINT_END_HI (0x0104 to 0x0110)
-----------------------------------------------------------------------------

======= ========== ==== ========== ============================================
Bits    Field      Type Reset      Description
======= ========== ==== ========== ============================================
31:0    ADDR_LO    RW   0          address bits 31:0 (the _LO registers)
7:0     ADDR_HI    RW   0          address bits 39:32 (the _HI registers)
======= ========== ==== ========== ============================================

MAINT_STATUS (0x0114)
---------------------

BUSY[s] is set by the command write for every selected slice and clears when
that slice has finished. DONE[s] is set in the same cycle.

======= ========== ==== ========== ============================================
Bits    Field      Type Reset      Description
======= ========== ==== ========== ============================================
11:8    DONE       W1C  0          slice s finished a command
3:0     BUSY       RO   0          slice s is running a command
======= ========== ==== ========== ============================================

Directory Read
==============

A directory read copies the 16 directory entries of one set of one slice, with
their RRIP values, into DIR_READ_DATA. It runs through the pipeline like any
operation, so it sees transient states and the newest copy of the set. A set
with an uncorrectable entry is recalled first, as any operation on it would
do, and then reads as 16 invalid ways.

DIR_READ_CTRL (0x0120)
----------------------

A write starts the read. A write is refused while DIR_READ_STAT.BUSY is set.
Set bits above the set index width of the configuration are ignored.

======= ========== ==== ========== ============================================
Bits    Field      Type Reset      Description
======= ========== ==== ========== ============================================
13:12   SLICE      RW   0          slice to read
10:0    SET        RW   0          set to read
======= ========== ==== ========== ============================================

DIR_READ_STAT (0x0124)
----------------------

======= ========== ==== ========== ============================================
Bits    Field      Type Reset      Description
======= ========== ==== ========== ============================================
1       DONE       W1C  0          read finished, DIR_READ_DATA valid
0       BUSY       RO   0          read in progress
======= ========== ==== ========== ============================================

DIR_READ_DATA (0x0180 + 8w, 0x0184 + 8w)
----------------------------------------

Way w of the set fills two words. DIR_READ_DATA keeps its contents until the
next directory read starts, and reads as zero from reset to the first read.
The fields are those of ``dir_entry_t``.

======== ========== ==== ===== ================================================
Word     Bits       Type Reset Description
======== ========== ==== ===== ================================================
2w       25:0       RO   0     TAG, address bits 39:17 (39:14 with 256 sets),
                               low aligned
2w+1     25:24      RO   0     RRIP value
2w+1     21         RO   0     POISON
2w+1     20         RO   0     DIRTY, the LLC copy differs from memory
2w+1     19:8       RO   0     SHARERS, bit a for agent a
2w+1     7:4        RO   0     OWNER
2w+1     3:0        RO   0     STATE, ``dir_state_e``
======== ========== ==== ===== ================================================

In an invalid way only STATE is defined, and the other fields are free.
Outside S, SMA and SIA, SHARERS names no unfenced agent, and in SMA and SIA it
holds the sharers of the S line that the transaction started from. The
SHARERS bits of fenced agents are free in every state.

Errors and Interrupt
====================

Every error event of the block carries a class (``err_class_e``), a source
where one is known, a slice where one is involved, a 40-bit address and a
16-bit syndrome. Each event sets the sticky status bit of its class and adds
one to the counter of its class. Its record (class, source, slice, address
and syndrome) goes to the first-error capture, if that is empty, and to the
log FIFO. An event found at an input port records the port's own source
number (agent *a*, or 12 + *p* for DMA port *p*) with SOURCE_VALID set, no
slice, and the address field of the header.

Counting Rule
-------------

Status bits and counters see every event exactly once, however many events
happen in one cycle and from however many ports, slices and units. A forward
timeout is one event for each agent that it fences. A message that fails at
ingress is one event, of the first failing check. One tag read or one data
read of an operation is one event however many ways or words it corrects,
and it has the class of a double error if any of them is uncorrectable.
Events are counted without their records, because every port, egress queue
and slice passes the number of events of each class on to the counters in
every cycle. A counter and a status bit reflect an event no later than eight
cycles after the cycle in which it happened.

Each counter is 32 bits wide and saturates. An event that would carry a
counter past 0xFFFF_FFFF leaves it at 0xFFFF_FFFF, and only a clearing write
returns it to zero.

Records travel separately and reach the capture and the log one per cycle.
Every source holds one record until the log path takes it. A record is lost
when its source has another event before the held record has left, when a
tracker that still holds timeout records is reused, or when the record finds
the log FIFO full. A lost record always sets ERR_LOG_STATUS.OVERFLOW, so while
OVERFLOW is 0 the log has lost no record. Records of events that happen in one
cycle in several sources are taken in a free order.

Error Classes
-------------

The following table gives the class codes, their reset mask and their
syndrome. The outcome of each error at the ports is defined in the interface
specification (Error Outcomes).

===== ==================== ===== ===============================================
Code  Class                Mask  Syndrome
===== ==================== ===== ===============================================
0     ERR_PARITY           0     [15:8] beat index (saturates at 255, header
                                 is 0), [7:0] failing parity groups
1     ERR_FORMAT           0     [15:8] reason code, [7:0] opcode
2     ERR_SOURCE           0     [3:0] source field of the header
3     ERR_PARTITION        0     [2:0] partition named
4     ERR_FENCED           0     [7:0] opcode
5     ERR_UNEXPECTED       0     [15:8] tracker ID, [7:0] opcode
6     ERR_DUPLICATE        0     [7:0] tracker ID (the agent's own tag)
7     ERR_FWD_TIMEOUT      0     [7:0] home tracker ID
8     ERR_EGRESS_TIMEOUT   0     [0] plane (0 forward, 1 response out)
9     ERR_TAG_CORRECTED    1     [11:8] way, [6:0] SECDED syndrome
10    ERR_TAG_DOUBLE       0     [11:8] way, [6:0] SECDED syndrome
11    ERR_DATA_CORRECTED   1     [14:12] word, [11:8] way, [7:0] syndrome
12    ERR_DATA_DOUBLE      0     [14:12] word, [11:8] way, [7:0] syndrome
13    ERR_AXI_READ         0     [2] RUSER poison, [1:0] RRESP, both of the
                                 first failing beat of the line
14    ERR_AXI_WRITE        0     [1:0] BRESP of the first failed write
15    ERR_AXI_WRITE_LOST   0     [4] lost-line table full, [1:0] BRESP
16    ERR_BUF_PARITY       0     [15:0] failing parity groups of the line
17    ERR_SET_LOSS         0     [15:0] ways that were unreadable
===== ==================== ===== ===============================================

The format reason codes are 1 (opcode not defined on this plane), 2 (message
length does not match the opcode, or ``last`` misplaced), 3 (reserved header
bit set), 4 (DMA length 0 or above 4,096, or a burst past the top of the
address space) and 5 (address bits 5:0 not zero on an agent message that
names a line, which is every agent message except the Inv-Set ack).
Inv-Set data outside the recalled set is ERR_UNEXPECTED. For ERR_SET_LOSS
and ERR_TAG_DOUBLE the address holds the set index at bits 16:6 and zero
elsewhere. For ERR_DATA_CORRECTED and
ERR_DATA_DOUBLE the word is the 64-bit word of the line (0 to 7), and the
address is that of the line whose data was read. For the read of a victim
this is the victim line, not the line of the miss that evicts it. When several
ways of one tag read or several words of one data read fail, the syndrome
names the lowest of them. ERR_BUF_PARITY checks, and names, only the parity
groups whose four bytes are all written by the operation. ERR_FWD_TIMEOUT
records the fenced agent as source, the slice of the tracker and the line
address of the tracker, which for a set recall holds the set index with every
tag bit set. ERR_EGRESS_TIMEOUT records the agent as source, no slice, and the
address of the message at the head of the queue when the counter reaches the
limit. A slice that ends
a request of a fenced agent with an error response logs ERR_FENCED with the
line address. Its opcode is that of the request when the request reaches
stage P or completes on answers of agents, and 0x30 (the Data response it
replaces) when it completes on its memory read.

ERR_AXI_WRITE_LOST sets bit 4 when the lost-line table of its slice holds
all 16 records at the time the slice takes the failed retry's response,
before the line is inserted (interface specification, Lost-Line Table). The
line then widens a record unless one already covers it. Bit 4 tells no more
than this. Lines lost just before, whose records are not yet placed, are not
counted, so a line logged with bit 4 clear can still widen a record. After
a LOST_CLEAR that takes effect before the insert, the line has a record of
its own although bit 4 is set. Bits 1:0 hold the BRESP of the failed retry.

ERR_STATUS (0x0200)
-------------------

======= ========== ==== ========== ============================================
Bits    Field      Type Reset      Description
======= ========== ==== ========== ============================================
17:0    CLASS      W1C  0          bit c set by any event of class c
======= ========== ==== ========== ============================================

An event in the cycle of a clearing write or in the eight cycles before it
may set its bit again after the write.

ERR_MASK (0x0204)
-----------------

A set mask bit keeps class c from the interrupt. It does not affect status,
counters, capture or log. Bits 15 (ERR_AXI_WRITE_LOST) and 17 (ERR_SET_LOSS)
are RO zero, because data has been lost and software must always hear of it.

======= ========== ==== ============ ==========================================
Bits    Field      Type Reset        Description
======= ========== ==== ============ ==========================================
17:0    CLASS      RW   0x0000_0A00  bit c masks class c (15 and 17 RO 0)
======= ========== ==== ============ ==========================================

ERR_FIRST_INFO, ERR_FIRST_ALO, ERR_FIRST_AHI, ERR_FIRST_SYND (0x0208 to 0x0214)
-------------------------------------------------------------------------------

The first event taken while VALID is 0 is captured and held. Writing 1 to
VALID re-arms the capture, and the next event is captured. The other fields
read as zero while VALID is 0.

========== ======= ============ ==== ===== ====================================
Register   Bits    Field        Type Reset Description
========== ======= ============ ==== ===== ====================================
INFO       31      VALID        W1C  0     an event is captured
INFO       18      SLICE_VALID  RO   0     SLICE is meaningful
INFO       17:16   SLICE        RO   0     slice of the event
INFO       12      SOURCE_VALID RO   0     SOURCE is meaningful
INFO       11:8    SOURCE       RO   0     source of the event (0 to 15)
INFO       4:0     CLASS        RO   0     ``err_class_e``
ALO        31:0    ADDR         RO   0     address bits 31:0
AHI        7:0     ADDR         RO   0     address bits 39:32
SYND       15:0    SYNDROME     RO   0     syndrome, see Error Classes
========== ======= ============ ==== ===== ====================================

Log FIFO
--------

The log FIFO holds 16 records, each with the fields of the first-error
capture. ERR_LOG_INFO, ERR_LOG_ALO, ERR_LOG_AHI and ERR_LOG_SYND show the
oldest record, and all four read as zero when the FIFO is empty. A record that
arrives while the FIFO holds 16 records is not stored and sets OVERFLOW, and
so does a record lost before it reaches the FIFO (`Counting Rule`_).

============= ======= ========== ==== ===== ===================================
Register      Bits    Field      Type Reset Description
============= ======= ========== ==== ===== ===================================
LOG_STATUS    8       OVERFLOW   W1C  0     a record was lost
LOG_STATUS    4:0     COUNT      RO   0     records held (0 to 16)
LOG_POP       0       POP        WO   0     writing 1 removes the oldest record
LOG_INFO      31      VALID      RO   0     a record is present
LOG_INFO      18:0    as INFO    RO   0     fields as in ERR_FIRST_INFO
LOG_ALO       31:0    ADDR       RO   0     address bits 31:0
LOG_AHI       7:0     ADDR       RO   0     address bits 39:32
LOG_SYND      15:0    SYNDROME   RO   0     syndrome
============= ======= ========== ==== ===== ===================================

A pop of an empty FIFO has no effect. A pop and an arriving record in the same
cycle both take effect, so a full FIFO then stores the record.

ERR_COUNT[c] (0x0280 + 4c)
--------------------------

Each class has a 32-bit event counter, counted and saturated as `Counting
Rule`_ states.

======= ========== ==== ========== ============================================
Bits    Field      Type Reset      Description
======= ========== ==== ========== ============================================
31:0    EVENTS     WC   0          events of class c since the last clear
======= ========== ==== ========== ============================================

An event in the cycle of a clearing write or in the eight cycles before it may
or may not be counted.

IRQ_STATUS (0x0230) and IRQ_ENABLE (0x0234)
-------------------------------------------

The interrupt output ``irq`` is a level. It is high when any bit is set in
both IRQ_STATUS and IRQ_ENABLE. It is registered, so it rises one cycle after
its cause is visible in IRQ_STATUS and falls one cycle after the cause is
cleared.

=========== ======= ============= ==== ===== ==================================
Register    Bits    Field         Type Reset Description
=========== ======= ============= ==== ===== ==================================
IRQ_STATUS  3       DIR_DONE      RO   0     DIR_READ_STAT.DONE
IRQ_STATUS  2       RELEASE_DONE  RO   0     OR of FENCE.RELEASED
IRQ_STATUS  1       MAINT_DONE    RO   0     OR of MAINT_STATUS.DONE
IRQ_STATUS  0       ERROR         RO   0     OR of ERR_STATUS and not ERR_MASK
IRQ_ENABLE  3:0     ENABLE        RW   0x1   bit i enables IRQ_STATUS bit i
=========== ======= ============= ==== ===== ==================================

Each cause is cleared at its source register. IRQ_STATUS is RO as a whole, so
a write to it is refused.
