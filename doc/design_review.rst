Design review
=============

The architecture was reviewed before design work by readers who had no part in
it and got only the requirements and the plan. They worked concrete cases
through it and reported only faults they could show. A second reading of the
plan added the cases from B1 on, and a review of the later changes to the
return stack, store forwarding and runahead exit added those from C1 on. The
rows from D1 on come from a review of EXIT prediction, and those from E1 on
from two reviews of the late register read and its write register, one of the
architecture and one of the issue unit's own plan. Every row below is fixed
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
     - ``top.exit_to_native_btb``: an ``EXIT x1`` from a function called from two translated return sites, so only the BTB and return stack predict it. It measures no bubble, because the fetch queue hides them in that loop, so it does not yet tell two bubbles from three
   * - D2
     - A translated function returns with ``EXIT x1`` to an untranslated
       return site and the next-fetch predictor hits. The native decoder
       keeps the EXIT's block until its D1 and D2 are empty, and the guest
       decoder brings the return site to IS two cycles later than a guest
       return would.
     - missed target
     - Not fixed. Starting the guest decoder while the native decoder still
       holds the EXIT needs the guest decoder emptied on a native decode
       redirect, a change to the guest decoder and issue that this change does
       not make. The case is listed in the known issues with its figure of two
       bubbles.
     - ``top.exit_to_guest``: bubbles on a predicted ``EXIT x1`` back to guest code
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
   * - E1
     - Producer ``add x5`` is in the write register while the file takes it;
       the consumer ``add x6,x5,x3``, issued six bundles later, reads the file
       in E3 in that cycle and gets the old ``x5``, and one cycle later its
       producer is in neither W nor the write register. The same happens to a
       base at a distance of nine and store data at five.
     - data corruption
     - Every read port is write-through from the write register.
     - Not yet in the suite as a directed test at those distances. The issue
       unit's checker compares every read-stage operand flop whose select is
       zero with a reference copy of the files (``a_operand_current``) in
       every top-level test.
   * - E2
     - A bundle holds in E4 on a multiply while a younger one reads an ALU
       result of the same producer bundle; a select fixed in IS would point at
       a stage the producer has left. A held read stage whose operand was read
       from the file before its producer was written keeps the stale value.
     - data corruption
     - Selects move with their producers every cycle, through W and the write
       register. While a read stage holds, its operand flops take every write
       register entry that writes their register.
     - Not yet in the suite as a directed test. ``a_select_live`` and
       ``a_operand_current`` in the issue unit's checker run in every
       top-level test.
   * - E3
     - Bundle B0 writes ``x5`` and the commit bundle C0 reaches W one cycle
       later, while ``x5`` is still in the write register; a checkpoint taken
       from the file alone keeps the old ``x5``, and a rollback in the next
       region loses it.
     - data corruption
     - The checkpoint copies the file merged with the write register, one
       cycle after the commit bundle's W.
     - Not yet in the suite as a directed test. The commit monitor compares
       the shadow copy with the registers at the last commit point at every
       rollback, in ``top.native_commit_regions``, ``top.native_interrupt``
       and the native random tests with interrupts.
   * - E4
     - The plan said both that a consumer reads without a stall when its read
       stage comes at its producer's result stage and that results are
       forwarded one cycle after it, so an FMA result could seem to feed the
       next FMA in the cycle it is rounded.
     - ambiguous specification
     - A result is forwarded from the cycle after its result stage, and the
       description gives the smallest stall-free distance per producer and
       read stage. The design already forwarded only from result flops.
     - ``make native-figure``, ``make ipc`` and ``top.miss_dep`` give the
       figures of the previous design.
   * - E5
     - A native bundle whose own ALU, FP or store-data micro-op reads its
       missing load holds in E4 or E5, W drains, and runahead, which counts
       only a bundle waiting in W, never starts.
     - missed target on such code
     - Not fixed. Entry from E4 or E5 needs the load/store unit to drop the
       pending loads of a bundle outside W; the runahead targets, measured on
       strided kernels, are met. Listed in the known issues.
     - None yet.
   * - E6
     - At a runahead exit the W bundle may be complete; if its writes reached
       the write register, they would land on the restored registers one cycle
       later.
     - ambiguous specification
     - The commit unit sends an empty write mask with every restore, and the
       issue unit's checker asserts that the write register loads nothing in a
       restore cycle (``a_restore_no_write``, ``a_restore_write_register_empty``).
     - ``top.runahead_native_exit``, ``top.runahead_interrupt`` and
       ``top.runahead_native_interrupt`` with the checker on.
   * - E7
     - A restore still drives the lower half of the files from the commit
       unit's decision in the cycle it is made.
     - timing risk
     - Kept: it is one control bit with its data from flops, and delaying it
       would need the checkpoint to hold its restore view one more cycle. The
       issue unit's layout meets setup at the slow corner with 201 ps to
       spare.
     - ``make pnr-issue``
