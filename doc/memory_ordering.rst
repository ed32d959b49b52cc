Memory ordering of the data side
================================

Stores leave the pipeline in E3 and E5 but reach the D-cache only after their
region has committed, loads may find their data in four places (the store
buffer, the runahead store cache, the D-cache and a refill in flight), and the
walker, the MSHRs and the writeback buffer all move lines between the cache
and the bus. The rules that keep these consistent were model-checked with two
small Murphi models before the store buffer, forwarding and miss handling were
written, and a third model adds the prefetch fill of the stride prefetcher.
Every fault they found is listed below with a stimulus and the expected
outcome, as a test case.

The models are in ``model/`` and run with ``make model`` (outside CI). Each
switch named ``BUG_...`` at the top of a model re-creates one fault of an
earlier plan. With every switch false the model is the design and must report
no error; with one switch true it must report the fault listed below.
``make model THREADS=2`` builds the checkers for two threads. Without it they
use every hardware thread of the machine.

The message model
-----------------

``lsu_messages.m`` works at the level of whole operations and bus messages.
It holds a gated store buffer with region numbers, the commit point of each
region, rollback, drain and forwarding, a one-entry alias table, the runahead
store cache, MSHRs merged by line, one writeback buffer, walker reads, and the
AR, R, AW/W and B channels of each MSHR and of the writeback buffer. A response
that arrives when its requester is in a state that does not expect it is an
error. Memory may answer a read before or after it takes an outstanding write,
as an AXI slave may.

=====================  ======================================================
Size                   Value
=====================  ======================================================
store buffer           2 entries
physical lines         2, both mapping to one cache frame
bytes per line         2, each holding 0 or 1
MSHRs                  2
region numbers         3, wrapping
operations per run     3 loads, stores or walker reads
=====================  ======================================================

=============  ===============================================================
Property       What the model checks
=============  ===============================================================
data           A load returns the value of its own youngest older store, else
               the value of the last drained stores, whether it forwards, hits
               or waits for a refill. A walker read returns drained data only.
               A refill never returns memory older than the drained value.
ownership      One MSHR per line, and a line is never allocated while cached.
order          Committed entries are never younger than gated ones, an entry
               is committed only after the commit point of its own region, and
               no runahead store reaches the store buffer or the drain.
deadlock       From every state some rule can fire, and a run that has used
               its operations ends quiescent with every committed store
               drained.
=============  ===============================================================

The full model explores 26.2 million states in about 3.6 minutes on eight
threads. It leaves out device memory, atomics, line cleans other than a clean
of the cached frame, the alias check beyond one entry, and livelock (a cycle
that makes no progress is not reported). Native mode, runahead and guest mode
switch freely, but runahead is only entered on a guest load miss.

The pipeline model
------------------

``lsu_pipeline.m`` is cycle by cycle. One rule is one clock: it takes the
bundle that enters E2 (two slots, each a load, a store or nothing), whether
the store data of E5 is late, and whether memory answers the oldest read. All
decisions in a cycle read the state from its start, as registers would, and
array and store buffer writes land at its end. The model has the E2 pick by
virtual address and the array read, the E3 physical check of every older
entry and the forwarding decision, the store address in E3 in slot order and
the data in E5, the hold of every stage from the oldest holding one down, a
single array port shared by the pipes and the fill engine, drains by
read-modify-write over two cycles, refills with eviction and writeback, the
probe of the other set for a synonym before a read goes to the bus, loads
that wait for data, a drain or a refill and retry their lookup, and one
prefetch request (section "Prefetch fills").

=====================  ======================================================
Size                   Value
=====================  ======================================================
store buffer           3 entries
sets                   2, one way each (one per virtual line)
physical lines         2; other start states map both virtual lines to one
                       physical line (synonyms)
MSHRs                  2
operations per run     5, or 3 and one prefetch request
=====================  ======================================================

It checks that every load returns the value in program order, one MSHR per
line, that a line is never cached twice or allocated while cached, that the
drain takes only committed entries with data, in order, and deadlock as
above. Without the prefetch request it explored 2.9 million states in about
three minutes on eight threads of a busy machine. The run with the request is
under "Prefetch fills".
The model covers guest mode only: regions, rollback and runahead are in the
message model. It keeps one copy of the arrays (refills and drains write both
copies at once in the design), writebacks reach memory at once (their B
ordering is in the message model), and it has no DTLB, device memory or
atomics.

Decisions
---------

The models needed these rules, which the design follows.

* In guest mode every bundle is its own region, so a load that waits for an
  older overlapping store always waits on a store whose commit point comes
  first. With one region for several guest bundles the load and the store
  would wait for each other.
* A mode change is an exit with the commit attribute, so no gated store is
  left behind in the old mode. A switch with gated stores left them gated
  forever.
* A load decides in its first E3 cycle and keeps that outcome while E3 is
  held. The value it took is correct at that moment, and later drains do not
  change what it should return.
* The fill engine's array writes pass through a register stage and reach the
  arrays one cycle after the engine issues them. A load or atomic in E2 cannot
  leave in a cycle in which the engine writes its set or in which the write
  stage holds a write to its set, and it reads the arrays again after any cycle
  in which the engine or the write stage used the port, because the RAM output
  then belongs to them. A plain store never uses the array read, so it leaves
  E2 whatever the port does.
* A load that waits for forwarded data watches only the store buffer entry,
  never the array port.
* A miss that merges into an MSHR whose refill completes in the same cycle
  retries its lookup instead of waiting on that MSHR.
* A load forwards by the rule of the interface specification, section
  "Memory ordering". Older stores of the load's own virtual index may overlap
  it too, because the pick is the youngest of them. This matters in native
  code, where a committed store can wait in the buffer for its write-allocate
  refill while the next region stores to the same doubleword and loads it
  back. A load that cannot forward waits for the overlapping stores to drain
  (guest mode), rolls back with ``EVT_NO_FORWARD`` (native mode) or returns
  invalid (runahead).
* A committed store whose write-allocate refill returns an error is dropped:
  the drain goes on, ``store_bus_error`` raises the bus-error interrupt
  (cause 16) like a writeback error, and younger loads read the old memory
  value. Keeping the store blocked the store buffer for good.
* A device load never forwards from the store buffer. If an older store
  overlaps it, it waits until that store has gone out and had its write
  response, then reads the device as the oldest operation in W.
* Walker line misses use two MSHR entries of their own (read IDs 10 and 11)
  in the same table as the data misses, so a line needed by both is read once.
* A refill read of a line waits for the B response of a writeback of the same
  line. Without it memory may answer the read first.
* Misaligned accesses are not supported in hardware: a misaligned load raises
  ``EXC_LOAD_MISALIGNED`` and a misaligned store, SC or AMO raises
  ``EXC_STORE_MISALIGNED`` (LR counts as a load), with the address in tval,
  before translation. The reference runs of Spike must be set to trap on
  misaligned accesses too. An access therefore never crosses a doubleword,
  and each store buffer entry is one doubleword with a byte mask.

Counterexamples and test cases
------------------------------

Each row is a fault a model found, with a stimulus that reaches it at full
size and what must happen. "Line X" and "line Y" share a set; "VA1" and "VA2"
are virtual addresses of one physical line with different bits 13:12.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Fault
     - Stimulus
     - Expected
   * - Refill before the writeback response (message model)
     - Store to line X and let it drain; fill the set with four other lines so
       X is evicted dirty; hold the B response of that writeback and load X.
     - No AR for X until the B response; the load returns the stored value.
   * - Walker and MSHR read one line (message model)
     - A load misses on line X; while its refill is outstanding the walker
       reads a PTE in line X.
     - One AR for X; the walker response and the load both see the line.
   * - Store refill error blocks the buffer (message model)
     - Committed store to an uncached line whose refill returns SLVERR, then
       further stores.
     - The store is dropped, ``store_bus_error`` pulses once, later stores
       drain, and a later load of the line returns the old memory value.
   * - Commit of a younger region (message model)
     - Native: a store in region C+1 reaches the store buffer before the commit
       of region C reaches W; then an interrupt rolls C+1 back.
     - Only region C's stores drain; memory never sees the store of C+1.
   * - Runahead store in the store buffer (message model)
     - A store executes in runahead.
     - It writes the runahead store cache only; the store buffer is unchanged
       and the store never reaches the bus.
   * - Lost store seen by a younger load (message model)
     - As the refill error row, with a load of the same bytes issued after the
       store.
     - The load returns the old memory value (decided outcome).
   * - Held E2 misses a drain (pipeline model)
     - Bundle 1: load A (misses) and store A; bundle 2: load A, held in E2
       while bundle 1 waits in W; the store commits and drains during the hold.
     - Bundle 2's load returns the store's value, not the old array data.
   * - E3 checks only the pick (pipeline model)
     - Store through VA1, then a load through VA2 of the same bytes.
     - The load is pending until the store drains and returns its value (guest
       mode); in native mode it raises ``EVT_NO_FORWARD``.
   * - Line cached in two sets (pipeline model)
     - Loads through VA1 and VA2, then a load through VA2 after the line was
       filled through VA1.
     - The line is in one set at a time: the second miss evicts the first copy
       (with its writeback if dirty) before its refill allocates.
   * - Forward before the data (pipeline model)
     - Bundle: load A and store A; next bundle: load A, with the store data
       late in E5.
     - The load is ``LS_PENDING`` and returns the store data once captured.
   * - E2 leaves with data from before a refill (pipeline model)
     - Bundle of two loads to line A (miss), then a load to A that reaches E3
       in the cycle the refill writes A.
     - One AR for A; every load returns A's data.
   * - Forwarding wait stalled by the array port (pipeline model)
     - Load forwarding from a store whose data is late while the fill engine
       drains stores every cycle.
     - The load returns as soon as the data is captured; its entry is never
       read after it drained.

Cases found in simulation
-------------------------

A random testbench of the unit alone (loads, stores, atomics and device
accesses over six lines of one set, synonyms through the DTLB, random kills,
native regions with rollback, runahead episodes, bus backpressure and a final
clean compared with a byte-level reference) found four more ordering faults
in the first RTL, outside what the models contain. They are fixed and belong
in the unit's tests.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Fault
     - Stimulus
     - Expected
   * - Victim lost behind a device store
     - A committed device store waits for its B response while a refill evicts
       a dirty line.
     - The line is written back once the device store completes; a later load
       of it returns the stored data.
   * - Device read lost to a busy read channel
     - A device load reaches W while refills hold the read address channel
       under backpressure.
     - Exactly one read with ID 13 is sent and the load returns its data.
   * - Retried lookup answered to another load
     - A trap flush kills W while the oldest load's retried lookup is in the
       fill engine; the next oldest load waits on another address.
     - The stale result is dropped and the load gets its own data.
   * - Runahead entry as the trigger line arrives
     - Runahead is entered in the cycle the refill of the waiting load writes
       the cache.
     - ``trigger_returned`` is asserted in the next cycle and runahead exits.

A top-level test found one more. A load in LS0 that misses while every MSHR is
busy waits in E3 and decides again each cycle. The store in LS1 of its bundle
used to write the store buffer meanwhile, so the load then found a younger
gated store of its own bundle overlapping it and waited for that store to
drain, while the store waited for the bundle to commit. An LS1 store that
overlaps a missing LS0 load of its bundle now waits in E3 until the load has
its MSHR, which costs at least one cycle. The MSHR grant itself arrives too
late in the cycle to decide the store's allocation.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Fault
     - Stimulus
     - Expected
   * - Younger store of the bundle seen by a waiting load
     - Guest bundle of a load and a store of the same doubleword, the load
       missing while earlier misses hold all eight MSHRs
       (``top.mshr_full_pair``).
     - The load returns the old value and the store drains after the bundle
       commits.

Prefetch fills
--------------

A prefetch fill is an MSHR user with no waiting load. It takes an MSHR, probes
the other candidate sets, waits for a writeback of its line, reads the line and
installs it over a victim exactly as a demand miss does, so every rule of the
models above applies to it. What is new is that a demand access can join it
later, that its error response must go unnoticed when none did, and that it
competes for MSHRs under a limit of its own. ``lsu_prefetch.m`` checks these at
message level.

The model
^^^^^^^^^

The model holds two physical lines, each of which may sit in either of two
sets, so a line cached through one virtual index is a synonym of the same line
requested through the other. Around them are the requesters that can meet a
prefetch on one line: a committed store at the head of the store buffer, a
demand load (guest mode, native mode, where an interrupt may roll it back, or
runahead, where it returns invalid), and a page-walk read. A prefetch request
waits in a one-place queue, checks the tags of its own set, and allocates an
MSHR under the MSHR limit and the three-free rule, as the interface
specification, section "Stride prefetcher", gives them. Every MSHR probes the
other set before its read and evicts a copy there through the one-entry
writeback buffer. AR, R, AW/W and B are separate messages, and memory may
answer a read before or after it takes an outstanding write. A response that
reaches an MSHR or the writeback buffer in a state that does not expect it is
an error. Two rules let two requests act in one cycle, as the design allows: a
load miss together with a prefetch allocation, and a load merging into a
prefetch's MSHR in the cycle its error response is taken.

=====================  ======================================================
Size                   Value
=====================  ======================================================
physical lines         2, each in either set
sets                   2, one way each (two of the four candidate sets)
MSHRs                  4, two of them for the modelled lines and the rest
                       held by misses to other lines
MSHR limit             1 for prefetches
three-free rule        a prefetch allocates only while 3 MSHRs are free
store buffer           1 committed entry
requesters             1 load, 1 walk read, 1 queued prefetch request
operations per run     4 (stores, loads, walks, requests, other misses, mode
                       changes and queue clears), and 1 reset
=====================  ======================================================

=============  ===============================================================
Property       What the model checks
=============  ===============================================================
ownership      A line is cached in at most one set, one MSHR holds a line,
               and a refill never allocates a line that is already cached.
data           A cached line holds the value of the last drained store, a
               clean line equals memory, a refill never returns memory older
               than the drained value, and a demand load and a walk read
               return the latest drained or forwarded value.
order          No read of a line is answered before the write response of a
               writeback of that line, no response arrives for an MSHR or a
               writeback that sent no request, and prefetches hold at most
               the limit and leave at least two MSHRs free when they allocate.
deadlock       From every state some rule can fire, a waiting load or walk
               always has an MSHR of its line that will answer it, and a run
               that has used its operations ends with every MSHR, the
               writeback buffer, the queue and the store buffer empty.
=============  ===============================================================

Sixteen cover points must each be hit, and a point that is not hit fails the
run. They include a load, a runahead load, a walk and a drain joining a
prefetch, a prefetch error that installs nothing, a prefetch fill with a dirty
victim, a prefetch evicting a dirty synonym and waiting for its write
response, a fill that overtakes a checked request of its line, a queued
request and a prefetch MSHR outliving a runahead exit and a rollback, and
requests waiting for the three free MSHRs and for the limit.

The tag check in the pipeline model
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The queue reads the tags in one cycle and allocates in a later one, so
``lsu_pipeline.m`` carries one prefetch request too. It reads the tags of its
set at the end of a cycle in which the array port is idle (the fill engine
does not use it, no retried lookup needs it and no access sits in E2),
compares them in the next cycle, and is offered to the MSHRs from the cycle
after that. The offer is served after the pipes and the fill engine, and an
MSHR whose refill completes in that cycle still counts as a match, so the
request is dropped. Because the queue offers one checked place a cycle, the
model may pass this request over in any cycle. A refill of its line that
completes in the compare cycle or later clears its check. Runs with a request
have three memory operations, and the runs without one keep five.

Results
^^^^^^^

``make model THREADS=2`` on a machine shared with other jobs gave:

=================  ============  ==============  ========  ========================
Model              States        Rules fired     Time      Result
=================  ============  ==============  ========  ========================
``lsu_messages``   26,205,300    135,823,641     950 s     no error
``lsu_pipeline``   3,182,055     33,021,836      1,245 s   no error
``lsu_prefetch``   3,379,508     15,885,898      108 s     no error, 16 of 16 cover
                                                           points hit
=================  ============  ==============  ========  ========================

Two of the three models run past five minutes on two threads of a loaded
machine. On eight threads the message model took 3.6 minutes and the pipeline
model without the prefetch request about three, so they are kept at the sizes
above. The pipeline model with the request (about 10 % more states) has not
been timed on eight threads. Each ``BUG_...`` switch of the prefetch model, and each of the six of the
extended pipeline model, was run on its own and reported its fault. The
message model did not change, and its switches were not run again.

Rules
^^^^^

The model needed these rules, and the interface specification, section
"Stride prefetcher", states each of them. The model shows what breaks without
each. The last two concern single cycles, and the model found them missing
from an earlier form of that section.

1. A demand merge (a load in E3, a retried lookup, a store drain, a walk read
   or a runahead load) clears the prefetch bit of the MSHR, and from then on
   an error response follows the demand rules.
2. A request that passed its tag check becomes unchecked when a refill of its
   line completes in the compare cycle or later, and checks the tags again.
   Clearing it only in the compare cycle is not enough, because a request that
   the queue passes over in the cycle of the refill would allocate the line in
   the next one.
3. A prefetch MSHR probes the other candidate sets like a demand miss.
4. A prefetch read waits for the write response of a writeback of its line.
5. The wait for a writeback is decided after the probe, so it includes the
   writeback that the probe itself started. This holds for demand misses too.
6. Reset is asserted together with the interconnect's reset, so no response
   of a request from before the reset arrives.
7. The three-free rule counts the allocations of the pipes and the fill engine
   in the same cycle. Counting the free MSHRs at the start of the cycle lets a
   prefetch take one of the last two free MSHRs when a pipe allocates in the
   same cycle, so the next bundle's two misses can wait for a prefetch. The
   prefetch port is therefore granted only when three MSHRs are free after the
   other ports' allocations of the cycle, for example only in a cycle in which
   no other port asks for one.
8. A demand access that merges into a prefetch's MSHR in the cycle its error
   response is taken retries its lookup, as a merge does in the cycle a refill
   completes. The error path sees the prefetch bit as it was at the start of
   the cycle, raises nothing and frees the MSHR, so a merge that waited on it
   would wait forever. The retried lookup misses, allocates a demand MSHR and
   takes the demand outcome of a second error.

Counterexamples
^^^^^^^^^^^^^^^

Each row is a fault that one switch re-creates, with the model's trace in
brief, and the directed top-level test that reaches the same case at full size.
"X" is a line and "S0" and "S1" are two of its candidate sets.

.. list-table::
   :header-rows: 1
   :widths: 20 45 35

   * - Fault (switch)
     - Trace
     - Test and expected outcome
   * - A joined prefetch stays a prefetch (``BUG_JOIN_STAYS_PREFETCH``, rule 1)
     - A prefetch of X allocates; a load or walk read of X merges; the read
       returns SLVERR; the prefetch rule installs nothing and frees the MSHR,
       and the load waits for ever.
     - ``top.pf_model_join_error``, ``top.pf_model_join_runahead``,
       ``top.pf_model_join_native``: a precise load access fault, a dropped
       store with interrupt 16, an invalid runahead result and one fault
       after the exit, and a rollback followed by the fault in guest mode.
   * - Stale tag check (``BUG_STALE_TAG_CHECK``, rule 2)
     - A request for X in S1 passes its tag check; a store drain misses,
       refills X into S1 and writes it; the request then allocates, since no
       MSHR holds X any more, and installs X in S1 a second time, over the
       stored data.
     - ``top.pf_model_stale_check``: the request waits at the MSHR limit while
       a store refills its line; the store's data survives, one request is
       issued and one dropped.
   * - Check kept after the compare cycle (``BUG_CHECK_SURVIVES_FILL`` and
       ``BUG_CHECK_NEVER_CLEARED`` of the pipeline model, rule 2)
     - A load of A misses; the request for A reads the tags while A's refill
       is out and a second miss holds the other MSHR; A's refill completes in
       a cycle in which the queue offers another place; in the next cycle the
       request allocates A, and its refill finds A cached.
     - ``top.pf_model_stale_check``, as above.
   * - Prefetch without the probe (``BUG_PREFETCH_NO_PROBE``, rule 3)
     - A store drain leaves X dirty in S0; a prefetch of X in S1 reads and
       installs it without probing S0.
     - ``top.pf_model_synonym``: a line dirty through one virtual page is
       prefetched through another, and every synonym returns the stored data.
   * - Prefetch read before the writeback (``BUG_PREFETCH_IGNORES_WB``, rule 4)
     - X is dirty in S1; a prefetch of X in S0 evicts it into the writeback
       buffer and sends its read at once; memory answers with the old X.
     - ``top.pf_model_synonym`` and ``top.pf_model_dirty_victim`` (a line
       evicted dirty and prefetched back while its writeback is out).
   * - Writeback wait before the probe (``BUG_WB_CHECK_BEFORE_PROBE``, rule 5)
     - As above with a demand load of X through S0: no writeback is pending at
       allocation, the probe then writes back the dirty copy, and the read
       overtakes it.
     - ``top.pf_model_synonym``, ``top.pf_model_dirty_victim``.
   * - Core reset without the bus (``BUG_BUS_NOT_RESET``, rule 6)
     - A walk read sends its AR; reset; the old R arrives at an idle MSHR.
     - ``top.pf_model_reset``: reset in the middle of prefetch traffic; the
       program starts again with the prefetcher off, its counters at zero and
       its data correct.
   * - Free MSHRs counted at the start of the cycle
       (``BUG_FREE_AT_CYCLE_START``, rule 7)
     - Three of four MSHRs are free; a load miss and a checked request
       allocate in one cycle, and one MSHR is left.
     - ``top.pf_model_cap`` covers the limit and the rule itself (a bundle of
       two misses behind a burst of prefetches is served within one memory
       latency). The single-cycle case is not reachable from a program and is
       left to the prefetch checker's assertion that two data MSHRs stay free
       after a prefetch allocation.
   * - Merge in the cycle of an error response (``BUG_MERGE_AT_ERROR_WAITS``,
       rule 8)
     - A prefetch of X sends its read; the R is SLVERR; in that cycle a load
       of X merges; the error path frees the MSHR and the load waits for ever.
     - ``top.pf_model_join_error`` sweeps the load across the error response
       one cycle of delay at a time; every load takes exactly one fault and
       none hangs.

Two races need no counterexample but have their own tests: a prefetch refill
against committed stores to its line (``top.pf_model_drain_race``, with the
delay swept across the refill) and an error on a prefetch that no demand
access joined (``top.pf_model_error_silent``: no trap, no interrupt, no status
bit, and a later load of each line faults precisely).

Each of the ten tests was run on the RTL with the prefetcher and passes. The
tests that join a failing line read it many times, so they give the bench's
L2 the DRAM latency. At the shorter L2 latency the second and later refills of
the line return before the joining load reaches E3, and nothing joins.

Not modelled
------------

The alias table is modelled with a single entry only. The 16-entry table of
the design, written when a protected load leaves W and checked against the
loads still in flight, is checked by the assertions of the LSU checker. Device accesses, atomics,
LR/SC reservations, DTLB misses during runahead and the runahead store cache
contents are not in these models and are left to directed tests.

The prefetch model leaves the cycles of the tag check to the pipeline model.
Neither has the queue's four places with their duplicate and full drops (the
pipeline model passes its one request over in any cycle instead), the page,
device and range drops, training, the prefetched mark or the three counters.
The pipeline model writes the arrays in the cycle the fill engine acts, so the
rule for a set that the write stage writes in the compare cycle is not
checked. The prefetch model has no gated stores or regions and no second load
in a bundle, so the three-free rule is checked as "a prefetch allocation
leaves at least two MSHRs free". It models two of the four candidate sets, one
way per set, and scales the eight MSHRs, the limit of four and the queue down
as its size table gives.
