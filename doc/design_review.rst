Design review
=============

The architecture was reviewed before design work by readers who had no part in
it and got only the requirements and the plan. They worked concrete cases
through it and reported only faults they could show. A second reading of the
plan added the cases from B1 on, and a review of the later changes to the
return stack, store forwarding and runahead exit added those from C1 on. The
rows from D1 on come from a review of EXIT prediction, rows 19 to 21 from a
review of the late register read, which continues the numbering of the first
reading, rows 22 and 23 from a review of the stride prefetcher's plan, rows 24
to 28 from a review of its specification and from its memory ordering model,
and rows 29 to 32 from a review of the microarchitecture of the late register
read. Every row below is fixed
in the current design unless its fix column gives the reason why not, and the
last column names the test or run that would fail on the old plan. A row whose
test is not yet in the suite says so. The rows of the vector extension, whose
fixes are in its specification, follow in a section of their own.

.. list-table::
   :header-rows: 1
   :widths: 4 38 10 30 18

   * - Row
     - Failing case in the plan
     - Severity
     - Fix
     - Test or run
   * - 1
     - A missing ``ld t0`` paired with ``addi t1``; the next bundle ``add t2,t0,t1``
       holds in E4 while the older bundle drains, and its carried bypass select
       for ``t1`` points at E5, which by then holds another bundle.
     - data corruption
     - A held stage captures each operand as it becomes available.
     - ``top.miss_dep`` (``make test``): a missed load paired with an ALU operation, then a bundle that uses both; the issue unit's own checker asserts that a carried select follows its producer
   * - 2
     - A commit at W commits the gated store and clears the alias entry of the
       next region, which a later interrupt or fault rolls back.
     - data corruption
     - Region number per bundle, kept in store buffer and alias entries; a
       commit acts on its own region; a rollback first lets older bundles up to
       the last commit finish W.
     - ``top.native_commit_regions``: every guest instruction of a translated region is a commit point and writes one slot, and timer interrupts roll back to the last commit while younger regions' stores are in flight; the handler checks that exactly the stores before the interrupted PC reached memory
   * - 3
     - Guest pair ``sd t0,0(a0); ld t0,8(a1)`` in memcpy: the store data read the
       paired load's result.
     - data corruption
     - Pairing also forbids a register written by one and read by the other, and
       store-then-load pairs.
     - ``top.memcpy`` and ``top.memcpy_interleave`` (gcc memcpy against Spike), the random programs ``top.random_1`` to ``top.random_4``
   * - 4
     - ``sd a4,-24(s0); ld a5,-24(s0)``: the load forwards in E3 while the store
       data only arrives in E5.
     - data corruption or hang
     - Store address and mask written in E3, visible the same cycle; a load
       whose store has no data yet completes up to two cycles late; no
       store-then-load guest pairs; same-bundle overlap is an illegal bundle.
     - ``top.store_load``: store then load of the same bytes at distances 0 to 3 bundles, full and partial overlap, guest mode; ``top.native_store_load``: the same at distances of one to four native bundles, where a full overlap forwards from the gated store and a partial one rolls back, against Spike at every commit point
   * - 5
     - A missing ``ld a5`` followed by a younger ``li a5,0``; the late load result
       overwrites it.
     - data corruption
     - Every result is written at W in order; a bundle with a missing load,
       divide or square root waits in W.
     - ``top.miss_write``: a missed load followed by a younger write of its destination, and a divide likewise
   * - 6
     - A load refill returns an error after younger instructions have retired,
       so the access fault cannot be precise.
     - imprecise fault
     - The load waits in W, so the fault is precise.
     - ``top.axi_error``: an error response on a load refill gives a precise access fault in guest mode; ``top.native_bus_error``: the same inside a translated region, in its middle and on its commit bundle, rolls back and then faults precisely in guest mode
   * - 7
     - Native runahead exit kept the region's gated stores and wrote the returned
       data into a restored register.
     - data corruption or hang
     - Runahead exit is a rollback in the same mode; the returned line fills the
       cache only.
     - ``top.runahead_native_exit``: a region read-modify-writes a counter, so its gated store lies before the load that starts runahead, checked at every commit point against Spike; ``top.runahead_native_interrupt``: an interrupt at entry, in mid-episode and around the miss's return, taken at the region's checkpoint PC
   * - 8
     - A page fault in firmware context rolled back to guest mode without leaving
       firmware context.
     - hang or security
     - Firmware context never rolls back; its exceptions go to the firmware
       exception vector.
     - ``top.native_firmware``: an illegal bundle and a load access fault in firmware context, entered through ``dbtswuint``, reach the firmware exception vector with their cause, address and PC, and the firmware returns; a page fault in firmware context is not in the test, because the firmware's data accesses run with M-mode privilege there
   * - 9
     - A lookup refill, walk or bitmap read in flight across an invalidate or
       SFENCE.VMA installs a stale entry.
     - data corruption or security
     - Generation count; older fills are dropped and walks restarted.
     - ``top.sfence_walk``: a wrong-path walk and fetch across a page-table store and SFENCE.VMA with long memory latency, checked against Spike; lookup refills come with native mode
   * - 10
     - FENCE.I cleaned the D-cache without draining the store buffer.
     - data corruption
     - FENCE.I drains, cleans, then invalidates; a clean completes on its write
       response.
     - ``top.fencei``: self-modifying guest code through FENCE.I
   * - 11
     - Periodic interrupts roll a long region back forever.
     - livelock
     - The lookup is skipped for the checkpoint PC until an instruction there has
       retired in guest mode.
     - ``top.native_interrupt``: timer interrupts every 1,200 cycles against a region of 32 dependent divides and multiplies; the run must finish and match a run in guest mode
   * - 12
     - A guest page-table entry pointing into the translation cache lets the
       walker read firmware words as entries.
     - security
     - Page-table reads of guest walks inside the range raise an access fault.
     - ``top.tc_range``: guest loads, stores, fetches and walks through a non-leaf entry inside the translation cache range raise access faults; ``top.tcprot_native``: the same walk from a translated load in S-mode rolls back and then faults precisely
   * - 13
     - A reset of the core alone in mid-burst.
     - bus protocol
     - The core's reset is asserted with the interconnect's reset, as the
       interface specification requires.
     - ``top.reset_traffic``: reset in mid-traffic with the memory model reset alongside, and a request in the first cycle after reset
   * - 14
     - A bundle at an entry point straddles a fetch block: three bubbles on a
       lookup hit, 5.25 micro-ops per cycle on a misaligned loop.
     - missed target
     - Entry points and branch targets end in their first fetch block; the
       next-fetch predictor makes loop branches free; predictor updates never
       take an F1 cycle.
     - ``make native-figure`` (``top.native_loop_a0`` to ``_a7``): a loop of seven-slot bundles whose head the translator places after 0 to 7 words, so every 4-byte alignment is laid out, at least 6.0 micro-ops per cycle each; ``make lookup-figure`` (``top.native_lookup``): at most 2 bubbles on a lookup hit
   * - 15
     - Two load streams sharing bits 5:3 collide in one D-cache bank.
     - missed target
     - D-cache tags and data duplicated per pipe.
     - ``top.lockstep``: two load streams 4 KB apart; the IPC loop of ``top.ipc`` also runs loads on both pipes
   * - 16
     - Store buffer search, pick, data mux, merge and align all in E3.
     - unbuildable at 400 MHz
     - Pick by virtual address in E2, confirm by physical address in E3.
     - ``top.synonym`` (synonym store then load against Spike); ``make synth``: the E3 load path is not among the worst paths of the core
   * - 17
     - A page-stride kernel needs a walk to memory per access, so runahead sends
       one miss.
     - missed target
     - The walker allocates page-table lines in the D-cache; a runahead load
       waits for a walk only while it hits.
     - ``top.runahead_4k``: 8 refills outstanding in one episode at a 4 KB stride (target at least 4)
   * - 18
     - A single-port runahead store cache cannot serve two loads and a store.
     - performance
     - Built from flops in banks of at most 4,096 bits.
     - ``top.runahead_bundles``: load-load and load-store bundles in runahead, architectural results checked; ``top.runahead_native_exit``: in a native episode a bundle with a store beside a load, then a bundle of two loads, one of them reading the stored word, checked against Spike
   * - B1
     - A load held in E2 keeps its array output while the store it picked drains
       and frees its entry, then returns the old data.
     - data corruption
     - A held load repeats its array read and store buffer pick when a drain,
       refill or eviction touches the D-cache during the hold.
     - ``top.held_drain`` and ``top.held_drain_backpressure`` against Spike, and the pipeline model of ``make model``
   * - B2
     - A walker refill and a data refill of the same page-table line both
       allocate it, and a store to it is lost.
     - data corruption
     - Walker line misses are tracked with the MSHRs and merged by physical line.
     - ``top.pte_store_walk`` against Spike, and the message model of ``make model``
   * - B3
     - A translation spanning two guest pages runs stale code after the second
       page is remapped.
     - data corruption
     - Native code stays within one guest page between lookups; a crossing goes
       through an exit (native code contract).
     - ``top.native_remap``: in S-mode, a translation at the end of page A exits into page B, whose mapping alternates between two frames with SFENCE.VMA; checked against Spike at every commit point
   * - B4
     - Runahead repeats a device read paired with a missing load.
     - data corruption
     - Runahead never reads a device, and does not start while a bundle whose
       device read has been sent is in flight.
     - ``top.device_runahead``: device reads paired with and behind missing loads, runahead on, each read performed once
   * - B5
     - A refill error for a committed store cannot be precise and blocks the
       store buffer.
     - hang
     - The store is dropped, the bus-error status is set and interrupt 16 is
       raised.
     - ``top.store_refill_error``: the store is dropped, the bus-error status is set and interrupt 16 is taken, with no hang; and the message model of ``make model``
   * - B6
     - A native store forwarding to a load of its own bundle that feeds an ALU of
       the same bundle deadlocks.
     - hang
     - Any overlap between a load and an older store of the same bundle is an
       illegal bundle.
     - ``top.native_same_bundle``: a store in LS0 and a load in LS1 of one bundle, the load feeding an ALU of the bundle, with full, partial and no overlap; the overlapping ones must roll back as illegal bundles
   * - C1
     - A direct call whose fetch block the BTB does not hold is found by the
       decoder, which redirects to the callee without a push, while the call
       still pushes when it resolves. The speculative depth stays one below
       the resolved depth, so the next return reads the entry under its own.
     - performance
     - Each prediction record keeps the return stack's top, depth and
       allocation index at its block. A decoder redirect puts them back and
       then pushes the return address of a call that fetch did not predict.
     - ``top.return_cold_call``: 32 call sites fetched once, each calling a warm function that calls a warm leaf, and a return through a warm shared tail, with no return mispredicted in the window
   * - C2
     - A guest call enters a translated function through a lookup hit, and
       the translation returns with ``EXIT x1``. The exit is neither a call
       nor a return, so no part of the return stack pops, and every later
       guest return reads the entry one level above its own.
     - performance
     - An EXIT through ``x1`` or ``x5`` pops the resolved stack like a
       return, in E5 and at W. The first fix compared the EXIT's target with
       the top of the resolved stack instead, which row D3 replaced.
     - ``top.return_native_exit``: a translation entered by a guest call and left by an exit to ``ra``, as translated functions end, with no return mispredicted in the window
   * - C3
     - The firmware calls a helper with a native JAL, the helper's load
       faults, and the firmware exception handler ends the micro-interrupt
       with ``SYS_UINT_RETURN``. The return restarts the return stack from the
       retired stack, which still holds the helper's return address, so every
       later guest return reads the entry one level above its own.
     - performance
     - Firmware bundles do not update the checkpoint stack, so it keeps the
       state of the micro-interrupt's entry while firmware context lasts,
       and a commit flush that ends firmware context restarts the return
       stack from it.
     - ``top.return_firmware_abort``: a micro-interrupt raised through ``dbtswuint`` at the bottom of six guest levels, whose firmware calls a helper that faults, eight rounds in the window, with no return mispredicted
   * - D1
     - A translated function called from two guest call sites ends with
       ``EXIT x1``, and both return sites are translated. The next-fetch
       entry of the exit's block holds the last return address, so the BTB
       and return stack correct it in F2, and the target reaches its lookup
       one cycle later. The exit into the translation costs three bubbles.
     - missed target
     - A native block leaves the ITLB and the TLC free in F1, so fetch reads
       them there for the return stack top of the cycle before. F2 checks
       that lookup by the full hit rule, and when the block's taken transfer
       is an exit return to that same address, it sends F1 to the native
       address at once. No native address is stored, so an invalidate, a
       remap or a cleared enable can never leave a stale one behind. A
       ``CT_EXIT`` that only the BTB predicts still costs three bubbles.
     - ``top.exit_to_native_btb_empty`` (``make exit-btb-empty-figure``): an ``EXIT x1`` from a function called from two translated return sites, so only the BTB and return stack predict it, with a CSR write before each call so that the fetch queue is empty ahead of the exit, at most 2 bubbles (3.00 before the fix, 1.00 after). ``top.exit_to_native_btb`` runs the same loop without the CSR writes (1.50 before, 0.00 after). ``top.exit_probe_stale``: under exit returns that the BTB and return stack predict, the firmware switches the entry of a return site to a second translation with a TLC invalidate of the line, then back with an invalidate of everything, and the translation switched away from must never run again. ``top.exit_probe_remap``: the same kind of exit return into a translated return site at the start of a page that is switched to another frame with SFENCE.VMA and back, against Spike. A trial copy of fetch that kept the native addresses of its last two probe hits and used them again for the same return address without the TLC read failed both
   * - D2
     - A translated function returns with ``EXIT x1`` to an untranslated
       return site and the next-fetch predictor hits. The native decoder
       keeps the EXIT's block until its D1 and D2 are empty, and the guest
       decoder brings the return site to IS two cycles later than a guest
       return would.
     - missed target
     - The native decoder gives up the EXIT's block when the EXIT enters D1,
       so the guest decoder starts on the return site one stage behind it.
       The native decoder empties the guest decoder while it redirects or
       stands stopped on a bad bundle, and both decoders take the same stall,
       so IS never has two bundles to choose from.
     - ``top.exit_to_guest``: no bubble on a predicted ``EXIT x1`` back to guest code (two before); ``top.exit_handover``: cold jumps at the return sites and an exit predicted to the wrong site, against Spike; ``top.exit_handover_irq``: the same under random interrupts; ``top.exit_stale_jal``: a native decode redirect while the guest decoder has started
   * - D3
     - Guest code returns through ``mv t1, ra`` and ``jr t1``, translated as an
       EXIT through ``x6``. F2 pops nothing for it, but the resolved stack
       popped on any EXIT to the address on top, so the speculative depth
       stayed one above the resolved depth and the caller's return
       mispredicted. In runahead an ``EXIT x1`` with ``x1`` invalid had no
       target to compare.
     - performance
     - Resolution pops on an EXIT by its source register, ``x1`` or ``x5``,
       the rule that F2 uses and the rule of a guest return. The target
       compare is gone.
     - ``top.return_native_exit`` (an ``EXIT x1`` pops, no return mispredicted) and ``top.return_native`` (an exit through ``t4`` moves nothing); ``unit-bpu-ras``
   * - D4
     - A translated region reaches a guest call and ends with an EXIT to the
       callee. Nothing pushes the return address, so the ``EXIT x1`` at the
       end of the callee's translation pops its caller's entry and
       mispredicts.
     - performance
     - The native code contract asks firmware to end a region that reaches a
       guest call with an EXIT to the call instruction, which then runs in
       guest mode and pushes. No EXIT kind pushes.
     - ``top.exit_call_site``: a region exits to the guest call, and the callee's ``EXIT x1`` and every return in the window are predicted
   * - D5
     - The mode check could be read as a compare with the bundle that follows
       the EXIT, which is native after a lookup hit, so every exit into a
       translation would redirect.
     - performance
     - The description states that E4 compares with the predicted target and
       mode carried by the bundle and never with the bundle that follows.
     - ``top.exit_to_native``: bubbles on a predicted EXIT into another translation
   * - D6
     - A reused translation cache slot holds a direct JAL at the place of an
       old exit entry whose guest target has the same value as the JAL's
       native target. The native decoder does not redirect, and the guest
       decoder takes over at that address until E5 finds the mode wrong.
     - performance
     - The native decoder redirects a JAL under an exit mark from D2, and the
       redirected bundle carries no ``pred.exit``. The native decoder's
       checker asserts the latter.
     - ``top.exit_stale_jal``: a reused slot with a JAL under the old exit's entry, no native JAL mispredicted at resolution; the native decoder's checker runs in every native top-level test
   * - 19
     - With the late register read, ``add x5`` is in the write register in
       cycle 9 and the file takes it at the end of that cycle.
       ``add x6,x5,x3``, issued six bundles later, reads the file in E3 in
       cycle 9 and gets the old ``x5``, and in cycle 10 its producer is in
       neither W nor the write register. An address at a distance of nine and
       store data at a distance of five fall into the same hole.
     - data corruption
     - Every read port is write-through from the write register.
     - ``top.late_read_distance`` and ``_native``: every integer and FP producer kind against every read stage over 0 to 15 fillers, with ``top.late_read_distance_cover`` and ``_native_cover`` showing that each pair of producer kind and port stage had a consumer leave W 6, 9 or 5 cycles after its producer, the timing of the hole; ``top.late_read_rewrite`` and ``_native``: two writes of one register in consecutive bundles read behind them, and ``x5`` written beside ``f5``. None has been run on a design without write-through
   * - 20
     - Native B0 holds ``add a5`` and ``mul a6``. B2 reads ``a6`` and holds in
       E4 until the product reaches E7, and B3 reads ``a5``. A select fixed at
       IS would point at E7/ALU0 after B0 has moved on, and a held read stage
       that kept what it read from the file before the producer got there
       would use the old value.
     - data corruption, if selects were fixed at IS
     - A select moves with its producer every cycle, through W and the write
       register, and a held read stage takes the write register's entry for
       its register.
     - ``top.late_read_held_native``: the B0 to B3 case with B2 held two, one or no cycles and ``a5`` read as an ALU operand, an address or store data, the FMA example of the microarchitecture description, and missing loads that hold E4 or W while another operand's producer drains; ``top.late_read_hold``, ``_hold_slow`` and ``_hold_native``: the distance sweep with missing loads at random places and random memory latency and backpressure. None has been run on a design with fixed selects
   * - 21
     - B0 writes ``x5`` and is in W in cycle t, and the commit bundle C0 is in
       W in cycle t+1 while ``x5`` sits in the write register. A checkpoint
       copied from the file in that cycle keeps the old ``x5``, and a rollback
       in the next region loses B0's write.
     - data corruption
     - The checkpoint is copied one cycle after the commit bundle's W from the
       file merged with the write register, and a rollback or runahead entry
       in that cycle restores from the same view.
     - ``top.late_read_commit_native``: ``x5`` written in the bundle before the commit bundle, in the commit bundle and two bundles before it, then an alias fault, an illegal bundle, a device access or an access fault 0 to 2 bundles into the next region, with the replay checked against Spike and the restored shadow copy checked by the monitor; ``top.late_read_commit_runahead``: a runahead episode there, miss timer 1 to 16; ``top.late_read_commit_interrupt``: interrupts swept over the region. None has been run on a design that copies the checkpoint in the commit bundle's W cycle
   * - 22
     - A prefetch holds MSHR 5 for line X. A demand ``ld a0`` to X merges into
       it and waits in W. The read data returns ``SLVERR``, and the prefetch
       rule installs nothing and raises nothing, so the load gets neither its
       data nor a fault and W waits for good.
     - hang
     - A demand access that merges into a prefetch's MSHR clears the entry's
       prefetch bit, so the MSHR is a demand miss from then on and its error
       follows the demand rules: a precise load access fault (a rollback first
       in native mode), a dropped store with ``BUSERR`` and interrupt 16, a
       walk access fault, or an invalid result in runahead. Only an entry whose
       bit is still set when the error arrives installs and raises nothing.
     - ``top.pf_join_error`` (guest), ``top.pf_join_error_native`` and
       ``top.pf_join_error_runahead``: a prefetched line that a load joins
       returns ``SLVERR``, and the bench checks at the bus that each load
       faults exactly when it met the failed read; ``top.pf_error_alone``:
       the same error with no load joined raises nothing
   * - 23
     - A stream fills the MSHRs with prefetches while two are free, down to one
       free. The next bundle's two misses find one MSHR, and in runahead the
       episode's own misses find none, so the memory-level parallelism that
       the runahead target needs is lost.
     - missed target
     - Prefetches hold at most ``MSHRLIMIT`` data MSHRs (four after reset) and
       allocate only while at least three of the eight are free at the start
       of the cycle, on an allocation port served after both pipes and the
       fill engine, so the last two free MSHRs always go to demand misses.
     - ``top.pf_mshr_cap``: streams with prefetches outstanding, then a
       bundle with two misses, neither waiting for an MSHR, and never more
       than ``MSHRLIMIT`` prefetches in flight; ``top.pf_mshr_cap_full`` and
       ``top.pf_mshr_cap_native`` the same at ``MSHRLIMIT`` 15 in guest and
       native mode; ``make runahead-figure`` with the prefetcher on
       (``top.pf_runahead_64``, ``_4k``, ``top.pf_runahead_native_64``,
       ``_4k``)
   * - 24
     - Five MSHRs are busy and three free. In one cycle a load misses in E3 and
       takes one, and a checked prefetch passes the start-of-cycle test of
       three free and takes another. The next bundle's two misses find one
       MSHR, and the second waits, or in runahead is dropped.
     - missed target
     - The fourth port is granted only when three data MSHRs are still free
       after both pipes and the fill engine have allocated in that cycle, so
       two are free at the start of the next cycle. The prefetch checker
       asserts it.
     - ``top.pf_mshr_cap``, ``top.pf_mshr_cap_full`` and
       ``top.pf_mshr_cap_native`` (two misses of one bundle read within 40
       cycles while prefetches hold their share), and the model's
       counterexample for this rule in the memory ordering model; the
       checker's ``a_two_left`` in every test
   * - 25
     - A dense native stream (``c[i] = a[i] + b[i]``) has a load or store
       entering E2 of both pipes every cycle while it hits, and holds both E2
       stages while it misses. The tag check waited for an empty E2, so it never
       ran, the queue filled, and every later request was dropped as *full*.
     - missed target
     - A port is free for a check when the access entering or in E2 is a plain
       store, and also while E2 holds a load and W waits on a refill whose data
       has not all arrived. The held load reads its row again in the next
       cycle, before the hold can end.
     - ``top.pf_stream_native``: the stream from 150-cycle memory with the
       prefetcher on, ``dbtpfissued`` and ``dbtpfused`` growing with the loop;
       ``top.pf_stream_native_runahead``: the same loop with runahead on, in
       native runahead episodes;
       ``top.pf_check_cost``: loads held in E2 by store drains, outside any
       refill wait, take as many cycles with the prefetcher on as off
   * - 26
     - A prefetch allocates its MSHR, waits for the write response of a
       writeback of its line, and the range is written to cover the line
       before its read goes out. The specification said no prefetch read ever
       has an address in the range.
     - ambiguous specification
     - The range is checked before a request enters the queue and when it
       allocates. An allocated prefetch completes as a refill, and no prefetch
       allocates a line in the range in force in its allocation cycle.
     - ``top.pf_range_late``: a range written over the line of a prefetch
       whose read is in flight; the read must be seen on the bus, and the
       line then faults for a guest load; ``top.pf_range_wait``: the range
       written while the prefetch waits for the write response of its line's
       writeback, and the bench requires its read after that response with
       the range in force
   * - 27
     - A counter write at W in cycle w meets prefetch grants in w-2 and w. The
       specification lost "an event of the same cycle", which the two-cycle
       path of the events contradicts.
     - ambiguous specification
     - A write in cycle w loses the events of cycle w-1 and keeps those of w
       on, and a read in cycle r returns the events of r-2 and earlier.
     - ``top.pf_counter_write``: counter writes with the prefetcher off and
       in the middle of a stream, checked against the requests made after
       them. The lost cycle itself cannot be aimed at from a program and is
       not tested
   * - 28
     - A prefetch's error response frees its MSHR silently in the cycle a load
       merges into it, and the load would wait on a free MSHR. The request
       path's read-then-allocate rules were also in no memory ordering model.
     - hang, and an unverified protocol
     - A load that merges in the cycle of any ``fill_done``, an error's
       included, retries its lookup. The memory ordering model now holds a
       prefetch MSHR with and without a joining access and its error
       response, and each rule it needs is listed in the microarchitecture,
       section "Stride prefetcher".
     - ``top.pf_model_join_error`` (a load swept across the error response) and
       ``make model``
   * - 29
     - The first write-up of the late register read let a result be forwarded
       in the cycle its stage computes it. B0 ``fmadd.d fa0`` and B3
       ``fadd.d fa1,fa0,fa2`` three bundles later: in cycle 7 B0 rounds in E7
       while B3 sits in E4 with its select on E7/FP0, so the rounder would
       feed the next FMA's unpack in one cycle. ``addi a0`` to ``ld a1,0(a0)``
       at a distance of three put two 64-bit adds in series in E1.
     - unbuildable at 400 MHz, ambiguous specification
     - The bypass reads result flops only. A result is forwarded from the
       cycle after its result stage, from the next stage's result register or
       from its own stage's register when that stage holds, and the
       microarchitecture description gives the smallest stall-free distance for
       every producer and read stage.
     - ``make pnr-issue`` (the unit meets setup at WC after routing);
       ``top.late_read_distance`` and ``_native``, which check the bundle
       distance at which each consumer runs without a stall
   * - 30
     - A native bundle whose own ALU or store-data micro-op reads its missing
       load (``ld r40`` in LS0, ``add r11,r11,r40`` in ALU0) holds in E4 or E5
       while W drains, so the miss timer, which counts only while W waits on
       a miss, never starts runahead, and each iteration waits for memory.
     - missed target (runahead on such translations)
     - The miss timer counts while the oldest bundle in E3 to W holds on a
       cacheable data miss, once every older bundle has left W and the write
       register is empty. At entry the load/store unit drops every pending
       load of that bundle wherever it stands, issue makes their results
       invalid, and the held stage proceeds. A store of the bundle that still
       waits for its data goes to the runahead store cache as well. The
       checkpoint rules do not change.
     - ``top.runahead_native_same_bundle`` and ``_copy``: the strided kernel
       translated with the load's consumer (an add, or the store of a copy) in
       the load's own bundle, against the runahead target, and
       ``top.runahead_native_next_bundle`` with the add one bundle later.
       ``top.runahead_held_native``: a gated store before the held bundle,
       two misses with the ALU reading the second, store data in E5 and an FP
       consumer, over a miss timer sweep that meets the trigger's return in
       the entry cycle, against the reference. ``top.runahead_held_interrupt``:
       interrupts at and after entry from E4. ``top.runahead_held_bus_error``:
       a bus error on the trigger of an episode entered from E4
   * - 31
     - A runahead bundle is complete in W in the cycle of the runahead exit.
       With the write register, its write of ``a0`` would be loaded in that
       cycle and land on the file one cycle after the restore, so the replay
       would start from the runahead value.
     - data corruption
     - ``lod_commit`` sends an empty write mask with every restore, whatever
       its cause and the state of the bundle in W, so the write register loads
       nothing in a restore cycle. The issue unit's checker asserts it.
     - ``top.runahead_restore_write``, ``_slow``, ``_random``, ``_guest`` and
       ``_guest_random``: bundles that write every checkpointed register stream
       through W while the triggering refill returns, with the miss timer and
       memory latency swept, checked against Spike at the next commit point;
       the commit monitor requires restores that met such a bundle in W
   * - 32
     - The restore writes the lower half of both files in the cycle that
       ``lod_commit`` decides the rollback, which can follow a refill error
       arriving in that cycle. It is the kind of same-cycle decision the write
       register was added to keep off the file.
     - timing risk at 400 MHz
     - Kept and timed. The restore is one control bit, and its data comes from
       the checkpoint flops or from the merged view that starts at the write
       register. The per-slot write enables and the W result data, the path
       that failed before, no longer reach the file.
     - ``make pnr-issue`` and ``make synth`` of the full core, which time the
       path from the refill return through the rollback decision to the file

Vector extension
----------------

Rows V1 to V8 come from a reading of the vector extension plan by a reader who
had no part in it. The strip-mined SAXPY loop, a masked add, a widening FMA
and a unit-stride page fault held when worked through the plan, and the eight
cases below did not. Rows V9 to V13 were found while the specification was
written, by working cases through the plan in the same way. Rows V14 to V27
come from a reading of the written specification by another reader who had no
part in it, who worked each case through the text and ran it on the reference
simulator where the reference decides. The vector unit is not integrated yet, so
every test in the last column is planned and none is in the suite.

.. list-table::
   :header-rows: 1
   :widths: 4 38 10 30 18

   * - Row
     - Failing case in the plan
     - Severity
     - Fix
     - Test or run
   * - V1
     - ``vlseg4e8.v v4,(a0)`` with ``vl = 16`` and segments 8 to 15 on an
       unmapped page. Fields 0 and 1 fault at segment 8 and trap with
       ``vstart = 8`` before fields 2 and 3 run. After the handler maps the
       page, the restart treats segments 0 to 7 as prestart, so ``v6`` and
       ``v7`` never get them, and ``vsseg4e8`` never stores them.
     - data corruption
     - Segment accesses are cracked range by range. Every field part of a
       range runs to its own first fault, and the trap is taken after the
       range's last field part with ``vstart`` at the lowest faulting segment.
     - planned: ``top.vector_segment_fault``, segment loads and stores of every
       NF with the fault in each field and at a page boundary inside a
       segment, restarted after the handler maps the page, against Spike
   * - V2
     - ``vsetvli e8,m8`` (``vl = 128``), ``vle8ff.v v8,(a1)`` faulting at
       element 83 in part 5, then ``vse8.v v8,(a0)``. The store parts read
       ``vl = 128`` before the load writes 83 at W, so 45 bytes past
       ``a0 + 83`` are stored.
     - data corruption
     - A shortening fault-only-first load flushes every younger bundle at its
       W and fetch restarts at the next guest instruction. In native mode it
       rolls the region back (``EVT_VL_SHORTENED``).
     - planned: ``top.vector_first_fault`` and ``_native``, a fault in every
       part followed at once by a consumer of ``vl``, against Spike
   * - V3
     - A native region hoists ``vle32.v v1,(a1)`` above ``sw t1,8(a1)`` as a
       protected load on one entry. With ``a1 = ...0FF8`` the window spans two
       pages (or two rows), the entry records one pass, the store to the
       second page finds no overlap, and ``v1[2]`` keeps the old word.
     - data corruption
     - A protected vector part always takes two consecutive alias entries,
       one per pass, and a checking store that names the first selects both.
     - planned: ``top.vector_protected_cross``, an unaligned protected part
       crossing a row and crossing a page, with an overlapping store on
       either pass
   * - V4
     - ``vfredosum.vs v1,v8,v1`` over four single elements would chain four
       dependent FP adds in E4 to E7, about 11 ns against 10 ns, and its
       consumer four cycles later would read an unfinished value.
     - unbuildable at 400 MHz
     - FP reduction parts iterate on V0, one element every two cycles, and
       their bundle waits in W like a divide.
     - planned: ``make pnr-vpu`` at 400 MHz; ``top.vector_fp_reduction``, FP
       reductions of every SEW and LMUL with a consumer in the next bundle,
       against Spike
   * - V5
     - Guest decode saw ``e32,m1``. A translated region sets ``e8,m8`` and
       exits, predicted, to untranslated ``vadd.vv v16,v8,v24``. The guest
       decoder cracks one 32-bit part where Spike adds bytes across ``v16``
       to ``v23``.
     - data corruption
     - Every EXIT carries the guest ``vtype`` at its target in its ``RD``
       field and the guest decoder loads it at D2. A region that depends on
       the entry ``vtype`` starts with a ``vtype`` guard, and native code
       changes ``vtype`` only by an immediate.
     - planned: ``top.vector_exit_vtype``, exits predicted and mispredicted
       into guest vector code after a region that changed ``vtype``, and a
       translation entered with the wrong ``vtype``
   * - V6
     - An interrupt ends a runahead episode entered on part 3 of a vector
       load. Taken at the checkpoint, it would land inside the instruction,
       where the reference cannot match.
     - unmatchable state
     - Interrupts wait until the instruction's last part retires.
     - planned: ``top.vector_runahead_interrupt``
   * - V7
     - A ``vsetvli`` behind a faulting vector load part would write ``vl`` at
       its result stage, before the trap, so the restarted part uses the
       wrong ``vl``.
     - data corruption
     - ``vl`` is written at W like every result and forwarded from its
       result stage.
     - planned: ``top.vector_vl_trap``, a ``vsetvli`` directly behind a
       faulting load part
   * - V8
     - A reduction, ``vcompress``, ``viota`` or ``vmsbf`` restarted from a
       part with ``vstart`` not zero. V 1.0 lets an implementation reject
       these, and the reference rejects every arithmetic instruction with
       ``vstart`` not zero.
     - mismatch with the reference
     - Vector arithmetic with ``vstart`` not zero is illegal, and only loads
       and stores resume.
     - planned: ``top.vector_vstart_illegal``, each arithmetic class issued
       with ``vstart`` not zero, against Spike
   * - V9
     - ``vssseg2e32.v v4,(a0),a1`` with ``vl = 4`` and a stride of two pages,
       where segment 1 straddles into an unmapped page, so field 1 faults at
       segment 1 and field 0 at none. Under the fix of row V1 field 0 stores
       segments 2 and 3 before the trap reports ``vstart = 1``, a store past
       ``vstart`` that V 1.0 does not allow and that the handler may see.
     - precise trap broken
     - The field parts of a segment store range are one region: only the
       range's last field part is a commit point. A range without a fault
       commits together, and one with a fault commits only the store buffer
       entries below its lowest faulting segment and drops the rest.
     - planned: ``top.vector_segment_store_fault``, strided and indexed
       segment stores with the fault in a later field than a faultless one,
       checking memory at the trap
   * - V10
     - ``vsetvli e32,m2`` then ``vredsum.vs v9, v8, v1``. V 1.0 allows the
       destination inside the ``vs2`` group. Part 0 writes the running sum to
       element 0 of ``v9``, and part 1 then reads ``v9`` as the second source
       register, with its element 0 already replaced.
     - data corruption
     - The running value travels in a reduction carry register of the vector
       unit, scoreboarded like ``vl``. Only the last part writes ``vd``.
     - planned: ``top.vector_reduction_overlap``, integer and FP reductions
       whose ``vd`` is each register of the ``vs2`` group, against Spike
   * - V11
     - A protected ``vle32.v`` at ``...0010`` covers doublewords ``...0010``
       and ``...0018`` in one pass. An alias entry holds one doubleword and
       its byte mask, so a checking store to ``...0018`` is not seen, and the
       same holds for each pass of an unaligned part.
     - data corruption
     - Alias entries hold a 16-byte row and a 16-bit byte mask, which a
       scalar protected load fills as a doubleword inside its row.
     - planned: ``top.vector_protected_rows``, aligned and unaligned
       protected parts with a checking store to each doubleword they cover
   * - V12
     - ``vlsseg2e32.v`` with segment 1 straddling into an unmapped page. Field
       0 loads segments 0 to 3 and field 1 faults at segment 1, so at the trap
       ``v4`` holds elements 2 and 3 that the reference has not written. The
       commit comparison, which requires equal state at every commit point,
       reports a mismatch on a legal outcome.
     - false test failure
     - At a trap inside a load, the commit comparison treats the destination
       elements at or past ``vstart`` as unspecified and checks them again
       when the restarted instruction completes.
     - planned: ``top.vector_segment_fault`` (row V1) with the comparison rule
       in the commit monitor
   * - V13
     - ``vsseg8e8.v v8,(a0)`` with ``vl = 16`` in guest mode. Under the fix of
       row V9 the whole range, 16 segments of 8 bytes stored one element to an
       entry, stays gated until its last field part: 128 entries in a 32-entry
       buffer. The part waits in E3 for room that only the range's own commit
       would free, and the core hangs.
     - hang
     - A segment store range holds at most 16 / NF segments (the largest power
       of two not above it, and not above the register's element count), so a
       range takes at most 16 entries and always fits beside committed entries
       that drain. The part number counts these smaller ranges, at most eight
       per field group.
     - planned: ``top.vector_segment_store_fill``, segment stores of every NF
       at EEW 8 with the buffer filled by earlier committed stores, in guest
       and native mode

   * - V14
     - ``vsse32.v v2,(a1),a2`` at ``e32,m1`` with element 2 on an unmapped
       page, or ``vse8.v`` whose second pass faults, or ``vse32.v`` at
       ``m2`` whose ``LS0`` part faults. Plain vector store entries carry no
       element number, so the trapping bundle either discards its gated
       entries, and elements 0 and 1 are never stored although the restart
       treats them as prestart, or commits them all, and the ``LS1`` part's
       elements past ``vstart`` reach memory.
     - data corruption
     - Every vector store entry records its element (a segment store's, its
       segment). A trap in a store part commits the bundle's gated entries
       below an element limit equal to the new ``vstart`` and drops the rest,
       which covers both slots, and the sequencer writes no entry past its
       first fault. ``commit_lsu_vec_t`` carries the limit for both cases.
     - planned: ``top.vector_store_fault``, unit-stride, strided and indexed
       stores faulting in each part and pass, paired and alone, with memory
       checked against Spike at the trap and after the restart
   * - V15
     - ``vle32.v v8,(a0)`` at ``e32,m4``: runahead starts on parts 2 and 3,
       after parts 0 and 1 committed, and an interrupt ends the episode. The
       replay's first bundle is not a later part by the decoder's count, so
       the interrupt is taken inside the instruction with ``vstart = 8``, the
       state of row V6. A data-return exit followed by an interrupt, and a
       guest interrupt held in firmware context across a code-modification
       micro-interrupt at a later store part, do the same.
     - unmatchable state
     - Commit keeps a mid-instruction bit in its checkpoint, written at W from
       each guest part bundle (set on every part but the last) and cleared by a
       trap entry and a fault-only-first shortening. Interrupts and
       micro-interrupts are taken only while it is clear, so a restore into the
       middle of an instruction holds them until its last part. A handler
       returning to a load with ``vstart`` not zero can still be interrupted
       before the restart, as in the reference.
     - planned: ``top.vector_runahead_interrupt`` (row V6) extended with
       data-return exits and interrupts raised during the replay, and
       ``top.vector_codemod_interrupt``, against Spike
   * - V16
     - ``vredsum.vs v1,v2,v4`` at ``e32,m2`` with ``vl = 3``. Part 1 (elements
       4 to 7) holds no body element and writes the old value back, and as
       the last part it is the only one that writes ``vd``, so the carry from
       part 0 is lost. The reference writes 4 to ``v1[0]``.
     - data corruption
     - The last part of a reduction writes the carry (with its own elements,
       if any) to element 0 of ``vd`` whenever ``vl`` is above 0, and parts
       between pass the carry on. Only ``vl = 0`` leaves ``vd`` unchanged.
     - planned: ``top.vector_reduction_tail``, integer and FP reductions of
       every LMUL with ``vl`` ending in each part and ``vl = 0``, against Spike
   * - V17
     - ``vslidedown.vi v8,v16,31`` at ``e8,m2`` with ``vl = 32`` reaches no
       source for ``v9``, so no part writes it, and elements 1 to 15 of ``v8``
       keep their old value. ``vrgather.vv`` with every index 32 at ``e8,m2``
       has no part that computes any element. The reference writes zero to
       all of them.
     - data corruption
     - The first part of each destination register writes zero to the body
       elements whose source index is VLMAX or more. Every destination
       register of a slide down gets a part, ``(d, d)`` where the
       immediate reaches no source, and ``vrgather.vi`` past VLMAX reads the
       last register of ``vs2``.
     - planned: ``top.vector_slide_gather_range``, slides by amounts across
       VLMAX and gathers with indices at and past VLMAX, every SEW and LMUL,
       against Spike
   * - V18
     - ``vluxei64.v v1,(a0),v8`` at ``e8,m1`` has eight parts that all write
       ``v1``. Paired in ``LS0`` and ``LS1``, each takes the other's bytes
       from the value before the bundle, and only one write survives, so two
       bytes of each pair are lost.
     - data corruption
     - Indexed load parts are paired only when they write different
       registers. With the index EEW above SEW they are cracked alone as a
       chain through the old ``vd``. Native code already may not put them in
       one bundle.
     - planned: ``top.vector_indexed_wide_index``, ``vluxei16`` to
       ``vluxei64`` and the ordered forms at each smaller SEW, against Spike
   * - V19
     - After reset, with ``vtype`` holding ``vill``, a trap handler saves the
       vector file with ``vs1r.v`` and reloads it with ``vl1re8.v``. The
       specification makes both illegal, and the reference runs both.
     - mismatch with the reference
     - Whole-register loads and stores are legal while ``vill`` is set. The
       decoder cracks them from the instruction alone, with SEW equal to their
       EEW, and the interface lists the run.
     - planned: ``top.vector_vill``, every whole-register load and store, and
       ``vmv1r.v``, ``vlm.v`` and ``vmv.x.s``, under ``vill``, against Spike
   * - V20
     - ``vfmv.f.s f1,v1`` with ``FS`` Initial and no flag. The specification
       leaves ``FS`` clean, and the reference sets it Dirty, so ``mstatus``
       and ``SD`` differ.
     - mismatch with the reference
     - A vector instruction sets ``FS`` Dirty when it raises a flag or writes
       an ``f`` register, as any FP register write at W does.
     - planned: ``top.vector_fs_state``, ``vfmv.f.s``, ``vfmv.s.f`` and vector
       FP arithmetic with and without flags from ``FS`` Initial and Clean,
       against Spike
   * - V21
     - ``vsetivli x0,4,e32,m1``, ``csrwi vstart,5`` (or 100), then ``vle32.v``
       or ``vse32.v``. No part holds element 5, so a decoder that cracks from
       the part holding ``vstart`` emits an unknown part or nothing. The
       reference accesses nothing and clears ``vstart``.
     - mismatch with the reference
     - With ``vstart`` at or past the element count (segment count) the
       decoder cracks the last part alone, which accesses nothing, clears
       ``vstart`` and counts the instruction.
     - planned: ``top.vector_vstart_past``, loads and stores of every mode,
       whole-register ones included, with ``vstart`` between ``vl`` and 127,
       against Spike
   * - V22
     - ``vssseg2e8.v v4,(a0),a1`` with ``vl = 2`` and ``a1 = 1``, so field 1
       of segment 0 and field 0 of segment 1 share ``a0 + 1``. We store field
       by field and leave 0 there, the reference stores segment by segment and
       leaves 11, and the interface claimed element order for every store.
     - mismatch with the reference
     - Kept: reordering fields across parts would need a part per segment.
       V 1.0 does not order strided or unordered indexed elements. For an
       ordered indexed segment store, whose segments it does order, we
       depart knowingly, visible only in the data of overlapping fields. The
       interface states the real order and lists the difference.
     - planned: ``top.vector_segment_store_overlap``, self-checking, and
       overlapping segment strides kept out of the Spike-compared random tests
   * - V23
     - ``vsuxseg2ei8.v v4,(a0),v2`` at ``e64,m4``: the store range rule used
       the index EEW, giving eight segments a range, whose fields span four
       data registers while a part reads one. ``vluxseg2ei64.v`` at ``e8,m1``
       had a load range of 16 segments in the interface and of two in the
       cracking.
     - ambiguous specification
     - Both ranges use ``W``, the wider of the data and index EEW: 128 / W
       segments for a load, and for a store the largest power of two not
       above 16 / NF nor 128 / W. The interface wording matches.
     - planned: ``top.vector_segment_indexed``, indexed segment loads and
       stores with the index EEW above and below SEW, against Spike
   * - V24
     - A protected vector part on entries 3 and 4 and a store with only bit 3
       of its check mask. The native code contract checked entry 3 alone, the
       microarchitecture added entry 4 for any store, which would also widen
       a store that names a scalar protected load's entry into an unrelated
       next entry.
     - data corruption
     - A protected vector part marks its first entry as a pair, and a store
       that names a pair entry also checks the next one. Scalar entries are
       never widened, and firmware names only the part's first entry.
     - planned: ``top.vector_protected_cross`` (row V3) extended with stores
       naming the first, the second and a neighbouring scalar entry, in the
       reference model
   * - V25
     - ``vle32.v`` with ``VS`` Initial whose element 0 is misaligned or past
       the end of memory. "Traps after it began" could exclude element 0,
       while the reference sets ``VS`` Dirty.
     - mismatch with the reference
     - A load or store that traps on any element, element 0 included, sets
       ``VS`` Dirty, as every vector micro-op at W does.
     - planned: ``top.vector_vs_state``, faults at element 0 and later from
       ``VS`` Initial and Clean, against Spike
   * - V26
     - ``vslide1down.vx v8,v16,a0`` at ``e32,m2`` with ``vl = 4``. Part
       ``(0, 0)`` inserts the scalar at element 3, and part ``(0, 1)`` then
       computes element 3 from ``v16[4]`` and overwrites it.
     - ambiguous specification
     - Element ``vl - 1`` takes the scalar in the last part of its register,
       ``(d, d + 1)`` when it exists, and no part takes it from ``vs2``.
     - planned: ``top.vector_slide1``, ``vslide1down`` and ``vfslide1down``
       with ``vl`` ending in each register, against Spike
   * - V27
     - A two-bundle ``vle32.v v8,(a0)`` at ``m4`` followed by a jump to a
       translated entry. Between its bundles the committed ``vstart`` is 8,
       and fetch, which runs ahead, drops the lookup hit of the later entry.
     - lost lookup hits
     - Only a redirect from commit whose restored ``vstart`` is not zero
       carries ``no_lookup``, and the transient committed value is not used.
     - planned: ``top.vector_lookup_vstart``, a translated loop entered right
       after a multi-part load, and a trap return into a load with ``vstart``
       not zero
