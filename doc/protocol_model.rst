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
IS_D_I, IM_D, IM_D_I, SM_D, MI_A, EI_A, SI_A and II_A. An agent may drop S
silently, moves from E to M on a store without telling the home, and defers a
forward that arrives before the data of its own request. An E owner (also in
EI_A) answers Fwd-GetM with clean Data or with Inv-Ack, both of which the
model tries. Data granting E in IS_D_I serves one load, after which the agent
sends a clean PutS as owner and answers forwards from EI_A until its Put-Ack.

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
queued forwards and the answers it has sent, and completes every tracker
waiting for it as a timeout would. A tracker whose requester is fenced still
completes and leaves the requester out. Idle directory entries keep the
fenced agent in their sharer vectors and owner fields, where it counts as
absent. The next request, eviction or DMA operation on a line that it owns
handles the line as a lost copy (V with the poison and dirty bits set). A
request of the agent still queued when the fence is set is refused without
touching the line when the home reaches it, and a Data response still queued
for the agent stays queued.

Fence Release
-------------

Software may release a fenced agent. It first resets the agent, whose lines
all become I, and then writes ``FENCE_RELEASE``. The reset agent sends
nothing and drops any response still queued for it. Releases that are written
while a sweep runs wait for the next one, and releases written before a sweep
starts are gathered into it. The sweep visits each line once, at a time when
no transaction is live on it, which covers every order in which the slices
can run their sweeps. A visit removes the swept agents from the sharer
vector, turns an S line with no sharer bit left into V and handles a line
owned by a swept agent as a lost copy. Agents that stay fenced keep their
bits. The sweep ends, and the swept agents become unfenced, when every line
has been visited, no request of a swept agent is queued and no response is
queued for it. A released agent then takes part as any other, and it may go
silent again while the silence limit allows it.

The constants ``WaitRequests`` and ``WaitResponses`` set to false let the
sweep end while a request of the agent or a response for it is still queued.
The demonstration run ``protocol_drain`` sets both and must fail.

Set Recall
----------

With ``SetRecallOn`` the home may start one set recall. Every line of the
model lies in the recalled set and every way of the set is unreadable, so no
line is evicted first. The recall starts when no transaction of the set is
live, and every later request, eviction, DMA operation and sweep step waits
until it completes. The home sends Inv-Set to every unfenced agent. An agent
takes it after every forward queued before it, returns Inv-Set data for each
line it holds in M or MI_A, moves each line as the agent table of the
interface specification gives, and then sends its Inv-Set ack, which the home
takes after that agent's Inv-Set data. Inv-Set data is written to memory. When
every unfenced agent has answered or has been fenced, the directory entries of
the set become I, the LLC copies are dropped, and the set loss flag is set.
Every later fill of the set is then poisoned and dirty. A GetM whose Data(M)
arrives after the agent took the Inv-Set ends in IM_D_I, where the data serves
one store and goes back at once with a PutM.

The constant ``LossClearOn`` lets software clear the set loss flag at any time
after the recall. It is off in every run of ``make model`` (see `Findings`_).

Channels
--------

The message planes of the model are listed in the following table. The model
keeps one queue per agent and line. Messages of different lines may therefore
overtake each other, which covers every interleaving that a FIFO per agent
allows. Inv-Set and its ack cover a whole set and keep the order of their
plane: an agent takes Inv-Set only when its forward queues are empty, and the
home takes an ack only after the Inv-Set data of the same agent.

=========================== ============= ===================================
Plane                       Depth         Messages
=========================== ============= ===================================
Request, agent to home      1 per line    GetS, GetM, PutS, PutM with data
Forward, home to agent      2 per line    Fwd-GetS, Fwd-GetM, Inv, Put-Ack
Forward, home to agent      1 per agent   Inv-Set
Response, home to agent     1 per line    Data with grant S, E or M
Response, agent to home     1 per line    Inv-Ack, Data with dirty flag,
                                          Inv-Set data
Response, agent to home     1 per agent   Inv-Set ack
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
                                   idle V or S line has a current LLC copy
                                   outside a set recall, an I line has current
                                   memory or its set loss flag set
Unexpected message                 an agent or home state that does not expect
                                   a message fails an assertion (for example Inv
                                   in E, Data from a non-owner, Put-Ack in S)
Exactly once                       a second Data, Put-Ack or DMA response for
                                   one request fails the state assertions above
Fenced agents and release          an unfenced agent recorded as owner of an
                                   idle E or M line holds it in E, M, EI_A or
                                   MI_A or has its Data response queued, S has
                                   at least one sharer bit, and when a sweep
                                   ends no sharer bit, owner field or tracker
                                   names a released agent
Deadlock                           stuck detection: only a quiet state (no live
                                   transaction, empty queues, unfenced agents
                                   stable, no release waiting or running) may
                                   have no successor
Progress                           liveness (``LiveOn``): a quiet state is
                                   reachable from every reachable state
Cover points                       a sweep with a lost copy to handle, a sweep
                                   while another agent stays fenced, two agents
                                   released in one sweep, Data taken by a
                                   released agent, a GetM granted before a set
                                   recall ending in IM_D_I, and Inv-Set data.
                                   A point that the configuration of a run
                                   cannot reach counts as hit
================================== =============================================

With a request budget every run ends in a quiet state or in a deadlock, so
stuck detection also shows progress, and ``LiveOn`` is needed only without a
budget.

Pipeline Model
==============

``dv/murphi/eyd_pipeline.m`` is a cycle-by-cycle model of the slice pipeline
for one set of two ways. The stages are A, T1, T2, P, W, D2 and O. An op reads
the tag array as it enters T1, P decides on its copy of the set and updates
the trackers, and W writes the whole set back. The data array write of a
merge is applied as the op enters W, because the array makes its access in
the first cycle of W also when W then stalls. Every tag write in W is merged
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
counted in clock cycles, which is enough for an unstalled pipe.
``HeadCheck`` 1 parks an op only on the victim tags that reach it through the
bypass, instead of on a live victim tracker of its line.

Running the Models
==================

``make model`` builds each verifier with rumur and ``gcc -O2 -mcx16`` in
``build/murphi/`` and runs it under a limit of 300 seconds (``MODEL_LIMIT``).
The release, set recall and demonstration runs use one thread, and the others
four (``MODEL_THREADS``). It runs outside CI. A run that reaches
the limit or ends without a state count fails. A demonstration passes only
when its verifier reports the expected failure.

The runs of ``make model`` and their results at commit 8a45efa are listed
in the following table. The models and ``mk/murphi.mk`` have not changed
since. The times were measured on the shared build machine while other jobs
kept it loaded, and they vary with that load.

=================== ========================================== =========== ========== ========
Run                 Configuration                              Expected    States     Time (s)
=================== ========================================== =========== ========== ========
protocol_2line      3 agents, 2 lines, 2 GetS or GetM in all,  pass        474,031    52
                    2 silent agents, fence release, eviction,
                    no DMA, one thread
protocol_2line_3req 3 agents, 2 lines, 3 GetS or GetM in all,  pass        1,057,812  131
                    1 silent agent, eviction, no release, no
                    DMA
protocol_setrecall  3 agents, 2 lines in one set, 2 GetS or    pass        137,995    14
                    GetM in all, 1 silent agent, one set
                    recall, eviction, no release, no DMA, one
                    thread
protocol_1line      3 agents, 1 line, no request limit, DMA in pass        1,887,062  208
                    both modes, eviction, 1 silent agent, no
                    release, liveness
protocol_drain      as protocol_2line with ``WaitRequests``    fails       11,156     1
                    and ``WaitResponses`` false, one thread
pipeline            2 ways, 3 lines, 2 agents, 4 requests      pass        1,874,623  187
pipeline_dr06       ``BypassMode`` 1, ``CheckAtP`` off, one    fails       111,574    5
                    thread
pipeline_head       ``HeadCheck`` 1, one thread                fails       424,977    29
=================== ========================================== =========== ========== ========

A demonstration runs on one thread, so that it reports the shortest
counterexample. ``pipeline_dr06`` then fails on "an owned line is recorded
once", ``pipeline_head`` on a deadlock and ``protocol_drain`` on "second
request for one line". With more threads the first
failure found can differ, and the run also accepts the other failures listed
in ``mk/murphi.mk``. Generating and compiling each verifier takes another one
to five minutes on the loaded machine, which the limit does not cover. The
whole of ``make model`` took 18 minutes 30 seconds there.
``protocol_2line_3req`` and ``protocol_1line`` run on four threads, because
``protocol_2line_3req`` does not stay within the limit on one.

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
   * - Agent 1 sends GetS and goes silent. It is fenced, reset and released.
       The sweep visits both lines while the GetS still waits in the home,
       and the fence clears. The reset agent sends GetS to the same line,
       which meets the old one still queued (run ``protocol_drain``, "second
       request for one line"). Served first, the old GetS would give the
       agent a Data response that it does not expect.
     - The fence clears only when no request of the agent waits anywhere in
       the block. Added to the interface specification (Fences).
     - ``model_release_queued_request.txt``
   * - Agent 1 sends GetS and goes silent, and the home answers Data(E). The
       agent is fenced, reset and released while the Data(E) waits in its
       egress queue, and the reset agent takes it in I ("data in an
       unexpected state", with ``WaitResponses`` false only).
     - The fence clears only when the response-plane egress queue of the
       agent is empty, and a reset agent takes and drops every beat offered
       to it until ``FENCE.RELEASED`` is set. Both added to the interface
       specification (Fences, Agent Obligations).
     - ``model_release_queued_response.txt``
   * - Agent 1 sends GetM to a line in I and is granted M. A set recall starts
       while the Data(M) is on its way, agent 1 takes the Inv-Set in IM_D and
       acknowledges, and the line is rewritten as I. The Data(M) serves one
       store, and the PutM that returns it finds the line in I and is
       acknowledged as stale. With ``LossClearOn`` the model then fails on
       "memory is current when the line is absent".
     - While the set loss flag is set every fill of the line is poisoned, so
       no read returns the old data. The interface specification states the
       outcome of this PutM and that a LOSS_CLEAR declares the memory data
       of the set good, so software rewrites or discards the lines of the
       set before it clears the flag. The run with ``LossClearOn`` clears
       it without doing so, and its failure is the specified outcome.
     - ``model_setrecall_imdi_store.txt``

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
* A fence leaves idle directory entries as they are. The next request,
  eviction or DMA operation on a line counts fenced agents as absent, and a
  line owned by a fenced agent becomes V with poison and dirty set before the
  operation runs. An operation that keeps a line in S keeps the bits of
  fenced sharers, and one that moves it out of S clears them. The
  specification leaves this free, because every use masks fenced agents.
* A request of a fenced agent that reaches the home is refused and changes
  nothing, whenever it was sent. A tracker that had already started for it
  completes and leaves the requester out.
* The release sweep step on a line waits behind a live transaction of the
  line, like a request. Requests of other agents and sweep steps meet on a
  line in either order with the same outcome. The interface specification
  states this at its meeting points.
* An S line that the sweep leaves with no sharer bit becomes V. An S line
  whose only remaining bits belong to agents that stay fenced stays S, as it
  would without the sweep.
* The sweep clears the fence only when no request of the agent waits in the
  block and its response-plane egress queue is empty, and the reset agent
  sends nothing and takes every beat offered to it until then. The interface
  specification states both rules (Fences, Agent Obligations).
* An agent reaches IM_D_I also with a GetM that waits behind the recall,
  because it cannot tell the two cases apart. The PutM that follows the store
  is then written as from the owner. The interface specification states
  both outcomes of that PutM.
* The model's agent answers a deferred forward before it takes an Inv-Set.
  The recall waits for every earlier transaction of the set, so no forward of
  the set can be deferred then, and the interface specification needs no rule
  for it.
* The arbiter reserves the empty slot and the merge write slot when it issues
  a byte-masked DMA write or the completion of one, before P knows whether the
  write hits.

What the Models Leave Out
=========================

The state space grows too fast for the full configuration to finish in five
minutes on the build machine, so each run is cut down as listed below.

* ``protocol_2line``, the run with fence release, allows two GetS or GetM in
  all, over both lines and every agent, and leaves out DMA. Puts, silent
  drops, stores, evictions and releases are not limited. Release with a third
  request or with DMA does not finish within five minutes, so
  ``protocol_2line_3req`` keeps three requests without release, and
  ``protocol_1line`` covers DMA without a request limit on one line, also
  without release. A release sweep therefore never meets a DMA operation or
  a third request in the model, and DMA is modelled on one line only.
* ``protocol_setrecall`` has no release, and no run has a set recall together
  with release or DMA.
* The pipeline model allows four new requests, of which at most one is a DMA
  write.
* At most two agents go silent in ``protocol_2line`` and one in the other
  runs, counted over the whole run, so a released agent goes silent again
  only while that limit allows. Only silent agents time out, so a late answer
  from an agent still alive is not modelled. Its messages would be dropped as
  those of any fenced agent. Software fences (``FENCE_SET``) of an agent that
  still answers are left out for the same reason.
* Software releases only a silent, fenced agent. A release written for an
  agent that is not fenced or is already being swept, which the block
  ignores, is not modelled. A refused request of a fenced agent sends no
  error response in the model, so an error response still queued when the
  fence clears is covered only by the response queue rule, not by a run.
* The protocol model has no memory latency (a miss fills at once), no
  byte masks (a DMA write replaces the line), no poison from memory, SECDED
  or parity, no flush or invalidate maintenance, no quotas, no duplicate
  requests and no malformed messages. Poison is never cleared by a full-line
  write. A flush of one line runs as an eviction does, so the eviction of the
  model stands for it. Whole-cache commands, the invalidate command and the
  lost-line table are not modelled, and LOSS_CLEAR only through
  ``LossClearOn``, which no run of ``make model`` sets. The set recall has
  every way unreadable, so a recall that first evicts readable ways is
  covered only by the eviction of the model.
* The pipeline model has one set, two ways, no RRIP, no partition masks, no
  SECDED, no data array banks, no memory timing, no writeback buffer and no
  fill path. A fill is taken to land at the tag write. DMA writes on a miss
  are merged by the fill and take no merge slot.
* Neither model checks the timing of the RTL (cycle counts, the 12-cycle hit
  latency or throughput).
