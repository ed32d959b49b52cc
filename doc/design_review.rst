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
test is not yet in the suite says so.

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
     - Runahead never reads a device, and does not start on a bundle in W whose
       device read has been sent.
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
     - Not fixed. The lookup hit itself still costs two bubbles, and the third
       is the cost of a taken transfer that only the BTB predicts, which guest
       jumps pay as well. Keeping the native address of the last hit in the
       predictor would skip the lookup's F2 check on the way into F1 and needs
       a new array path there. The case is listed in the known issues.
     - ``top.exit_to_native_btb_empty`` (``make exit-btb-empty-figure``): an ``EXIT x1`` from a function called from two translated return sites, so only the BTB and return stack predict it, with a CSR write before each call so that the fetch queue is empty ahead of the exit. It measures 3 bubbles, the figure of the microarchitecture description, against the lookup-hit target of 2. ``top.exit_to_native_btb`` runs the same loop without the CSR writes and measures 1.50, because the bundles already in the queue cover part of the bubbles there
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
     - Not fixed. Entry from E4 or E5 needs the load/store unit to drop the
       pending loads of a bundle outside W. Translations that keep the
       load's consumer in a later bundle reach runahead as before. Listed in
       the known issues.
     - ``top.runahead_native_same_bundle`` and ``_copy``: the strided kernel
       translated with the load's consumer (an add, or the store of a copy) in
       the load's own bundle, against the runahead target. Both are known
       failures, and ``top.runahead_native_next_bundle``, the same sum with the
       add one bundle later, passes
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
