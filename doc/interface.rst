====================================
Eurydome-LLC Interface Specification
====================================

.. sectnum::

Overview
========

``eyd_llc`` is the coherent home node of the memory tile. It holds an 8 MiB,
16-way inclusive last-level cache with a directory, split into four slices of
2 MiB. Twelve coherent agents (cores 0 to 7, accelerators 8 to 11) and four DMA
ports (sources 12 to 15) connect to it, and each slice has its own AXI4 master
toward one DDR channel controller. One APB4 port serves the registers of
``doc/registers.rst``.

The block has one clock (``clk``) and one synchronous active-low reset
(``rst_n``). Every message travels between an agent and the home. An owner
answers a forward to the home, which sends the data on to the requester, and
the home collects every Inv-Ack. The protocol is the extended MESI directory
protocol of "Pipelining an Open-Source Last-Level Cache" (OSCAR 2023, Table I),
with a Valid state, the transient states of `Home Protocol`_ and the
containment rules of `Timeouts and Fences`_ and `Error Outcomes`_.

In this document *r* is the requester, *o* the owner recorded in the
directory, *Sh* the recorded sharers, *d* the dirty bit (the LLC copy differs
from memory) and *p* the poison bit of a line.

Ports
=====

Parameter
---------

The block has one parameter.

=========== =========== ===================================================
Name        Default     Meaning
=========== =========== ===================================================
``Sets``    2048        sets per slice (2048 full size, 256 layout build)
=========== =========== ===================================================

Port List
---------

The following table lists the ports of ``eyd_llc``. ``[NumAgents-1:0]`` ports
are indexed by agent, ``[NumDmaPorts-1:0]`` ports by DMA port and
``m_axi_*`` ports by slice. Agent *a* sends on index *a* of ``req_*`` and
``rsp_in_*`` and receives on index *a* of ``fwd_*`` and ``rsp_out_*``. DMA port
*p* is source 12 + *p*.

======================= ===== =========== =======================================
Port                    Dir   Width       Description
======================= ===== =========== =======================================
``clk``                 in    1           clock, 333 MHz target
``rst_n``               in    1           synchronous reset, active low
``req_valid``           in    12          request plane beat valid
``req_ready``           out   12          request plane beat taken
``req_data``            in    12 x 256    request plane beat
``req_parity``          in    12 x 8      even parity per 32 bits
``req_last``            in    12          last beat of a message
``rsp_in_valid``        in    12          response plane (agent to home) valid
``rsp_in_ready``        out   12          response plane taken
``rsp_in_data``         in    12 x 256    Inv-Ack, Data, Inv-Set data and ack
``rsp_in_parity``       in    12 x 8      even parity per 32 bits
``rsp_in_last``         in    12          last beat of a message
``fwd_valid``           out   12          forward plane valid
``fwd_ready``           in    12          forward plane taken
``fwd_data``            out   12 x 256    Fwd-GetS, Fwd-GetM, Inv, Put-Ack, Inv-Set
``fwd_parity``          out   12 x 8      even parity per 32 bits
``fwd_last``            out   12          last beat of a message
``rsp_out_valid``       out   12          response plane (home to agent) valid
``rsp_out_ready``       in    12          response plane taken
``rsp_out_data``        out   12 x 256    Data response, error response
``rsp_out_parity``      out   12 x 8      even parity per 32 bits
``rsp_out_last``        out   12          last beat of a message
``dma_req_valid``       in    4           DMA request valid
``dma_req_ready``       out   4           DMA request taken
``dma_req_data``        in    4 x 256     DMA header and write data
``dma_req_parity``      in    4 x 8       even parity per 32 bits
``dma_req_last``        in    4           last beat of a burst
``dma_rsp_valid``       out   4           DMA response valid
``dma_rsp_ready``       in    4           DMA response taken
``dma_rsp_data``        out   4 x 256     read data, write ack, error
``dma_rsp_parity``      out   4 x 8       even parity per 32 bits
``dma_rsp_last``        out   4           last beat of a message
``m_axi_ar*``           out   4 x ...     read address: ``arvalid``, ``arid`` (6),
                                          ``araddr`` (40), ``arlen``, ``arsize``,
                                          ``arburst``, with ``arready`` in
``m_axi_r*``            in    4 x ...     read data: ``rvalid``, ``rid``,
                                          ``rdata`` (256), ``rresp``, ``rlast``,
                                          ``ruser`` (poison), with ``rready`` out
``m_axi_aw*``           out   4 x ...     write address, as the read address,
                                          with ``awready`` in
``m_axi_w*``            out   4 x ...     write data: ``wvalid``, ``wdata`` (256),
                                          ``wstrb`` (32), ``wlast``, ``wuser``
                                          (poison), with ``wready`` in
``m_axi_b*``            in    4 x ...     write response: ``bvalid``, ``bid``,
                                          ``bresp``, with ``bready`` out
``psel``                in    1           APB4 select
``penable``             in    1           APB4 enable
``pwrite``              in    1           APB4 write
``paddr``               in    16          APB4 byte address
``pwdata``              in    32          APB4 write data
``pstrb``               in    4           APB4 write strobes
``pprot``               in    3           APB4 protection
``pready``              out   1           APB4 ready
``prdata``              out   32          APB4 read data
``pslverr``             out   1           APB4 error
``irq``                 out   1           interrupt, level, active high
======================= ===== =========== =======================================

Handshake
---------

Every plane moves one beat per cycle in which ``valid`` and ``ready`` are both
high. A sender keeps ``valid`` and the beat stable until it is taken, and
``valid`` never depends on ``ready``. The block keeps these rules on its
outputs. On its inputs the block samples a beat only in the cycle of its
handshake, so an input that changes while it waits has no other effect.

A message is every beat from the beat after the previous ``last`` up to and
including the next beat with ``last`` high. Beats of one message need not be
in consecutive cycles, and messages never interleave on one port. The block
offers ``ready`` on an input plane without waiting for any output of the
block, except that ``req_ready`` and ``dma_req_ready`` fall when the queue
behind them is full. ``rsp_in_ready`` never depends on the request plane or on
any output. An agent must likewise take ``fwd`` and ``rsp_out`` beats without
waiting for its own messages to be taken.

Messages
========

Beats and Parity
----------------

A beat is 256 data bits with 8 even-parity bits. ``parity[g]`` is the XOR of
``data[32g+31:32g]``, so a group with its parity bit has an even number of
ones. Parity covers every beat of every message on the six agent and DMA
planes, in both directions. In every data beat, byte *i* is ``data[8i+7:8i]``.
A line message is a header beat followed by two data beats. The first carries
line bytes 0 to 31 and the second bytes 32 to 63. Header-only messages are one
beat. The AXI ports carry no parity. Their poison travels in ``ruser`` and
``wuser``.

Header Layout
-------------

The header is the first beat of every message. Its fields are given in the
following table and in ``hdr_t``.

=========== ============ ======================================================
Bits        Field        Meaning
=========== ============ ======================================================
7:0         opcode       ``opcode_e``
11:8        source       sender: agent 0 to 11, DMA port 12 to 15
15:12       reserved     zero
23:16       tid          tracker ID (`Tracker IDs`_)
26:24       part         partition of the request
27          poison       the data of the message is poisoned
28          dirty        the data differs from what the sender received
30:29       grant        granted state of a Data response (``grant_e``):
                         1 S, 2 E, 3 M
31          reserved     zero
71:32       addr         byte address
84:72       length       DMA burst length in bytes, 1 to 4,096
86:85       stream       DMA stream
87          mode         DMA mode: 1 coherent, 0 LLC-coherent
89:88       inv_slice    slice of an Inv-Set
100:90      inv_set      set of an Inv-Set
255:101     reserved     zero
=========== ============ ======================================================

Each opcode uses the fields listed in `Opcodes`_. The block ignores the
unused fields of an inbound message and sends zero in the unused fields of an
outbound one. A reserved bit that is not zero is a format error.

Opcodes
-------

Opcode values are unique across planes. The following table gives every
opcode, its plane, its length in beats and the header fields it uses.

========== ================= ========== ====== ================================
Value      Opcode            Plane      Beats  Fields used
========== ================= ========== ====== ================================
0x01       GetS              req        1      source, tid, part, addr
0x02       GetM              req        1      source, tid, part, addr
0x03       PutS              req        1      source, tid, addr
0x04       PutM              req        3      source, tid, addr, poison
0x10       Fwd-GetS          fwd        1      tid (home), addr
0x11       Fwd-GetM          fwd        1      tid (home), addr
0x12       Inv               fwd        1      tid (home), addr
0x13       Put-Ack           fwd        1      tid (the agent's), addr
0x14       Inv-Set           fwd        1      tid (home), inv_slice, inv_set
0x20       Inv-Ack           rsp_in     1      source, tid (home), addr
0x21       Data              rsp_in     3      source, tid (home), addr, poison,
                                               dirty
0x22       Inv-Set data      rsp_in     3      source, tid (home), addr, poison
0x23       Inv-Set ack       rsp_in     1      source, tid (home)
0x30       Data response     rsp_out    3      tid (the agent's), addr, grant,
                                               poison
0x31       Error response    rsp_out    1      tid (the agent's), addr
0x40       DMA read          dma_req    1      source, tid, part, addr, length,
                                               stream, mode
0x41       DMA write         dma_req    1+n    as DMA read, then n data beats
0x50       DMA read data     dma_rsp    3      tid, addr, stream, poison
0x51       DMA write ack     dma_rsp    1      tid, addr, stream, poison
0x52       DMA error         dma_rsp    1      tid, addr, stream
========== ================= ========== ====== ================================

The address of every coherence message (request, forward, Inv-Ack, Data,
Inv-Set data, responses) is the line address with bits 5:0 zero. The
Inv-Set ack names no line, so its address field is ignored like any other
unused field. A DMA header holds the byte address of the first byte. DMA
read data carries the line address, and the DMA write ack and DMA error
carry the address of the burst header.

Tracker IDs
-----------

On a request from an agent, ``tid`` is the agent's own tag, and the home
echoes it in the Data response, Put-Ack or error response. On a forward, Inv
or Inv-Set the home sends its own ID, ``{slice[1:0], tracker[5:0]}``, and the
agent echoes it in the Inv-Ack, Data, Inv-Set data and Inv-Set ack. The block
routes an inbound response to the slice named by ``tid[7:6]``. On a DMA burst
``tid`` is the burst tag, echoed in every response to the burst.

Address Mapping
===============

A line is 64 bytes. The slice of a line is an XOR fold of its address:
``slice[b]`` is the XOR of address bits 6+b, 8+b, 10+b, up to 38+b
(``slice_of``). Within the slice the set index and tag are taken from the
address as shown in the following table (``set_of``, ``tag_of``).

========= ========== =========== ================= ===========================
Sets      Set index  Tag         Capacity / slice  Total
========= ========== =========== ================= ===========================
2048      addr[16:6] addr[39:17] 2 MiB             8 MiB
256       addr[13:6] addr[39:14] 256 KiB           1 MiB
========= ========== =========== ================= ===========================

The following examples can be used to check an implementation.

================= ===== ============ ============ ============ ============
Address           Slice Set (2048)   Tag (2048)   Set (256)    Tag (256)
================= ===== ============ ============ ============ ============
0x00_0000_0040    1     0x001        0x000000     0x01         0x0000000
0x00_0000_0100    1     0x004        0x000000     0x04         0x0000000
0x00_0002_0000    2     0x000        0x000001     0x00         0x0000008
0x12_3456_7880    0     0x1E2        0x091A2B     0xE2         0x048D159
0xFF_FFFF_FFC0    3     0x7FF        0x7FFFFF     0xFF         0x3FFFFFF
================= ===== ============ ============ ============ ============

Home Protocol
=============

Directory
---------

Each line in the LLC has a directory entry with its tag, state, owner,
12-bit sharer vector, dirty bit and poison bit, protected by SECDED
(``dir_entry_t``). The stable states are I, V, S, E and M. A line with a live
transaction is in one of the transient states of the following table, which
the home writes when it sends the messages and leaves when the transaction
completes.

======= ======================================== ================================
State   Entered by                               Waits for
======= ======================================== ================================
SD      GetS to E or M                           o's Data or Inv-Ack
MD      GetM to E or M                           o's Data or Inv-Ack
SMA     GetM to S with other sharers             Inv-Acks of Sh without r
SIA     eviction, flush, invalidate or coherent  Inv-Acks of Sh
        DMA on S
EID     the same on E                            o's Data or Inv-Ack
MID     the same on M                            o's Data or Inv-Ack
======= ======================================== ================================

A miss has no transient state. It writes E (GetS), M (GetM) or V (DMA) with
the requester as owner where one applies, issues its memory read and keeps
every later operation on the line waiting until the fill has been written
and answered. E and M are treated alike by the home, because an E owner may
move to M without telling it.

Fenced agents (`Fences`_) count as absent from every sharer vector and owner
field. The home sends them nothing, and a line whose recorded owner is fenced
is handled as a lost copy (`Poison and Dirty Rules`_) when it is next used.

Requests on Stable States
-------------------------

The following table gives the outcome of an agent request from an unfenced
requester *r*. "Data(g)" is a Data response with grant *g*, from the LLC copy
unless stated. Every Put is answered with a Put-Ack on the forward plane.

.. list-table::
   :header-rows: 1
   :widths: 8 23 23 23 23

   * - State
     - GetS
     - GetM
     - PutS
     - PutM
   * - I (miss)
     - read memory, Data(E) with the memory data, o = r, E
     - read memory, Data(M) with the memory data, o = r, M
     - Put-Ack, nothing allocated
     - Put-Ack, data dropped, nothing allocated
   * - V
     - Data(E), o = r, E
     - Data(M), o = r, M
     - Put-Ack, no change
     - Put-Ack, data dropped, no change
   * - S
     - Data(S), Sh += r, S
     - Sh without r empty: Data(M), o = r, Sh = 0, M. Otherwise Inv to Sh
       without r, SMA
     - r in Sh: Sh -= r, V if Sh is then empty, Put-Ack. Otherwise Put-Ack,
       no change
     - as PutS, data dropped
   * - E, M with r != o
     - Fwd-GetS to o, SD
     - Fwd-GetM to o, MD
     - Put-Ack, no change (stale)
     - Put-Ack, data dropped, no change (stale)
   * - E, M with r = o
     - error response, no change, ERR_UNEXPECTED
     - error response, no change, ERR_UNEXPECTED
     - E: the owner gives up a clean copy, o cleared, V, Put-Ack. M: error
       response, no change, ERR_UNEXPECTED
     - write the data to the LLC, d = 1, p = poison flag of the PutM, o
       cleared, V, Put-Ack

A GetS or GetM on a line present in the LLC touches its RRIP value. A miss
that needs a way takes a victim first (`Victim Choice and RRIP`_). A PutS or
PutM that names a line not present in the LLC is stale and gets its Put-Ack.

DMA Lines on Stable States
--------------------------

A DMA burst is split into line operations (`DMA`_). The following table
gives the outcome of one line operation. A full mask covers all 64 bytes of
the line, and a partial mask any fewer.

.. list-table::
   :header-rows: 1
   :widths: 10 22 24 20 24

   * - State
     - Coherent read
     - Coherent write
     - LLC-coherent read
     - LLC-coherent write
   * - I (miss)
     - read memory, DMA read data with the memory data, V, d = 0
     - full: write the LLC, V, d = 1, p = 0. Memory is read only when the
       replaced way must be written back. That read's data is discarded,
       and an error on it is logged as ERR_AXI_READ without poisoning the
       line. Partial: read memory, merge the DMA bytes into
       it, V, d = 1, p = memory poison
     - as coherent
     - as coherent
   * - V
     - DMA read data from the LLC
     - full: write, d = 1, p = 0. Partial: merge into the LLC copy, d = 1, p
       unchanged
     - as coherent
     - as coherent
   * - S
     - Inv to Sh, SIA, then as V
     - Inv to Sh, SIA, then as V
     - as V, state and Sh unchanged
     - as V, state and Sh unchanged
   * - E, M
     - Fwd-GetM to o, EID or MID, then as V with o's data
     - Fwd-GetM to o, EID or MID, then as V with o's data under the inverse
       of the DMA mask
     - as V, state and o unchanged
     - as V, state and o unchanged

In LLC-coherent mode the home sends no forward, because software has flushed
the private caches. If it has not, a private copy may be stale, and that is
the software's error.

Eviction and Maintenance on Stable States
-----------------------------------------

An eviction (a victim), a flush and an invalidate of a line run as shown in
the following table. "Write memory" writes the line with ``wuser`` equal to
*p*.

.. list-table::
   :header-rows: 1
   :widths: 10 30 30 30

   * - State
     - Evict
     - Flush
     - Invalidate
   * - I
     - not chosen
     - nothing
     - nothing
   * - V
     - write memory if d, I
     - write memory if d, I
     - I, data discarded
   * - S
     - Inv to Sh, SIA, then as V
     - Inv to Sh, SIA, then as V
     - Inv to Sh, SIA, then I
   * - E, M
     - Fwd-GetM to o, EID or MID, then as V
     - Fwd-GetM to o, EID or MID, then as V
     - Fwd-GetM to o, EID or MID, then I with o's data discarded

A victim's own transient state is kept by its victim tracker, because its
way already holds the new line.

Victim Writeback
----------------

An eviction writes memory at most once. A victim whose line no unfenced agent
holds (V, S whose sharers are all fenced, or E and M whose owner is fenced)
is written when it is chosen, if d is set or its owner is fenced. A victim
with live holders is recalled first, and its write, if any, is issued after
the recall completes, that is after the last Inv-Ack or Data of the recall is
taken on ``rsp_in`` or the forward timeout has fenced the missing holders.
No write for that eviction is issued before. The following table gives the
write of a recalled victim.

=========== ================================ ==================================
Victim      Answers                          Write to memory
=========== ================================ ==================================
E, M        o's Data with ``dirty`` = 1      o's data, ``wuser`` = Data poison
E, M        o's clean Data or Inv-Ack, d = 1 the LLC copy, ``wuser`` = p
E, M        o's clean Data or Inv-Ack, d = 0 none
E, M        timeout or fence of o            the LLC copy, ``wuser`` = 1
S           every Inv-Ack or timeout, d = 1  the LLC copy, ``wuser`` = p
S           every Inv-Ack or timeout, d = 0  none
=========== ================================ ==================================

The data beats of a write with ``wuser`` = 1 are undefined. A memory read of
the victim line, by any operation ordered after the eviction, is issued only
after the write has been answered without error or has been recorded as lost,
or, where no write is made, after the recall has completed.

Responses and Transient States
------------------------------

Every request, DMA line, Put and maintenance operation on a line in a
transient state waits behind the live transaction and runs against the state
it leaves. A Put that was sent before a crossing forward therefore finds the
sender no longer owner and is acknowledged as stale. A way in a transient
state, or with a live transaction, is never chosen as a victim. The following
table gives the effect of each answer. "Timeout" means that the forward
timeout expired (`Forward Timeout`_) or that a pending agent was fenced.

.. list-table::
   :header-rows: 1
   :widths: 8 30 30 32

   * - State
     - o's Data (or a sharer's Inv-Ack in SMA, SIA)
     - o's Inv-Ack
     - Timeout
   * - SD
     - write the LLC if Data is dirty (d = 1, p = Data poison), Data(S)
       with o's data, Sh = {o, r}, S
     - Data(S) from the LLC, Sh = {r}, S
     - o's copy lost: d = 1, p = 1, Data(S) poisoned, Sh = {r}, S
   * - MD
     - write the LLC if Data is dirty (d = 1, p = Data poison), Data(M)
       with o's data, o = r, M
     - Data(M) from the LLC, o = r, M
     - o's copy lost: d = 1, p = 1, Data(M) poisoned, o = r, M
   * - SMA
     - clear the sender's bit. When none is left, Data(M), o = r, Sh = 0, M
     - (only sharers are pending)
     - the missing sharers are fenced, then as when none is left
   * - SIA
     - clear the sender's bit. When none is left, continue the eviction,
       flush, invalidate or DMA line as on V with Sh = 0
     - (only sharers are pending)
     - the missing sharers are fenced, then as when none is left
   * - EID, MID
     - write the LLC if Data is dirty (d = 1, p = Data poison), then
       continue as on V with o's data. A DMA write keeps its own bytes and takes o's data only under the
       inverse of its mask
     - continue as on V with the LLC copy
     - o's copy lost: d = 1, p = 1, then continue as on V

A response is accepted only when its ``tid`` names a live tracker of the slice
that waits for the sender, its address is the tracker's line, and its opcode
is allowed for the sender. Data is allowed only from the one agent the tracker
names as owner, and sharers may only send Inv-Ack. Inv-Set data and ack are
allowed only for a set recall (`Set Recall`_). Any other response is
unexpected: it is dropped, the directory is not touched and ERR_UNEXPECTED is
logged.

An Inv-Ack or Data for a line in a stable state finds no tracker waiting for
it and is unexpected. Memory data never meets a transient state, because a
miss has none. A DMA write with a full mask ends with p = 0 even after a lost
copy, because it replaces every byte. Continuing "as on V" includes the DMA response and,
for an eviction or flush, the write to memory.

Memory Data
-----------

A miss gets its data from an AXI read of one line. The fill is written to the
LLC and answered as the following table shows. The fill is poisoned when
either beat has an error response (`Memory Interface`_) or ``ruser`` high,
when the line is covered by a record of the lost-line table
(`Lost-Line Table`_), or when the set loss flag of its set is set
(`Set Recall`_).

=================== ===================================== =====================
Miss                Fill without poison                   Poisoned fill
=================== ===================================== =====================
GetS                Data(E), E, d = 0, p = 0              Data(E) poisoned,
                                                          p = 1
GetM                Data(M), M, d = 0, p = 0              Data(M) poisoned,
                                                          p = 1
DMA read            DMA read data, V, d = 0, p = 0        poison flag set, p = 1
DMA partial write   merge under the mask, V, d = 1, p = 0 merged, p = 1, d = 1
=================== ===================================== =====================

A fill poisoned by the lost-line table or the set loss flag also sets d, so a
later eviction writes the poison back to memory. An AXI read error does not
set d, because memory may still hold good data. ERR_AXI_READ is logged once
per line for an AXI error or ``ruser``.

Victim Choice and RRIP
----------------------

Each way has a 2-bit RRIP value. A fill or allocation sets it to 2, and a
hit by a GetS, GetM or DMA line sets it to 0. A miss chooses its victim among
the eligible ways, which are the ways that its partition mask (``PART_WAYS``)
allows and that are neither transient nor held by a live transaction. If an
eligible way is invalid, the invalid eligible way with the lowest index is
taken, and the RRIP value of no other way changes. Otherwise the victim is
taken from the eligible ways in V, or from every eligible way when none is in
V. Among those the way with the highest RRIP value is taken, the lowest way
index on a tie. If that value is below 3, every other way that the partition
mask allows, eligible or not, is raised by 3 minus that value, and a value
saturates at 3. Ways outside the mask keep their values, so a partition never
ages the lines of ways that it cannot use. The new values are written when
the victim's way is allocated. A miss that finds no eligible way waits on its
set and is retried when a way of the set frees.

Poison and Dirty Rules
----------------------

A line is poisoned when its data can no longer be trusted. The poison bit is
set by a double-bit data error, a poisoned fill, a poisoned PutM, Data or
Inv-Set data from an agent, a line or fill buffer parity error and a lost E or
M copy. A lost copy is an owner that timed out or was fenced, whether this is found
by the waiting tracker, by a later operation on the line or by a release
sweep. A lost copy sets d together with p, so the eviction writes the poison to memory with
``wuser``. A write of every byte (PutM, owner Data, full-mask DMA write) takes
the poison flag of the new data, and a partial DMA write keeps p. A partial
DMA write whose read of the line finds a double-bit error leaves the line
poisoned, and its write ack carries the poison flag. A clean poisoned line is
dropped on eviction without a write, because memory still holds its last good
data.

The dirty bit means that the LLC copy differs from memory. It is set by PutM,
by dirty owner Data, by a DMA write, by a lost copy and by a fill poisoned
from the lost-line table or the set loss flag. It is cleared only when the
line leaves the LLC.

Every Data response, DMA read data and owner-data transfer carries the poison
bit of the line. The data beats of a poisoned line are sent with correct
parity, and their contents are undefined.

Agent Obligations
=================

An agent's private cache follows the L2 side of the protocol, which the
following table states. "Data(g)" is a Data response with grant *g*. An agent
answers Fwd-GetS with Data, and Fwd-GetM with Data, or with Inv-Ack when its
copy is clean (it has not written the data it received). The Data carries
``dirty`` = 1 when the agent wrote the line and ``poison`` as held. A cell
"cannot occur" names a message that a conforming home never sends in that
state.

.. list-table::
   :header-rows: 1
   :widths: 9 15 13 13 11 9 14 16

   * - State
     - Core action
     - Fwd-GetS
     - Fwd-GetM
     - Inv
     - Put-Ack
     - Inv-Set on a line of the set
     - Data response
   * - I
     - load: GetS, IS_D. Store: GetM, IM_D
     - cannot occur
     - cannot occur
     - Inv-Ack, I
     - cannot occur
     - no action
     - cannot occur
   * - S
     - load hits. Store: GetM, SM_D. Drop: silent to I, or PutS, SI_A
     - cannot occur
     - cannot occur
     - Inv-Ack, I
     - cannot occur
     - I
     - cannot occur
   * - E
     - load hits. Store: M, silently. Drop: PutS, EI_A
     - Data, S
     - Data or Inv-Ack, I
     - cannot occur
     - cannot occur
     - I
     - cannot occur
   * - M
     - hits. Drop: PutM, MI_A
     - Data, S
     - Data, I
     - cannot occur
     - cannot occur
     - Inv-Set data, I
     - cannot occur
   * - IS_D
     - stall
     - defer
     - defer
     - Inv-Ack, IS_D_I
     - cannot occur
     - IS_D_I
     - Data(S): S. Data(E): E. Then deferred forwards
   * - IS_D_I
     - stall
     - defer
     - defer
     - Inv-Ack
     - cannot occur
     - no action
     - Data(S): one load, I. Data(E): one load, PutS, EI_A, then deferred
       forwards
   * - IM_D
     - stall
     - defer
     - defer
     - Inv-Ack
     - cannot occur
     - IM_D_I
     - Data(M): M, store, then deferred forwards
   * - IM_D_I
     - stall
     - defer
     - defer
     - Inv-Ack
     - cannot occur
     - no action
     - Data(M): one store, PutM, MI_A, then deferred forwards
   * - SM_D
     - load hits
     - defer
     - defer
     - Inv-Ack, IM_D
     - cannot occur
     - IM_D_I
     - Data(M): M, store, then deferred forwards
   * - MI_A
     - stall
     - Data, SI_A
     - Data, II_A
     - cannot occur
     - I
     - Inv-Set data, II_A
     - cannot occur
   * - EI_A
     - stall
     - Data, SI_A
     - Data or Inv-Ack, II_A
     - cannot occur
     - I
     - II_A
     - cannot occur
   * - SI_A
     - stall
     - cannot occur
     - cannot occur
     - Inv-Ack, II_A
     - I
     - II_A
     - cannot occur
   * - II_A
     - stall
     - cannot occur
     - cannot occur
     - Inv-Ack
     - I
     - no action
     - cannot occur

An error response to a request ends the request, and the line goes to I. The
rules behind the table are these:

* An agent has at most one live request per line. A request is live from
  the cycle in which its header is taken up to and including the cycle in
  which the last beat of its Data response, Put-Ack or error response is
  taken. A request that is dropped or answered with ERR_DUPLICATE is never
  live. `Duplicate Requests`_ gives the outcome of a second request.
* Only S may be dropped silently, so sharer vectors are supersets. An Inv is
  therefore acknowledged in every state. An Inv in IM_D or SM_D belongs to a
  transaction ordered before the agent's own request. An Inv in IS_D belongs
  either to such a transaction or to a later one that overtook the agent's
  own Data(S).
* A forward that arrives before the data of the agent's own request is
  deferred until that data has arrived and the waiting access is done, then
  answered. A forward can reach an agent in IS_D, because the home records a
  GetS granted E as owner before the data arrives.
* An Inv that arrives while a GetS waits for data is acknowledged at once.
  Data granting S then serves one load and the line ends in I. Data granting E
  serves one load, after which the agent sends a clean PutS as owner and keeps
  the data to answer forwards until the Put-Ack (EI_A), because the home may
  still record it as owner.
* An Inv-Set names a slice and a set. It covers every line of the agent whose
  address maps to that slice and set under the block's ``Sets`` (readable in
  ``CONFIG.SET_BITS``). The agent sends one Inv-Set data message for each
  line it holds in M or MI_A, invalidates the lines as the table shows, and
  then sends one Inv-Set ack. IM_D_I handles a GetM whose data may have been
  granted before the recall: the data serves one store and goes back at once
  with a PutM. The agent cannot tell whether its GetM was ordered before the
  recall or waited behind it, so it does the same in both cases. The PutM of
  a GetM ordered after the recall finds the agent recorded as owner and is
  written as any PutM. That of a GetM ordered before it finds the line
  invalid and is acknowledged as stale, so the store is lost and only the set
  loss flag marks the line.
* An agent answers every forward, Inv and Inv-Set within the forward timeout
  (`Forward Timeout`_), and takes at least one beat in every 16 cycles in which one
  of its egress planes offers a beat (`Egress Timeout`_).
* Every message names the agent's own number in ``source``, line-aligned
  addresses and a partition that ``SRC_PARTS`` allows.
* The poison flag stays with the data in the private cache and returns in
  PutM, Data and Inv-Set data.
* An agent is reset with the block, and before its fence is released it is
  reset with an empty cache. From that reset until ``FENCE.RELEASED`` is set
  for it, the agent sends nothing and takes every beat offered to it on
  ``fwd`` and ``rsp_out``, and it discards those messages.

Ordering
========

Serialization
-------------

Each line belongs to one slice, and that slice is the serialization point of
the line. A request, a DMA line or a maintenance operation is ordered when it
gets its tracker in stage A of the slice. Requests to one line from different
sources that reach the slice close together are ordered freely, and the
outcome is that of running the requests one at a time in that order. The
slice sends no message for a later operation on a line until the earlier one
has sent its last message (its Data response, Put-Ack, DMA response, error
response or the write of its line), so same-line operations complete in
order. An operation has its turn on the line when every operation ordered
ahead of it there has completed. It reads the line's state and sends its
first message at its turn, not when it is ordered.

The order can be read at the ports. For each operation, the first message
that the home sends, to an agent or to memory, leaves the slice in
serialization order. On AXI this order is seen exactly, and so it is among
the messages of one slice in one egress queue, which is FIFO per agent and
plane. Messages in different egress queues can be offered in a different
order when a queue is held up. A testbench recovers the order from the
content of those first messages, which differs with the order (for example,
of two GetS to a line in I, the first reads memory and the second sends
Fwd-GetS to the first requester).

Meeting Points
--------------

The following table gives the outcome wherever operations meet on one address
or resource.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Meeting
     - Outcome
   * - Requests to one line from different sources
     - serialized in the slice, order free, each completes after the one
       before it
   * - Two requests of one agent to different lines
     - independent, completion order free. Requests of one agent reach each
       slice in the order sent
   * - A second request of one agent to a line on which it has a live request
     - error response with ERR_DUPLICATE, the first continues
       (`Duplicate Requests`_)
   * - PutM crossing a Fwd-GetM
     - the owner answers from MI_A with Data, the Put waits and is then
       stale, and its Put-Ack leaves after the Fwd-GetM on the forward plane
   * - Inv crossing a Data response to a GetS
     - acknowledged at once (IS_D_I), the data serves one load
   * - Forward arriving before the agent's own data
     - deferred by the agent until the data has arrived
   * - An eviction and a request to the victim line
     - the eviction is ordered when its victim is chosen (stage P of the
       miss), ahead of every request to that line not yet past stage P. A
       request ordered later misses and reads memory
   * - A miss to a set whose 16 ways are all transient or busy
     - the miss waits on its set and completes when a way frees
   * - DMA line and agent request to one line
     - serialized like two requests
   * - Two DMA operations of one stream
     - in stream order: a read returns data no older than every earlier write
       of its stream, and a write is never seen by an earlier read of its
       stream
   * - DMA operations of different streams or ports
     - order free, each line written or read whole
   * - Maintenance operation and request on one line
     - serialized like two requests. After MAINT_STATUS.DONE, every write
       ordered before the flush reached the line is in memory
   * - Whole-cache flush or invalidate and a line installed while it runs
     - the command reaches each line of the selected slices once between the
       command write and DONE, and is serialized there like a request. A line
       held at the command write is flushed or invalidated when it is
       reached, unless an eviction has removed it before. A request ordered
       after that point may install the line again, and the command does not
       cover the new copy. Every line held at DONE was therefore installed
       after the command write
   * - Dirty writeback and a memory read of the same line
     - the read is not issued until the write has been answered without error
       (or has been recorded as lost)
   * - Two writes to memory
     - issued on one AXI ID, in the order the slice decided them
   * - Two writes of one line
     - memory keeps the data of the later one. An earlier write that has not
       been issued when the later write is decided may be dropped, and so may
       the repeat of an earlier write that failed. A recalled victim's write
       is decided when its recall completes
   * - Responses from several agents to one slice
     - one response per cycle per slice, order free. Never blocked by
       requests or outputs
   * - Sources waiting for trackers or quota
     - acceptance order free, an age counter raises any source that waits
       past a limit, and every request is accepted
   * - Messages of different slices to one agent
     - order free
   * - Error events in one cycle
     - recorded in a free order, none lost from status or counters
   * - A fence and an answer of the fenced agent in flight
     - used or dropped when its last beat is taken in the window W before the
       fence is in force at the agent's ingress, used before that window and
       dropped after it (`Fences`_). A dropped answer leaves the line as a
       forward timeout would and is logged as ERR_FENCED
   * - A fence and a request of the fenced agent in flight
     - the request completes normally or with an error response, as the
       fence reached the slice after or before its response was sent. A
       request that still waits for an answer or its fill when the fence is
       in force therefore gets an error response. A miss decides at the
       points that `Fences`_ gives. A request of another agent
       waiting behind the miss runs against the state that the miss leaves,
       so after a fence in force before the last R beat a GetS finds V with
       the memory data and gets a Data(E) without poison
   * - A fence and a request of another agent to a line that the fenced
       agent holds
     - a request whose turn on the line comes before the fence is in force
       in its slice forwards to the owner and completes from the fence as
       from a timeout, so a GetS gets a poisoned Data(S) with Sh = {r}. A
       request whose turn comes later finds the lost copy and runs as on V,
       so a GetS gets a poisoned Data(E) with o = r. A request that still
       waits behind another transaction on the line when the fence is in
       force has its turn later. In the same way a PutS or PutM that leaves
       only the fenced agent in Sh leaves the line in S before the fence and
       in V after it. A fence is in force in every slice from the third clock
       edge after it is set (`Fences`_). The ports show a turn only by its
       forward, which the fenced agent's egress may discard, so both outcomes
       are correct for a request whose header was taken before the fence was
       in force, unless a transaction ordered ahead of it on the line still
       waited for an answer or a fill when the fence came into force
   * - A release sweep and a request of another agent to a line that the
       released agent holds
     - serialized like two requests, order free. The outcome is the same in
       either order, because the request already counts the fenced agent as
       absent (a lost copy is poisoned with d set, a fenced sharer gets no
       Inv). The exception is an S line whose only sharer bits are those of
       the released agents. A GetS before the sweep gets Data(S) and leaves
       the line in S, and after the sweep, which turns the line into V, it
       gets Data(E)
   * - A configuration write and operations in the slices
     - in force within four cycles, operations then in flight may use either
       value
   * - A set recall and requests to lines of the set
     - the requests wait until the recall completes
   * - The final message of a request and a new request of the same agent to
       the line
     - the new request is a duplicate if its header is taken no later than
       the cycle in which the last beat of the final message is taken, and a
       new live request otherwise, wherever either of them waits

Duplicate Requests
------------------

A request of an agent whose header is taken while the same agent has a live
request to the same line is a duplicate. The header cycle alone decides, so
the outcome does not depend on where the duplicate or the live request waits
(ingress, crossbar, tracker chain, slice output or egress queue, either
plane) or on the agent's quota. A duplicate gets an error response with
ERR_DUPLICATE, counted in ``ERR_COUNT[DUPLICATE]`` and logged with the
duplicate's source and address, and it changes no line. The live request
continues as if the duplicate had not been sent. The following examples
give the rule at the edges of the window, for a first request A and a second
request B of one agent to one line.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Header of B taken
     - Outcome of B
   * - in a later cycle than the header of A, while A waits upstream of its
       slice or in a tracker
     - duplicate
   * - while the final message of A (Data, Put-Ack or error response) waits
       in the slice or in the egress queue, or while its beats are being
       taken
     - duplicate
   * - in the same cycle as the last beat of the final message of A
     - duplicate
   * - in any cycle after the last beat of the final message of A
     - new live request
   * - after A was dropped, or after A was answered with ERR_DUPLICATE while
       no other request of the agent is live on the line
     - new live request

A third request after a duplicate is judged in the same way against the live
request, so every request sent while A is live is a duplicate.

Tracker Progress
----------------

An operation that cannot go on at stage P parks in its tracker: behind an
older operation on its line, on its set while every way is busy, on a
resource (memory read slot, writeback entry, victim tracker) or after a
restart on an unreadable directory way. A tracker whose answers are
all in, or whose forward timeout has expired, waits for its completion. Both
wait in one wake queue per slice, from which the arbiter takes one operation
at a time. Completions go first, because they free trackers and lines, and
parked operations replay after them. Within each kind the queue takes
trackers in rotating order of tracker number. A replay ages: after two
completions have been taken in a row while a replay waits, the next
operation taken is a replay. With *L* trackers in the slice and the ageing
limit *K* = 2, a queued replay is taken after at most *L*\ (*K* + 1) - 1
other operations and a queued completion after at most *L* + (*L* - 1) / *K*
rounded down, which is 191 and 95 for the 64 trackers of a slice.

A tracker lives from its allocation in stage A to its retirement. Its life is
bounded by the waits that the rest of the slice and the agents impose on it,
which are listed in the following table. The forward timeout ends every wait
for answers once the forward has left the slice, so the bound holds whether
or not an agent answers.

====== ===================================================================
Symbol Wait
====== ===================================================================
*L*    trackers live at once (64 in a slice)
*N*    requests live on one line at once (at most *L*)
*K*    ageing limit of the wake queue, 2
*G*    longest run of cycles in which an offered wake operation is not taken
*P*    longest time from the handshake of a wake operation, or from an
       allocation, to the update of that operation from stage P
*T*    ``FWD_TIMEOUT`` (1 when it is 0)
*S*    longest time from the update of an operation at stage P to the
       departure of its forward, Inv or Inv-Set from the slice
*R*    longest time from a park on a resource or on the set to the release of
       that resource or of a way of the set
*F*    longest time from a wait for a fill to the fill
*V*    visits at stage P that a transaction needs, a restart included
====== ===================================================================

The parts of a life are built from these waits as the following table gives.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Part
     - Cycles, at most
   * - *Q*, from joining the wake queue to the handshake
     - (*L*\ (*K* + 1) + 1)(*G* + 1) - 1
   * - *B*, from an update to joining the wake queue again
     - max(*T* + *S*, *R*, *F*) + 2
   * - *C*, from one update of a tracker to its next
     - *B* + *Q* + 1 + *P*
   * - *Tr*, turn of a request, from its release to its retirement
     - *Q* + *P* + (*V* - 1) *C* + *F* + 3
   * - *Tv*, turn of a victim, from its choice to its retirement, with the
       replay of the request that it passed
     - *T* + *S* + 2 *Q* + 2 *P* + (*V* - 1) *C* + 6

A request waits on its line for at most *L* - 1 older requests and *L*
victims, because after a victim its line takes no other victim until a request
of the line has been filled, and it makes progress only while no older tracker
of its line is live. Every tracker therefore retires within *L* (*Tr* + *Tv*)
cycles of its allocation. Where fewer requests can be live on one line, for
example because each agent keeps one request per line and a DMA burst touches
a line once, the same argument gives *N* - 1 older requests, *N* victims and a
bound of *N* (*Tr* + *Tv*). The bound is the sum of worst cases that cannot
all occur at once, so it is far above the lives seen in simulation.

The parts that the tracker file decides are the order and waits of the wake
queue, a wait for answers of at most *T* cycles after the forward left the
slice and the replay of a chained tracker in the cycle after its older
tracker retires. The other waits come from the pipeline, memory and
resources around the tracker file. A park on the set ends when another
tracker of the set frees its way, so it can last as long as that tracker's
wait for answers or the fill and its completion. The wake
queue is proved for any pattern of completions and replays by ``make formal``
(``wake_prove``), the waits of a tracker with two agents on the 6-tracker copy
of the proofs (``trk_bound``), the whole bound with two live requests on a
4-tracker copy (``trk_life_parts`` and ``trk_life``), and the whole bound is
checked with 64 trackers by ``make test TEST=formal_sva``
(``dv/formal/README.rst``). The tracker
checker asserts the wake queue order and waits and the wait for answers in
every simulation that binds it. In the random tests of the block testbench a
life checker (``eyd_trk_life_chk``) measures *G*, *P*, *R*, *F*, *V*, *L* and
*N*, holds each to the value that the test derives from its models, and
asserts the whole bound with the longest waits measured so far.

DMA
===

Bursts and Lines
----------------

A DMA port takes a header with a byte address, a length of 1 to 4,096 bytes,
a stream, a mode and a burst tag. A write header is followed by
ceil((addr mod 32 + length) / 32) data beats, and beat *k* covers the
32-byte block at (addr & ~31) + 32k. Bytes outside [addr, addr + length) are
ignored. The burst is split into one line operation for every line it touches,
each with a 64-bit byte mask of the bytes it covers. Line operations are
routed to their slices by the hash of `Address Mapping`_ and run as in
`DMA Lines on Stable States`_.
A line operation of a write burst is issued as soon as every data beat that
covers the line has been taken. It can therefore be ordered in its slice, and
seen by later requests to the line, before the last beat of the burst arrives.
A burst that runs past the top of the 40-bit address space is a format error.

Responses
---------

A read burst is answered with one DMA read data message per line touched, in
address order, each with the line address, the tag, the stream, the poison
bit of the line and the whole line in two beats. A write burst is answered
with one DMA write ack once every line of the burst has been written to the
LLC, so that every operation ordered after any of them sees the write. Its
poison flag is set if any line of the burst is poisoned after the write. A
burst is answered with a DMA error when its header passed parity, named a DMA
opcode and the right source, and the burst was refused (`DMA Errors`_). A DMA port
keeps the responses of one stream in burst order. Responses of different
streams may interleave line by line. While ``dma_rsp`` is held, a port reads
at most 19 lines ahead, 16 in its reorder buffer and 3 on their way to
``dma_rsp``.

Streams and Modes
-----------------

Each port serves four streams. The operations of one stream take effect in
burst order, as `Meeting Points`_ states. The mode bit selects
coherent DMA (1), which recalls private copies first, or LLC-coherent DMA
(0), which reads and writes the LLC copy and relies on software flushes.
Non-coherent DMA does not pass through the block. Software supports it with
the flush and invalidate commands of the maintenance unit.

Timeouts and Fences
===================

Forward Timeout
---------------

A tracker that waits for answers from agents starts its timer when its
forward, Inv or Inv-Set leaves the slice, so the time that the message waits
in the slice behind a full output queue does not count. The tracker completes
only after its timer has started, even when every answer came earlier or
every pending agent was fenced. When ``FWD_TIMEOUT`` cycles have passed and
answers are missing, every agent still pending is fenced, one ERR_FWD_TIMEOUT
event is logged for each with the home tracker ID, and the tracker completes
as `Responses and Transient States`_ states.

After the slice, a forward waits in the boundary queue of its slice until
every destination of the forward ahead of it has taken its copy. The
following table gives the longest time from its leaving the slice to its
first offer on ``fwd``, and the answer time that is always in time, for an
agent that takes every forward-plane beat when it is offered.

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Other agents
     - Offered within (cycles)
     - An answer taken on ``rsp_in`` this long after the offer is in time
   * - each takes a forward-plane beat in every 16 cycles in which one is
       offered to it
     - 96
     - ``FWD_TIMEOUT`` - 128
   * - any
     - ``EGRESS_TIMEOUT`` + 128
     - ``FWD_TIMEOUT`` - ``EGRESS_TIMEOUT`` - 256

In the second case the forward ahead waits until its agent takes its copy or
the egress timeout fences that agent (`Egress Timeout`_). ``FWD_TIMEOUT``
must therefore be programmed at least ``EGRESS_TIMEOUT`` + 256 cycles above
the longest answer time of the agents, so that an agent that answers in time
is never fenced because another agent stopped taking beats. The reset values
leave 256 cycles. An answer not taken within ``FWD_TIMEOUT`` cycles of the
offer is always late. Between these limits either outcome is correct, and
tests that check timeouts keep away from that window.

Egress Timeout
--------------

Each egress queue toward an agent (forward plane and response plane out)
keeps a leaky drain counter. The counter adds 1 in every cycle in which the
queue is full and its head beat is offered and not taken, and subtracts 16
for every beat taken, with a floor of 0. When the counter reaches
``EGRESS_TIMEOUT`` the agent is fenced and ERR_EGRESS_TIMEOUT is logged. An
agent that takes at least one beat in every 16 cycles while a beat is offered
never reaches the limit. DMA response queues have no counter, because a DMA
port issues a line read only after it has reserved space for its data.

While the agent is fenced, the counter of its forward-plane queue stays at 0
and that of its response-plane queue keeps running. The limit then logs no
ERR_EGRESS_TIMEOUT and sets no fence, but starts the discard that `Fences`_
states. Both counters are cleared from the start of the release, so a
released agent starts from 0.

Fences
------

An agent is fenced by a forward timeout, an egress timeout or a write of
``FENCE_SET``. A fence has the following effects once it is in force, which
is defined after the list:

* The agent counts as absent in every sharer vector and owner field, and no
  new forward, Inv or Inv-Set is sent to it.
* Every tracker waiting for the agent completes as its own timeout would
  (DR-01). A line that it owns in E or M is completed from the LLC copy and
  poisoned with d set, and so is a line it owns that is used later. A later
  request runs as on V after the lost copy, so a GetS is granted E.
* A tracker whose requester is fenced still collects every answer, writes the
  returned data and a directory state that reflects them, leaves the
  requester out, and sends the requester an error response. An owner that
  gave up its copy leaves V, dirty if the data was dirty. After a Fwd-GetS
  the old owner keeps its copy, so the line ends in S with Sh = {o}. A Put of
  a fenced agent writes no data.
* A miss whose requester is fenced, with the fence in force in the slice,
  before the last R beat of its memory read is taken ends in V with the
  memory data and sends the requester an error response. A Data response of
  a miss that has been offered on ``rsp_out`` is never withdrawn by a later
  fence. The line then stays in E or M with the fenced requester as owner, so
  its next use handles it as a lost copy. Between the last R beat and that
  offer either outcome is correct.
* Every later request of the agent gets an error response with ERR_FENCED.
  Its responses are dropped with ERR_FENCED.
* The forward-plane egress of the agent discards its messages, including
  those still queued, except a message already offered on ``fwd``, which
  stays offered until it is taken (`Handshake`_). The response-plane egress
  keeps its queued messages, and a message that finds its queue full waits
  for a place as for an unfenced agent until the drain counter of the queue
  has reached ``EGRESS_TIMEOUT`` (`Egress Timeout`_). After that, and until
  the release, the egress discards every message that finds its queue full,
  so a fenced agent holds up a slice no longer than an unfenced one can. An
  agent that takes at least one beat in every 16 cycles while a beat is
  offered therefore gets every response and error response sent to it. A
  message is always delivered whole or not at all.

The fence is set at the clock edge after which ``FENCE.FENCED`` reads 1 for
the agent, which for a ``FENCE_SET`` write is the edge that ends its access
phase. It is in force at the agent's ingress from the second clock edge after
that one, and in every slice from the third, because the slices take the
configuration through one more register. A message whose last beat is taken
on ``req`` or ``rsp_in`` at the second edge or later is handled at the ingress
as from a fenced agent. The same holds for a fence set by a forward or egress
timeout.

An answer of the agent can still be on its way to its tracker when the
tracker completes from the fence. An answer on ``rsp_in`` whose last beat is
taken at one of the W = 25 clock edges before the fence is in force at the
ingress may therefore be used or dropped. An answer taken earlier is used when
its tracker still waits for it, and one taken later is dropped at the ingress.
A dropped answer leaves the line as the forward timeout would, so a line that
the agent owned in E or M is completed from the LLC copy, poisoned and with d
set. Every message of a fenced agent that is dropped is logged as ERR_FENCED,
at the ingress or at the tracker. The only exception is a late answer to a
forward that timed out, which reaches its tracker before the fence of that
timeout is in force in the slice and is logged as ERR_UNEXPECTED.

A fence stays until software releases it through ``FENCE_RELEASE``, after the
agent has been reset with an empty cache. The release sweep runs in every
slice. It waits until no tracker names the agent, removes the agent from
every sharer vector (an S line left with no sharer bit becomes V), handles
every line still recorded as owned by the agent as a lost copy (V, d = 1,
p = 1), and then clears the fence. The sweep steps only on lines whose
directory entry names the agent, and such a step waits behind a live
transaction of the line like a request. The fence is cleared only when, in
addition, no request of the agent and no message for it is left in the
block. A request counts from the cycle its header is taken until its
response or error response has left the egress queue, in an ingress queue, a
crossbar register, a tracker, a slice output, the queue at the slice boundary
and the egress queue. A duplicate request takes no tracker, and its
ERR_DUPLICATE is counted in the same places, in its slice from stage A until
it leaves the slice. Every other message for the agent counts while it waits
at the slice boundary or in an egress queue. A message meant for the agent
before its reset therefore never reaches it after the release.

The agent may be reset while it sends a message or while one of its requests
is in the block. One cycle after the release sweep of an agent starts, its
request and response planes drop a message of which only part has been
taken, and the next beat taken on either plane is a header. The dropped
message is not logged and gets no response. Both planes keep ``ready`` low in
that cycle. From that cycle until ``FENCE.RELEASED`` is set, both egress
planes of the agent discard every message, queued or new, except a message of
which a beat is already offered, which stays offered until it is taken. A
request of the agent still in the block runs to its end as for a fenced
requester, and its response is discarded in this way. The release therefore
does not wait for the agent to take any message but one already offered when
the sweep starts. A sweep starts with the write of ``FENCE_RELEASE``, or when
the sweep running at that write ends.

The release ends no later than B = 24 x ``Sets`` + 256 cycles after its sweep
starts when no other operation runs in the slices, no tracker names the agent
and no message is offered to it. Each slice reads the 16 directory ways of
every set once, which takes about 22 cycles per set. A transaction that names the agent or holds
a sweep step, a request of the agent still on its way to its slice and a
message already offered to the agent delay the end by the time they take to
complete or to be taken.

Only the agents being released are swept. An agent that stays fenced keeps
its sharer bits and owner fields, so a line it owns in E or M is still
handled as a lost copy when next used. The first message that the agent
sends after ``FENCE.RELEASED`` is set is handled as from any unfenced agent.

Error Outcomes
==============

Outcome Table
-------------

The following table gives the outcome of every bad input and internal error,
with the class logged (``err_class_e``). Each event records its class,
source, slice, address and syndrome as ``doc/registers.rst`` defines. The
ingress checks run in the order parity, format, source, fence, partition, and
only the first failing check is logged.

.. list-table::
   :header-rows: 1
   :widths: 34 50 16

   * - Error
     - Outcome
     - Class
   * - Parity error in any beat of an inbound message
     - whole message dropped. A DMA burst whose header passed gets a DMA
       error and writes no line from the bad beat on
     - ERR_PARITY
   * - Format error: opcode of another plane or undefined, length not that of
       the opcode, reserved bit set, DMA length 0 or above 4,096, burst past
       the address space, misaligned coherence address
     - whole message dropped. A DMA burst with a good header gets a DMA error
     - ERR_FORMAT
   * - Source field not the number of the port
     - dropped
     - ERR_SOURCE
   * - Message from a fenced agent
     - a request gets an error response, a response is dropped
     - ERR_FENCED
   * - Partition not allowed for the source (GetS, GetM, DMA)
     - dropped. A DMA burst gets a DMA error
     - ERR_PARTITION
   * - Request of an agent whose header is taken while the agent has a live
       request to the same line (`Duplicate Requests`_)
     - error response to the second, the first continues
     - ERR_DUPLICATE
   * - Unexpected response (no such live tracker, sender not pending, Data
       from a sharer, wrong address, Inv-Set data outside the recalled set)
     - dropped, directory untouched
     - ERR_UNEXPECTED
   * - GetS or GetM from the recorded owner, PutS from the recorded owner of
       an M line
     - error response, no change to the line
     - ERR_UNEXPECTED
   * - Stale Put (sender not owner or sharer)
     - Put-Ack, no change. Not an error
     - none
   * - Forward, Inv or Inv-Set unanswered at the forward timeout
     - the pending agents are fenced, the tracker completes from the LLC copy,
       and a lost E or M copy poisons the line with d set
     - ERR_FWD_TIMEOUT
   * - Egress drain counter reaches the egress timeout
     - agent fenced, its egress discards
     - ERR_EGRESS_TIMEOUT
   * - Software fence
     - agent fenced as above
     - none
   * - Single-bit tag error
     - corrected and written back
     - ERR_TAG_CORRECTED
   * - Double-bit tag error
     - set recall (`Set Recall`_), set loss flag set
     - ERR_TAG_DOUBLE, then ERR_SET_LOSS
   * - Single-bit data error
     - corrected data used and written back
     - ERR_DATA_CORRECTED
   * - Double-bit data error
     - line poisoned. A dirty victim is written with ``wuser`` poison
     - ERR_DATA_DOUBLE
   * - AXI read with ``rresp`` SLVERR or DECERR, or ``ruser`` high
     - fill poisoned (`Memory Data`_)
     - ERR_AXI_READ
   * - AXI write with ``bresp`` SLVERR or DECERR
     - the write is repeated once with ``wuser`` high on both beats
     - ERR_AXI_WRITE
   * - The repeated write also fails
     - the writeback entry is freed and the line recorded in the lost-line
       table. The interrupt is raised whatever ERR_MASK holds. The failed
       repeat is logged once, as ERR_AXI_WRITE_LOST only
     - ERR_AXI_WRITE_LOST
   * - Line buffer parity error when the line is written to the data array
       or sent, or fill buffer parity error at either read of a fill (when
       it leaves the buffer, and when a fill that needs a pipeline slot is
       read there)
     - line poisoned. A fill is poisoned as after an AXI read error
     - ERR_BUF_PARITY

A request that is dropped gets no response, and its sender waits. This is
the outcome the block gives a sender that breaks the message rules.

DMA Errors
----------

A DMA burst is refused with a DMA error when its header passed parity, its
opcode is a DMA request and its source is right, but a later check fails. A
read burst that is refused reads nothing. A write burst refused for a data
beat may have written the lines whose beats all arrived before the bad beat
(free) and writes none from the bad beat on.

Single and Double Errors in the Arrays
--------------------------------------

Tags and directory entries are checked in stage T2 of every operation, data
words when they are read. Corrected values are used at once and written back
by the operation or by the patrol scrubber. The data of a poisoned line is
still sent, with the poison flag set.

Set Recall
----------

A double-bit error in a directory entry makes the set unreadable in that way,
so the home recalls the whole set. One reserved tracker takes the head of
every line of the set, and requests to the set wait. The recall waits until
every earlier transaction of the set has completed, writes back the readable
ways that need it (see below) and then sends one Inv-Set naming the slice and
set to every unfenced agent. Each agent answers as `Agent Obligations`_ states. When every
ack has arrived, or the forward timeout has fenced the missing agents, the set
is rewritten as invalid with fresh check bits.

A transaction whose own directory entry becomes unreadable while its tracker
waits for answers cannot record its outcome in the set. Once its answers are
in, it requests the recall of its set and logs ERR_TAG_DOUBLE (and
ERR_SET_LOSS if the loss flag was clear), as every operation that reads the
set does. It sends no response and logs no ERR_UNEXPECTED. Owner Data that the
tracker received, dirty or clean, is first written to memory with ``wuser``
equal to the poison flag of the Data, as the following table gives. The
answers are then discarded, and the request waits for the recall and runs
again from the start on the invalid set. It misses, and its memory read waits
for that write. The fill is poisoned, because the loss flag of the set is
set, so the request completes once with poisoned data. A full-mask DMA write
reads no memory and completes without poison. A flush or invalidate step is
issued again after the recall and finds the line absent.

==================== ==================================================
Waiting operation    Written to memory when owner Data has arrived
==================== ==================================================
GetS, GetM, DMA read the owner's Data
DMA partial write    the owner's Data with the DMA bytes merged over it
DMA full-mask write  nothing, the DMA bytes replace the whole line
Flush                the owner's Data
Invalidate           nothing
==================== ==================================================

Without owner Data nothing is written, and the LLC copy of the line is lost
as for any unreadable way.

A miss whose own directory entry becomes unreadable while its memory read is
outstanding is handled the same way when its fill needs a pipeline slot (a
poisoned fill, a fill merged under DMA bytes, or a fill for a requester
fenced in the meantime). The fill requests the recall, logs ERR_TAG_DOUBLE
(and ERR_SET_LOSS if the loss flag was clear), sends no response and logs no
ERR_UNEXPECTED. The fill data is discarded, nothing is written to memory, and
the request runs again after the recall, so the requester is answered exactly
once. A byte-masked DMA write runs again with its own bytes, and its ack is
poisoned as its second fill is.

A transaction whose own entry is still readable in such a set completes as
usual, but the set keeps its old copy until the recall, so the entry of the
line stays in the transient state of the transaction. A completion whose
outcome leaves the line dirty therefore also writes the line to memory, with
``wuser`` equal to the new poison bit. The line written is the one that the
completion writes into the data array from owner Data or DMA bytes, or else
the LLC copy. A lost copy (`Poison and Dirty Rules`_) is written in this way
with ``wuser`` = 1, so every later read of the line returns it poisoned, also
after a LOSS_CLEAR. A completion that finds no writeback entry free waits for
one. A fill that takes a pipeline slot on a readable way writes its dirty
outcome, the fill line or its merge under the DMA bytes, in the same way, and
without a free writeback entry it is dropped and its request runs again after
the recall. The entry of a DMA write that reads memory stays clean (d = 0)
until its fill, so the recall never writes the unmerged copy. Before its
broadcast the recall writes back every readable way in a stable state that is
dirty, with ``wuser`` = p, or that is E or M with a
fenced owner, as a lost copy with ``wuser`` = 1. It never writes a way left
in a transient state, so no older copy of the line is written over the
completion's write.

Inv-Set data is accepted from an agent whose ack has not yet arrived, for a
line of the recalled set, and is written to memory with ``wuser`` equal to its
poison flag (set also when its parity fails). The write is issued after any
earlier write of the line, such as the writeback of a readable dirty way
before the broadcast, and a memory read of the line waits for it as for any
dirty writeback. Every Inv-Set data message is written, so the write of a
line that an agent returned dirty leaves memory with that data. The broadcast
is sent only when 16 writeback entries are free, and the recall keeps 16
entries for its data until it completes, one for each way of the set. Inv-Set
data beyond 16 lines in one recall, which conforming agents never send, is
dropped and logged as ERR_UNEXPECTED. The data of an agent that times out is
lost, which the set loss flag covers.

The line of an unreadable way may have been dirty in the LLC, and its data is
lost. Every set recall therefore sets the loss flag of its set and logs
ERR_SET_LOSS with the unreadable ways. While the flag is set, every memory
fill for a line of that set is poisoned (`Memory Data`_). Software clears the
flag with the LOSS_CLEAR maintenance command. A LOSS_CLEAR tells the block
that memory holds the data software wants for every line of the set, so fills
after it are clean even where a store was lost in the recall (for example the
store of an IM_D_I agent whose PutM was acknowledged as stale). Software must
therefore rewrite or discard the lines of the set before it clears the flag.

Lost-Line Table
---------------

Each slice has a lost-line table of 16 records, each an aligned block of a
power-of-two number of lines. A write that fails twice records its line. When
the table is full, the new line is merged into the record with the nearest
base, which is widened to the smallest aligned power-of-two block covering
both. A miss on a line that any record covers reads memory as usual, and its
fill is poisoned whatever the response. False
poison is safe and stale data is not, so records are only widened. Software
clears the table of a slice with the LOST_CLEAR maintenance command. A line
whose record is being placed or widened when the clear takes effect, from
the failed retry's response until its writeback entry is freed, stays
recorded, and it is then the only record of the table.

Memory Interface
================

Each slice has its own AXI4 master. Every transfer moves one line, as the
following table gives.

==================== ================================================
Signal               Value
==================== ================================================
``arlen, awlen``     1 (two beats)
``arsize, awsize``   5 (32 bytes)
``arburst, awburst`` INCR
``araddr, awaddr``   line address, bits 5:0 zero
``arid``             tracker index (0 to 63) of the reading operation
``awid``             0 for every write
``wstrb``            all ones
``wuser``            poison of the line, on both beats
``ruser``            poison of the beat, either beat poisons the line
==================== ================================================

Beat 1 carries line bytes 0 to 31. A slice keeps at most 48 reads and 48
writes outstanding. Read data of different IDs may return in any order, and
``rready`` and ``bready`` may be held low while the fill path is busy. The
slave must follow AXI4. An R or B beat with an ID that has no transfer
outstanding is outside this specification.

A response on R or B is an error when it is SLVERR or DECERR, that is when
bit 1 of ``rresp`` or ``bresp`` is set. OKAY is the only other answer that the
master can expect, because it never issues an exclusive access. An EXOKAY
answer is taken as OKAY on both channels: it neither poisons a fill nor
repeats a write, and it logs no error.

Reset
=====

``rst_n`` is the only reset, and it resets every control register of the block
at once. It is synchronous to ``clk``, so one rising edge with ``rst_n`` low is
a complete reset. From the first rising edge with ``rst_n`` low until reset
ends, every ``ready`` and ``valid`` output of the agent, DMA and AXI ports is
low, and so are ``pready`` and ``irq``. ``req_ready``, ``rsp_in_ready``,
``dma_req_ready`` and ``pready`` are also low from the start of every cycle in
which ``rst_n`` is low.
The data array is not reset, and no line is read before it has been written.

After ``rst_n`` is sampled high, each slice sweeps its tag, directory and RRIP
arrays to invalid, one set per cycle, which takes 2,048 cycles (256 cycles at
256 sets). The slice also clears its lost-line table and set loss flags.
During the sweep ``req_ready``, ``rsp_in_ready`` and ``dma_req_ready`` stay
low and no AXI transfer is issued. They rise together no later than
``Sets`` + 32 cycles after the first rising edge with ``rst_n`` high, in the
cycle ``STATUS.READY`` is first read as 1, and a beat offered in that cycle
is taken. An APB transfer whose setup phase is in the first cycle after reset
completes without a wait state, as ``doc/registers.rst`` states.

A reset discards every cached line and every transaction. Agents, DMA
engines and the memory controller must be reset with the block, and an AXI
response for a transfer issued before the reset must not arrive after it.

Performance
===========

The following table gives the targets of one slice and the make target that
measures each. The figures are the requirements'. Measured values are
reported by the make targets and are not restated here.

.. list-table::
   :header-rows: 1
   :widths: 45 20 35

   * - Measurement
     - Target
     - Make target
   * - Unloaded GetS hit, from the handshake of the request header to the
       cycle the first data beat of the Data response is offered, with
       ``rsp_out_ready`` high
     - at most 12 cycles
     - ``make test TEST=perf_hit_latency``
   * - Random GetS hits from eight agents
     - at least 0.45 lines per cycle per slice
     - ``make test TEST=perf_hit_throughput``
   * - Streaming GetS misses from eight agents, each with 16 GetS
       outstanding, on distinct lines of one slice, 80-cycle memory, cold
       private caches
     - at least 0.4 lines per cycle per slice
     - ``make test TEST=perf_stream_miss``
   * - As above with warm private caches (every line also removes one from
       an L2)
     - at least 0.4 lines per cycle per slice
     - ``make test TEST=perf_stream_warm``
   * - As the cold case, with every victim a dirty LLC line that is written
       to memory and write responses also after 80 cycles
     - at least 0.4 lines per cycle per slice
     - ``make test TEST=perf_stream_dirty``
   * - Two agents corrupting 5% of their messages
     - no data mismatch for conforming agents, the last beat of the answer
       to each of their requests taken within 4,000 cycles of the handshake
       of its header, every injected fault class in the error log
     - ``make test TEST=rogue_agents``
