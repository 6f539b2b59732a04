=========================================
Eurydome-LLC Protocol and Pipeline Models
=========================================

.. sectnum::

Protocol Model
==============

``dv/murphi/eyd_protocol.m`` is a Murphi model of the coherence messages
between three agents, one DMA requester and one home with its directory. The
home holds, for each line, the directory entry (state, owner, sharer vector,
dirty bit, LLC copy and memory copy) and one tracker, because same-line
transactions are serialized: a request to a line in a transient state stays on
its channel until the transaction completes. Every message goes through the
home. Owner data and Inv-Acks return to the home, which sends the data on to
the requester.

Each agent runs the L2 side of the protocol with the states I, S, E, M, IS_D,
IS_D_I, IM_D, SM_D, MI_A, EI_A, SI_A and II_A. An agent may drop S silently,
moves from E to M on a store without telling the home, and defers a forward
that arrives before the data of its own request. An E owner (also in EI_A)
answers Fwd-GetM with clean Data or with Inv-Ack, both of which the model
tries. Data granting E in IS_D_I serves one load, after which the agent sends a
clean PutS as owner and answers forwards from EI_A until its Put-Ack.

The directory side follows the tables of the interface specification for
GetS, GetM, PutS, PutM, LLC eviction and DMA line operations, with the
transient states SD, MD, SMA, SIA, EID and MID. A coherent DMA operation on S,
E or M first invalidates or recalls as an eviction does, then proceeds on V.
An LLC-coherent DMA operation sends no forward. The model issues it only while
software keeps every unfenced agent off the line, which is the contract of
that mode. LLC eviction may start on any line that is present and idle.

Any agent may go silent at any time, after which it takes no message and
sends none, while messages it has already sent are still delivered. A silent
agent may then be fenced, which stands for both the forward timeout of a
tracker waiting for it and the egress timeout. The fence drops the agent's
queued messages in both directions and completes every tracker waiting for it
as a timeout would. A lost E or M copy sets the poison and dirty bits of the
line, and a tracker whose requester is fenced still completes and leaves the
requester out.

Channels
--------

The message planes of the model are listed in the following table. The model
keeps one queue per agent and line. Messages of different lines may therefore
overtake each other, which covers every interleaving that a FIFO per agent
allows.

=========================== ============= ===================================
Plane                       Depth         Messages
=========================== ============= ===================================
Request, agent to home      1 per line    GetS, GetM, PutS, PutM with data
Forward, home to agent      2 per line    Fwd-GetS, Fwd-GetM, Inv, Put-Ack
Response, home to agent     1 per line    Data with grant S, E or M
Response, agent to home     1 per line    Inv-Ack, Data with dirty flag
=========================== ============= ===================================

An overflow of any queue fails an assertion, so the depths above are shown to
be enough.

Data
----

Data is abstract. Every copy of a line (each private cache, each message
carrying data, the tracker buffer, the LLC copy and memory) records whether it
holds the newest ordered write, and whether it is poisoned. A store in M or a
DMA write marks every other copy of the line as old. A read must return the
newest write or poison. The data that serves the single load in IS_D_I is
exempt, because that load is ordered before the invalidation.

Checks
------

The protocol model checks the properties of the following table.

================================== =============================================
Property                           Check
================================== =============================================
Single writer or many readers      among unfenced agents, an agent in E or M
                                   excludes every other agent in S, E, M or SM_D
Data                               every Data response and DMA read data leaves
                                   the home current or poisoned, agents in S, E,
                                   M and SM_D hold current or poisoned data, an
                                   idle V or S line has a current LLC copy, an
                                   I line has current memory
Unexpected message                 an agent or home state that does not expect
                                   a message fails an assertion (for example Inv
                                   in E, Data from a non-owner, Put-Ack in S)
Exactly once                       a second Data, Put-Ack or DMA response for
                                   one request fails the state assertions above
Fenced agents                      an idle directory entry names no fenced
                                   agent, S has at least one sharer
Deadlock                           stuck detection: only a quiet state (no live
                                   transaction, empty queues, unfenced agents
                                   stable) may have no successor
Progress                           liveness (``LiveOn``): a quiet state is
                                   reachable from every reachable state
================================== =============================================

With a request budget every run ends in a quiet state or in a deadlock, so
stuck detection also shows progress, and ``LiveOn`` is needed only without a
budget.

Pipeline Model
==============

``dv/murphi/eyd_pipeline.m`` is a cycle-by-cycle model of the slice pipeline
for one set of two ways. The stages are A, T1, T2, P, W, D2 and O. An op reads
the tag array as it enters T1, P decides on its copy of the set and updates
the trackers, and W writes the whole set back. Every tag write in W is merged
into each op in T1, T2 and P, that is into each op that read the set before
the write landed, however long it has been stalled. Backpressure at O stalls
the whole pipe for any number of cycles.

The set starts with line LZ in way 0, owned in M by agent 0. Two agents issue
GetM and PutM to the lines L0, L1 and LZ, and a DMA requester issues one
byte-masked write, with four new requests in total. Same-line requests are
chained at A and run one at a time in arrival order. A GetM or DMA write to an
owned line marks the way transient and waits for the owner, and a completion
op finishes it. A miss takes its victim at P in the order invalid, V, M and
never takes a busy way. An owned victim gets a victim tracker placed at the
head of the victim line. An op whose line has a live victim tracker parks at P
and is woken when the victim tracker retires. A byte-masked DMA write that
hits V takes three slots: the read in its own slot, an empty slot that the
arbiter reserves, and the merge write two slots behind. The arbiter reserves
both slots when it issues the DMA write, and the write slot does nothing when
the operation did not hit V.

The pipeline model checks the properties of the following table.

================================== =============================================
Property                           Check
================================== =============================================
Newest copy                        the copy of the set that P decides on equals
                                   the directory with every earlier decision
                                   applied
No old set written back            the set written in W equals the directory
                                   with every decision up to its own applied
Ownership                          a line sits in at most one way, an owned line
                                   is recorded once (in its way or its victim
                                   tracker), a GetM never grants a second owner
                                   and never misses on an owned line
Data                               a merge or GetM hit reads current data, a
                                   fill reads current memory, the merge write
                                   lands on the line it read
Order                              same-line requests complete in arrival order
Deadlock                           stuck detection, only a quiet pipe with no
                                   live tracker may end
================================== =============================================

Two constants select variants that must fail. ``BypassMode`` 1 replaces the
whole-set bypass by one that keeps the set writes of the last three cycles,
counted in clock cycles. That is enough for an unstalled pipe by its timing.
A run of an earlier revision of the model with stalls disabled found no
failure in 1.55 million states before it reached its time limit, and it is
not part of ``make model``.
``HeadCheck`` 1 parks an op only on the victim tags that reach it through the
bypass, instead of on a live victim tracker of its line.

Running the Models
==================

``make model`` builds each verifier with rumur and ``gcc -O2 -mcx16`` in
``build/murphi/`` and runs it with four threads under a limit of 300 seconds
(``MODEL_LIMIT``, ``MODEL_THREADS``). It runs outside CI. A run that reaches
the limit or ends without a state count fails. A demonstration passes only
when its verifier reports the expected failure.

The runs of ``make model`` and their results are listed in the following
table. The times were measured on the shared build machine while other jobs
kept it loaded, and they vary with that load.

=============== ========================================== =========== ========== ========
Run             Configuration                              Expected    States     Time (s)
=============== ========================================== =========== ========== ========
protocol_2line  3 agents, 2 lines, 3 GetS or GetM in all,  pass        811,424    45
                eviction, 1 silent agent, no DMA
protocol_1line  3 agents, 1 line, no request limit, DMA in pass        1,161,621  70
                both modes, eviction, 1 silent agent,
                liveness
pipeline        2 ways, 3 lines, 2 agents, 4 requests      pass        1,874,623  137
pipeline_dr06   ``BypassMode`` 1, ``CheckAtP`` off, one    fails       111,574    4
                thread
pipeline_head   ``HeadCheck`` 1, one thread                fails       424,977    25
=============== ========================================== =========== ========== ========

A demonstration runs on one thread, so that it reports the shortest
counterexample. ``pipeline_dr06`` then fails on "an owned line is recorded
once", and ``pipeline_head`` on a deadlock. With more threads the first
failure found can differ, and the run also accepts the other failures listed
in ``mk/murphi.mk``. Generating and compiling each verifier takes another one
to five minutes on the loaded machine, which the limit does not cover. The
whole of ``make model`` took 12 minutes 50 seconds there.

Findings
========

The models found the cases of the following table. Each has a directed test
description in ``dv/tests/cases/``.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Case
     - Outcome and decision
     - Test
   * - An agent drops S silently and reissues GetS. A GetM invalidates it
       (IS_D_I), its GetS is then served S, and an eviction or coherent DMA
       sends a second Inv before the Data(S) arrives.
     - The agent must acknowledge every Inv in IS_D_I and stay there. The
       interface specification states this rule, and the model confirms that
       the case occurs.
     - ``model_isdi_second_inv.txt``
   * - A woken tracker enters A from the replay queue in the cycle after a
       miss in P chose its line as victim. A replay does no same-line lookup,
       and the victim tag has left the bypass once the tag write landed. The
       replay misses and allocates a second copy of the line (run
       ``pipeline_head``, reported as "miss on an owned line" when it runs on
       several threads).
     - P parks an op whose line has a live victim tracker, read from the
       tracker file (``head_lost``), not from the bypass victim tags.
     - ``model_victim_replay.txt``
   * - An op for the victim line takes the victim tag from the bypass, the
       owner answers the recall at once, and the victim tracker retires before
       the op reaches P. Parked on the stale tag, the op is never woken (run
       ``pipeline_head``, deadlock).
     - Same decision. With the tracker-file check the op finds no live victim
       tracker and proceeds. The victim tracker wakes the oldest live tracker
       of its line, which is the op already in the pipe.
     - ``model_victim_stale_park.txt``
   * - A GetM miss to L0 takes the invalid way of the set. A GetM miss to L1
       of the same set enters A three cycles later, reads the set before the
       first tag write lands and is stalled one cycle at O. A bypass that
       counts cycles has dropped that write when the second GetM reaches P,
       so it takes the same way and the directory loses L0 and its owner (run
       ``pipeline_dr06``, shortest counterexample).
     - The whole-set bypass of the design passes. This is DR-06, shown with a
       single stall cycle.
     - ``model_bypass_stall.txt``

Decisions
=========

Writing the models required the following choices. They agree with the
interface specification, and the RTL and the testbench agents must follow
them.

* A recall of an owner, for a request, an eviction or a coherent DMA
  operation, is a Fwd-GetS or Fwd-GetM. Inv goes only to sharers, so an Inv
  in E, M, MI_A or EI_A is an error.
* An M owner always answers Fwd-GetM with Data. An E owner may answer with
  clean Data or Inv-Ack, and Fwd-GetS always with Data. The model therefore
  fails on an owner's Inv-Ack in SD or MID. The interface specification lets
  the home accept it there, which the model does not exercise.
* A Put from a recorded sharer removes it from the sharer vector. A Put from
  an agent that is neither owner nor sharer only gets its Put-Ack. The model
  never sends PutS from an M owner or GetS or GetM from the owner.
* Data granting S never reaches an agent that holds a deferred forward,
  because forwards go only to the recorded owner.
* A fence is applied to idle lines at once (the agent leaves every sharer
  vector, and a line it owns in E or M becomes V with poison and dirty set).
  The RTL masks fenced agents when the line is next used, which gives the
  same directory state.
* The arbiter reserves the empty slot and the merge write slot when it issues
  a byte-masked DMA write or the completion of one, before P knows whether the
  write hits.

What the Models Leave Out
=========================

The state space grows too fast for the full configuration to finish in five
minutes on the build machine, so each run is cut down as listed below.

* ``protocol_2line`` allows three GetS or GetM in all, over both lines and
  every agent, and leaves out DMA. Puts, silent drops, stores and evictions
  are not limited. ``protocol_1line`` covers DMA without a request limit, on
  one line. A run with two lines, three requests, one DMA operation and
  liveness did not finish in five minutes on two threads (4.07 million states
  explored by then).
* The pipeline model allows four new requests, of which at most one is a DMA
  write.
* At most one agent goes silent. Only silent agents time out, so a late
  answer from an agent still alive is not modelled. Its messages would be
  dropped as those of any fenced agent.
* The protocol model has no memory latency (a miss fills at once), no
  byte masks (a DMA write replaces the line), no poison from memory, SECDED
  or parity, no set recall or Inv-Set, no flush or invalidate maintenance, no
  fence release, no quotas, no duplicate requests and no malformed messages.
  Poison is never cleared by a full-line write.
* The pipeline model has one set, two ways, no RRIP, no partition masks, no
  SECDED, no data array banks, no memory timing, no writeback buffer and no
  fill path. A fill is taken to land at the tag write. DMA writes on a miss
  are merged by the fill and take no merge slot.
* Neither model checks the timing of the RTL (cycle counts, the 12-cycle hit
  latency or throughput).
