Lodi-DBT verification
=====================

The core is checked at two levels. Each hard unit has a testbench of its own
under ``dv/unit``. The whole core is checked by one top-level testbench that
runs gcc-built programs from the boot address and compares every retired guest
instruction with the reference simulator Spike. This document covers the top
level first (the bench, the programs, how results are judged, and the figures
the design must reach) and then the unit testbenches and the native reference
model.

Top-level testbench
-------------------

The bench (``lod_tb_top``) is plain module-based SystemVerilog. It instantiates
``lod_core`` with ``boot_address`` at ``0x8000_0000`` unless a test sets it, and connects it to an AXI4
slave memory model, which also decodes a small device region. A commit monitor
is bound into ``lod_commit`` and writes a commit log without adding a port to
the design. Further monitors are bound into units in the same way and read
only their ports: the store monitor into ``lod_lsu``, the drain monitor into
``lod_lsu_sb``, the D-cache monitor into ``lod_lsu_arrays`` and the branch
monitor into ``lod_bpu``. The bench itself follows the runahead state
(``runahead_ctrl``), the retire report (``commit_retire``) and the
configuration (``csr_cfg``) at the ports of ``lod_commit``, read through the
commit monitor, and reads nothing else inside the core. The same references
therefore hold in the synthesized netlist, which keeps each unit with its port
names (section "Netlist simulation").

.. list-table::
   :header-rows: 1

   * - Component
     - Job
   * - ``lod_tb_top``
     - clock, reset, ``boot_address``, ``time_value``, interrupt lines, end of test, hang and time-out checks, runahead counts, the first instruction read after each reset against the boot address
   * - ``lod_tb_axi_mem``
     - AXI4 slave: image and sparse memory, L2 and DRAM latency, backpressure, reordering, error ranges, slave-side protocol assertions
   * - ``lod_tb_device``
     - exit, console, interrupt and counting registers
   * - ``lod_tb_commit_monitor``
     - bound into ``lod_commit``; commit log, measurement window, cover points
   * - ``lod_tb_store_monitor``
     - bound into ``lod_lsu``; follows every memory micro-op from E1 to commit and hands committed stores to the scoreboard; store log
   * - ``lod_tb_drain_monitor``
     - bound into ``lod_lsu_sb``; every store leaving the store buffer
   * - ``lod_tb_dcache_monitor``
     - bound into ``lod_lsu_arrays``; tags of every set, every data row write with its physical address
   * - ``lod_tb_store_pkg``
     - the store scoreboard
   * - ``lod_tb_branch_monitor``
     - bound into ``lod_bpu``; resolved transfers and mispredicts by kind inside the window
   * - ``lod_tb_decode_monitor``
     - bound into ``lod_core``; over the whole run, predicted exits issued, guest bundles issued right behind one, guest flushes by the native decoder while the guest decoder holds instructions, guest decode redirects on the first guest bundle after native code, and flushes from issue while both decoders hold work
   * - ``lod_tb_mem_selftest``
     - drives the memory model and device from a small master BFM and checks them on their own
   * - ``lod_gate_monitor``
     - netlist runs only, bound into ``lod_tb_top``; unknown values on the AXI control outputs after reset

Store scoreboard
^^^^^^^^^^^^^^^^

The scoreboard checks that no store reaches the D-cache or the bus before it
commits, that no store of a discarded region or of runahead reaches either,
and that every committed store reaches one of them, in order per address. It
does not trust the store buffer: the committed stores come from the store
monitor, which follows each memory micro-op with the stage control
(``issue_pipe``) the way the units' own stage registers do. The address is
added in E1 from ``issue_lsu_e1``, a fault is taken from ``lsu_issue_e3``, the
data from ``issue_lsu_e5`` and an atomic's old value from
``lsu_issue_return``. The physical address comes from the translations that
``mmu_lsu_dtlb_fill`` delivers. A store commits when
``commit_lsu_ctrl.commit`` names its region while it is in W or after it has
left W. A store that passes W during runahead, is killed before it commits, or
is still gated at ``discard_gated`` never commits. An atomic writes the
result that the ISA gives for its old value and register operand, and an SC
writes only when it returns 0.

.. list-table::
   :header-rows: 1

   * - Event
     - Check
   * - a store leaves the store buffer (``head_pop``)
     - it is the oldest committed store that has not left yet, with the same doubleword, byte mask and data
   * - a D-cache data row is written
     - every byte holds what memory holds, the last committed store that reached the D-cache, or a drained store still on its way; a drained value seen in the array replaces the older ones
   * - a line is written back on the bus
     - every byte as for a row write
   * - a device store reaches the bus
     - it is the oldest committed device store, with the same address, strobes and data
   * - a drained store is not seen in the D-cache within 2,000 cycles
     - error
   * - a store leaves W and is never committed nor discarded
     - reported at the end of the test

A row write that no committed store explains waits up to 64 cycles before it
fails, because an atomic writes the D-cache before its old value returns to
issue. For the same reason an atomic's result is also matched against the row
writes of the last 64 cycles, so a byte that the atomic leaves unchanged is not
reported as a store that never arrived. A device store reaches the bus before its entry leaves the store
buffer, so it is matched against the oldest committed store then. A line that
gets an error response is left out, because its stores may be lost, and a
reset empties the scoreboard with the caches. The scoreboard runs in every
top-level test, and the test fails on any error.

Reset is asserted to the core and to the memory model together, as the
interface specification requires, because AXI has no way to abandon a burst.
The first assertion happens one time unit after start, so every asynchronous
reset flop sees an edge. ``time_value`` counts up once every
``+time_divider`` cycles and is cleared by reset.

Memory model
^^^^^^^^^^^^

Main memory starts at ``0x8000_0000``. The first 4 MB are an array loaded with
``$readmemh`` from the program image, and everything above it is a sparse array
that reads as zero until written. ``dv/scripts/elf2hex.py`` makes the image from
the ELF with the toolchain's ``objcopy``, placed at the lowest loaded address, so
a program can be linked above ``0x8000_0000``.

A line that the model has not seen before costs the DRAM latency, and a line
seen before costs the L2 latency (a direct-mapped tag array of 4,096 lines
stands in for the L2). Every ready on AR, AW and W is asserted at random with
probability ``+ready_percent``, and every R beat and B response waits a random
number of cycles (``+valid_percent``). With ``+ready_percent=100`` the readies
stay asserted through reset, so a request in the first cycle after reset is
accepted at once. Read data returns in order per ID and
in random order across IDs. A burst is sent whole unless ``+interleave=1``,
which lets beats of different IDs interleave. Write data is taken in AW order
and may arrive before its address. Randomness comes from the simulator seed,
which every test fixes.

An address in ``[+slverr_low, +slverr_high]`` is answered with SLVERR, one in
``[+decerr_low, +decerr_high]`` with DECERR, and any address that is neither
main memory nor the device region with DECERR. A write (not a read) in
``[+write_error_low, +write_error_high]`` is answered with SLVERR. A failed
write leaves memory unchanged.

The model asserts on the master's behaviour: no AR, AW or W valid during reset,
no unknown valid or ready after it, payload held stable until ready, every
request either one aligned beat of at most 8 bytes or a 64-byte line of four
16-byte beats, single beats only to device addresses, WLAST on the last beat,
and device reads on ID 13. Once the core has raised ``rready`` after a reset it
must keep it high until the next reset. The bench also checks that no lock is
requested.

Device region
^^^^^^^^^^^^^

The device region is ``0x4000_0000`` to ``0x4000_0FFF``. Registers are 64 bits
wide and reset with the model.

.. list-table::
   :header-rows: 1

   * - Offset
     - Register
     - Behaviour
   * - ``0x000``
     - exit
     - a store ends the test with this exit code
   * - ``0x008``
     - console
     - each byte stored is printed, a line at a time
   * - ``0x010``
     - ``msip``
     - bit 0 drives ``m_software_irq``
   * - ``0x018``
     - ``meip``
     - bit 0 drives ``m_external_irq``
   * - ``0x020``
     - ``seip``
     - bit 0 drives ``s_external_irq``
   * - ``0x028``
     - counter
     - every read returns one more than the last
   * - ``0x030``
     - delay
     - cycles until the delay mask takes effect
   * - ``0x038``
     - delay mask
     - lines (bit 0 MSI, 1 MEI, 2 SEI) raised once the delay expires
   * - ``0x040``
     - time
     - the current ``time_value``
   * - ``0x048``
     - random mask
     - lines raised at random, on average once every ``+irq_period`` cycles, until cleared
   * - ``0x050``
     - cycle
     - cycles since reset
   * - ``0x058``
     - runahead delay
     - cycles from a runahead entry to the armed raise
   * - ``0x060``
     - runahead mask
     - lines raised once, the delay after the next ``runahead_ctrl.enter`` (0 raises them for the first active cycle); a write arms it and clears the status
   * - ``0x068``
     - runahead length
     - active cycles of the last finished episode
   * - ``0x070``
     - runahead status
     - bit 0 raised, bit 1 runahead active in the first cycle the lines were high, bits 63:32 active cycles from then on
   * - ``0x078``
     - runahead count
     - runahead entries since reset
   * - ``0x080``
     - entry delay
     - cycles from the last write of the delay mask to the next runahead entry
   * - ``0x088``
     - read count
     - device reads since reset, reads of the read count and read log excepted
   * - ``0x090``
     - read log
     - offsets of the last five reads that the read count counts, 12 bits each, the newest in bits 11:0
   * - ``0x0c0``
     - access log
     - the last four device reads and writes in bus order, 16 bits each, the newest in bits 15:0. An entry holds the offset in bits 11:0 and has bit 15 set for a write. Reads of the read count and read log are left out, and a write is logged ahead of a read taken in the same cycle
   * - ``0x0c8``
     - open refills
     - data refills (IDs 2 to 9) accepted on AR whose last R beat has not yet been taken, as the read is accepted
   * - ``0x100``
     - scratch
     - 32 read/write words

Interrupt lines stay high until software clears them, as level-sensitive
sources do. A handler therefore clears the line and reads the register back, so
the clearing store has reached the device before the handler returns.

Settings
^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Plusarg
     - Default
     - Meaning
   * - ``+image=FILE``
     -
     - program image for ``$readmemh``
   * - ``+commit_log=FILE``
     -
     - commit log of the run
   * - ``+store_log=FILE``
     -
     - committed stores of the run, one line each: virtual address, size, data
   * - ``+store_trace``
     - off
     - every commit and drain of the scoreboard in the log
   * - ``+write_error_low/high=HEX``
     - none
     - SLVERR address range for writes only
   * - ``+l2_latency=N``
     - 20
     - cycles to the first beat, line seen
   * - ``+dram_latency=N``
     - 60
     - cycles to the first beat, new line
   * - ``+device_latency=N``
     - 8
     - cycles for a device access
   * - ``+device_latency_high=N``
     - none
     - each device access takes a random latency from ``+device_latency`` to N cycles
   * - ``+ready_percent=N``
     - 70
     - chance of each AR, AW and W ready
   * - ``+valid_percent=N``
     - 80
     - chance of each R beat and B response
   * - ``+interleave=1``
     - off
     - interleave read beats across IDs
   * - ``+slverr_low/high=HEX``
     - none
     - SLVERR address range
   * - ``+decerr_low/high=HEX``
     - none
     - DECERR address range
   * - ``+time_divider=N``
     - 10
     - cycles per ``time_value`` count
   * - ``+irq_period=N``
     - 400
     - mean cycles between random raisings
   * - ``+reset_pulse_at=N``
     - none
     - cycle of a mid-run reset
   * - ``+reset_pulse_cycles=N``
     - 8
     - length of that reset
   * - ``+irq_after_reset=1``
     - off
     - all interrupt lines high for four cycles after each reset
   * - ``+timeout=N``
     - 2,000,000
     - cycles before the test fails
   * - ``+hang_cycles=N``
     - 20,000
     - cycles without a retirement before the test fails
   * - ``+window_begin/end=HEX``
     -
     - PCs that open and close the measurement window
   * - ``+returns_low/high=HEX``
     - none
     - return PCs that may mispredict; the branch monitor counts the other return mispredicts apart
   * - ``+read_trace``
     - off
     - one log line per accepted read address: cycle, ID, address and the cycle the data is due
   * - ``+slverr_once=1``
     - off
     - the SLVERR range answers only the first read of each line with an error, and later reads with data
   * - ``+reset_pulse_refills=N``
     - 0
     - the mid-run reset waits from ``+reset_pulse_at`` until N data refills are outstanding
   * - ``+reset_pulse_lookups=N``
     - 0
     - the mid-run reset waits from ``+reset_pulse_at`` until N lookup refill reads (ID 12) are outstanding
   * - ``+boot_address=HEX``
     - ``80000000``
     - ``boot_address`` through the first reset and its end
   * - ``+boot_address_pulse=HEX``
     - ``+boot_address``
     - ``boot_address`` through the mid-run reset and its end; the bench places a jump to ``0x8000_0000`` there
   * - ``+boot_address_later=HEX``, ``+boot_change_after=N``
     - none
     - ``boot_address`` changes to the later value N cycles after each reset ends; the bench places there a program that exits with code 0xb0
   * - ``+read_early``
     - off
     - read data is taken at the AR handshake, so a read accepted before a write to its line returns the old data
   * - ``+lookup_latency=N``
     - none
     - cycles to the first beat of every lookup refill read (ID 12), in place of the L2 and DRAM latency
   * - ``+watch_low/high=HEX``
     - none
     - physical range whose data refills and demand loads are recorded line by line (below)
   * - ``+forbidN_low/high=HEX``
     - none
     - N from 0 to 3: a data refill of a line in the range fails the test
   * - ``+expect_readN=HEX``
     - none
     - N from 0 to 3: the test fails unless this line is read
   * - ``+line_trace``
     - off
     - one log line per read, response and demand load in the watched range
   * - ``+w_trace=FILE``
     - none
     - the cycle in which each retired guest instruction or native bundle left W, and its PC
   * - ``+entry_trace``
     - off
     - one log line per runahead entry with its trigger line, and at the end the D-cache row writes of each entry's trigger

Commit log and the reference
----------------------------

Spike, from its Python package, runs the same ELF with ``--log-commits``. The
binary is found from Python through the location of the ``riscv`` package that
the ``spike`` package installs, and it needs the device-tree compiler ``dtc``.
``dv/scripts/spike_run.py`` runs it with ``--isa=rv64gc --priv=msu
--pmpregions=0`` and two memory regions, the device region and 256 MB of main
memory. The core has no PMP, and Spike with PMP entries would refuse S-mode and
U-mode accesses. Spike's defaults already match the core in two ways that
matter: a misaligned load or store traps, and a clear A bit, or a clear D bit on
a store, raises a page fault instead of being set by hardware.

The monitor writes one line per retired guest instruction in Spike's shape::

    core   0: 3 0x0000000080000040 x10 0x0000000000000001

The fields are the privilege mode the instruction ran in, its PC and the
registers it wrote. Register data is taken in the cycle the bundle writes at W
(``issue_commit_w`` masked by ``commit_issue_ctrl.write_mask``, with
``csr_rdata`` replacing the ALU0 write of a CSR read). The retirement itself
comes from ``commit_retire``, which may report in that cycle or the next, so
the monitor keeps the last written bundle. The first instruction of a guest pair
is logged at ``pc`` and the second at ``pc_second``. Traps, rollbacks, native
commits and runahead entries go into the log as comment lines starting with
``#``. Instruction bits are not available at W and are left out. The
comparison takes them from Spike's log when it reports a difference.

Micro-interrupt entries and returns are logged with the cycle of the monitor
(``# micro-interrupt entry at cycle N``), and so is every runahead entry. With
``+read_trace`` the memory model's read lines can be laid beside them, which
is how we follow the walker's reads (IDs 10 and 11) through a test.

``dv/scripts/compare.py`` skips Spike's boot code and starts at the entry point.
It then checks each of the core's records against Spike's record with the same
index: privilege, PC and the list of x and f register writes in order. It then
checks the store log, one store at a time, against the memory writes of
Spike's log (address, size from the width of the data, and data); an AMO's
write is its new value. CSR writes are not compared. A trapped instruction
retires nothing in either log. The program's end is Spike's first store to the
device exit register. The test fails on the first difference, when the core
retires more instructions or commits more stores than Spike, when it retires
fewer instructions or commits fewer stores than Spike up to the program's end,
when the simulation did not end with ``TEST PASSED``, or when Spike's run did
not exit with code 0. The self-test (``compare_selftest``) runs a log against
itself and against copies with a changed register write, a changed store, a
missing store and an early end, which must fail.

Programs end through ``exit()``, which stores the exit code to the device exit
register and then writes ``(code << 1) | 1`` to ``tohost``. The store to the
device ends the simulation, and the ``tohost`` write ends Spike. Spike keeps
running for a few thousand instructions after that, so its log is longer than
the core's, and only the core's records are compared.

Spike models neither interrupts from the device, the timer compare CSRs
(``mtimecmp`` at ``0x7D0`` and ``stimecmp``), the DBT CSRs, bus errors, nor a
reset in mid-run. Tests of these are self-checking: their handlers record what
arrived, and the program's exit code is the verdict.

Floating-point results are compared with Spike, which is built on Berkeley
SoftFloat, the same library that ``softfloatpy`` wraps. ``softfloatpy`` is
the reference for results and flags in the FPU's own tests.

The transaction-level reference model of native bundles, commit and rollback
checks native execution. The guest-mode suite described here does not use it,
because Spike is the reference for every guest instruction.

Programs
--------

Programs are in ``dv/tests/cases`` and are built with the Debian
``gcc-riscv64-unknown-elf`` cross compiler (bare metal, no C library) with
``-march=rv64gc -mabi=lp64d -O2 -mcmodel=medany -nostdlib -ffreestanding``.
``crt0.S`` clears every x and f register, because the core may start from
random state, then sets up the stack, the trap vectors and bss, and calls
``main``. Machine and supervisor trap entries save all registers on a stack of
their own (through ``mscratch`` and ``sscratch``) and call ``handle_trap`` or
``handle_strap`` in C, which return the PC to resume at. ``lib.c`` has the
console, ``printf_lite``, ``check`` and ``exit``. ``link.ld`` places the image
at ``0x8000_0000``.

.. list-table::
   :header-rows: 1

   * - Test
     - Check
     - What it covers
   * - ``hello``
     - Spike
     - start-up, console, exit
   * - ``sort``
     - Spike
     - quicksort and insertion sort, loads, stores, branches
   * - ``crc``
     - Spike
     - CRC-32 by table and by bit
   * - ``matmul``
     - Spike
     - multiply, divide and remainder, including overflow and divide by zero
   * - ``compressed``
     - Spike
     - every compressed quadrant, stack and register forms, compressed jumps
   * - ``memcpy``
     - Spike
     - gcc copy loops, ``sd t0,0(a0); ld t0,8(a1)`` and ``mv a0,a1; ld a1,0(sp)`` (review row 3)
   * - ``atomics``
     - Spike
     - every AMO at both widths, LR/SC success and failure
   * - ``fp``
     - Spike
     - F and D arithmetic, FMA, divide, square root, conversions, compares, classify, flags, rounding modes
   * - ``traps``
     - Spike
     - ECALL, EBREAK, illegal instructions, misaligned loads and stores, access faults, delegation of U-mode traps to S-mode
   * - ``vm``
     - Spike
     - Sv39 tables built by the program, S-mode and U-mode, R/W/X/U faults, A and D bits, SUM, MXR, an invalid entry, remap with SFENCE.VMA
   * - ``fencei``
     - Spike
     - rewritten and patched code made visible by FENCE.I
   * - ``store_load``
     - Spike
     - store then load at distances 0 to 3, full and partial overlap (row 4)
   * - ``miss_write``
     - Spike
     - load miss and divide followed by a younger write of the destination (rows 5 and 6)
   * - ``miss_dep``
     - Spike
     - missed load paired with an ALU op, next bundle reads both (row 1)
   * - ``lockstep``
     - Spike
     - two load streams 4 KB apart (row 15)
   * - ``random_1`` to ``_4``
     - Spike
     - generated RV64GC streams on seeds 1 to 4
   * - ``sort_slow_memory``
     - Spike
     - ``sort`` with 150-cycle DRAM and heavy backpressure
   * - ``memcpy_interleave``
     - Spike
     - ``memcpy`` with interleaved read data
   * - ``hello_random_start``
     - Spike
     - ``hello`` from a random two-state start of ``lod_core``
   * - ``random_1_random_start``
     - Spike
     - ``random_1`` likewise
   * - ``device``
     - self
     - every counting read performed once, including one whose result is overwritten; device order; narrow accesses
   * - ``interrupts``
     - self
     - software, timer and external interrupts in M-mode, delegated timer and external in S-mode, pending while masked, random arrivals during a computation
   * - ``axi_error``
     - self
     - SLVERR on a load refill and on a fetch, DECERR on a device read, precise faults (row 6)
   * - ``reset_traffic``
     - self
     - reset in mid-traffic with the memory model reset alongside, memory ready and interrupt lines high in the first cycles after (row 13)
   * - ``boot_change_1``, ``_10``, ``_500``
     - self
     - ``reset_traffic`` with ``boot_address`` moved to ``0x8080_0000`` 1, 10 or 500 cycles after reset; the program at the value sampled as reset ended must run, and the first instruction read must be its line (interface specification, section "Ports")
   * - ``boot_change_reset``
     - self
     - as ``boot_change_500`` with a mid-traffic reset that ends with ``boot_address`` at ``0x8040_0040``, so that the second boot starts there
   * - ``boot_high``
     - self
     - ``reset_traffic`` linked at ``0x8020_0000`` and booted there, ``boot_address`` moved to ``0x8000_0000`` 10 cycles after reset
   * - ``mem_selftest``
     - self
     - the memory model and device alone
   * - ``compare_selftest``
     - self
     - the comparison on a Spike log against itself and corrupted copies
   * - ``dirty_evict``, ``dirty_evict_backpressure``
     - Spike
     - one D-cache set filled with dirty lines from both pipes; 24 committed stores queued before paired stores to the set and a load of a new line of it, so the stores drain while the refill is on its way and its victim may turn dirty after the miss chose it; everything read back
   * - ``store_fault``
     - Spike
     - store and AMO access faults beyond the physical range, precise, the older store of a pair kept
   * - ``asid_walk``
     - Spike
     - two loads miss right behind a satp write that changes ASID and root without SFENCE.VMA, with page-table lines pushed out of the D-cache, so their walks start under the old translation and meet the walks after the flush
   * - ``walk_handover``
     - Spike
     - a data walk under the old ASID restarted onto the fetch walk of its page (below)
   * - ``walk_faults``
     - Spike
     - loads and stores whose walks end in a fault: megapage and gigapage leaves with a misaligned PPN and a pointer at level 0 (page faults), a leaf, a level-0 table and a root at 2^40 (access faults), the last one for the fetch
   * - ``walk_bus_error``
     - self
     - a load, a store and a fetch whose level-0 table lies in an SLVERR range; each walk ends in the access fault of its own kind (interface specification, bus errors)
   * - ``return_mispredict``
     - self
     - a return sent past its return address every third round, 16 levels deep (below)
   * - ``return_wrap``
     - self
     - a chain of 40 distinct functions, 8 deeper than the return stack (below)
   * - ``call_indirect_alias``
     - self
     - a direct call at offset 0 and a register jump with one target at offset 16 of one fetch block, each reached after the same 40 taken branches, 200 rounds; only register jumps use the indirect table, so no call and no register jump may mispredict in the window
   * - ``vm_page0``
     - Spike
     - code at virtual page 0, fetched before any fetch has faulted and, the first time, without an SFENCE.VMA after the satp write
   * - ``write_error``
     - self
     - SLVERR on a device store, on a line writeback after eviction and on a FENCE.I clean; interrupt 16, ``dbtstatus.BUSERR``, masked pending bit
   * - ``tc_guest_paths``
     - self
     - every way a guest access could enter the translation cache range: SD, SB, SH, SW, FSD, three AMOs, LR, SC after a reservation elsewhere, both edges, a store that would straddle the lower edge (misaligned), a faulting store paired behind a good one, loads, a fetch, a leaf and a walk through a table inside the range, a page remapped into the range with and without a fence before the next store; each fault precise and the range unchanged (review row 12)
   * - ``lsu_tc_edges``
     - self
     - the first and last byte of a translation cache range whose base is 4 KB aligned but not aligned to the size of the mask, so the range starts one page into its 64 KB block, for guest loads, stores, AMOs, LR and SC
   * - ``tc_range``
     - self
     - guest loads, stores, fetches and walks through a non-leaf entry inside the translation cache range raise access faults (review row 12)
   * - ``dbt_csr``
     - self
     - reset values and writable fields of the DBT and firmware CSRs, the lock, and the registers that stay with M-mode after it
   * - ``held_drain``, ``held_drain_backpressure``
     - Spike
     - a load held in E2 behind the consumer of a missed load while the store it picked drains, with the held load in ``LS0`` and in ``LS1`` (review row B1). The second run has slower memory and 30 and 40 percent ready and valid
   * - ``pte_store_walk``
     - Spike
     - a page-table store to an uncached line with a walk of the same line behind it (review row B2)
   * - ``sfence_walk``
     - Spike
     - SFENCE.VMA after a page-table store while a wrong-path walk is in flight (review row 9)
   * - ``walk_asid_restart``
     - Spike
     - walks of one page under two ASIDs around a ``satp`` write without a flush. Switching back to the first address space without a flush must run its own code again, so no walk may tag the other page with the old ASID. At these latencies the two walks do not meet, and the page walker testbench drives that case
   * - ``synonym``
     - Spike
     - stores and loads through four synonyms of one physical page (review row 16)
   * - ``forward_late``
     - Spike
     - loads that forward from stores whose data is still on its way (an FMA result, a multiply result with a narrower load), with 0 to 2 other instructions between store and load
   * - ``writeback_refill``
     - Spike
     - dirty evictions against refills, device stores and device reads, with 25 and 20 percent ready and valid
   * - ``trap_retry``
     - Spike
     - traps taken while loads wait for a drain or a refill
   * - ``mshr_full_pair``
     - Spike
     - a load and a store of the same doubleword paired in one bundle, the load missing while earlier misses hold every MSHR. Runs of 4 to 14 missing loads, each after 0 to 3 compressed no-ops, move the pair across the point where the MSHRs run out and across fetch block boundaries. The run has 300-cycle memory and fails as a hang after 5,000 cycles without a retirement
   * - ``device_runahead``
     - self
     - device counter reads paired with and behind missing loads with runahead on, each read performed once (review row B4)
   * - ``device_irq``, ``device_irq_backpressure``
     - self
     - ten device counter reads in a row, the load alone, first in a pair and second in a pair, at device latencies of 1 to 12 cycles. MEI and SEI rise 0 to 47 cycles after the device store that arms them, and MTI and STI 32 to 79 cycles after the compare write, SEI and STI in S-mode. Each read is performed once, and some interrupts of each kind must be taken past the first load. The second run has 50 percent ready and valid
   * - ``device_pair_fault``
     - self
     - a device counter read paired with an illegal instruction, a misaligned or out-of-range load or store, a bus error on a device read, ECALL or EBREAK, on either side of the pair; the trap taken at the faulting instruction and the read performed once, or not before the older instruction's handler returns
   * - ``device_firmware_consumer_order``, ``_slow_device``, ``_backpressure``, ``_runahead``
     - self
     - firmware bundles in which an ALU, store data, multiply or FP micro-op reads the bundle's own device load, each checked against the device row of "Memory ordering" in the interface specification (below). On the RTL from before the device read could leave E4 the runs hung at the first of these bundles. Run group by group there, the translation case passed and every other group hung at its first firmware case. Of the faulting loads, run one by one, only the misaligned and the out-of-range LS0 load beside an LS1 device load passed
   * - ``device_firmware_pair``
     - self
     - device loads in firmware bundles. Native-class device loads in both LS0 and LS1 of one bundle (two registers either way round, and the counter twice), and guest-class ones, make the bundle illegal with ``fwexctval`` at the LS1 load and read nothing, while the same loads in two bundles and as a guest pair are read once each and in order. A device load beside an LS1 load that waits for the drain of an older half-doubleword store is read once when the line comes back and never when its refill fails. MEI rises 0 to 354 cycles after its arming store and MTI 24 to 378 cycles after its compare write, six cycles apart, across the 200-cycle refill of the LS1 load, with and without SLVERR: the bundle ends as it does alone, the counter is read once or not at all, and the interrupt is taken after the micro-interrupt return, at ``fwresumepc`` when it was pending there. A device load beside an LS1 store to memory, to another device register or to its own register is read once and the store lands
   * - ``firmware_device_younger_fault``
     - self
     - a firmware bundle reads the device counter in ``LS0`` with a 150-cycle device latency, and the next bundle's ``LS1`` load fails its refill while the read is outstanding: the counter is read once, the first bundle retires and the firmware exception (cause 5) is taken at the second
   * - ``device_early_irq``
     - self
     - guest device counter reads, each behind a FENCE, so that the bundle reaches E4 with the pipe ahead of it empty and its read goes out from E4. The load stands alone, first in a pair and second in a pair, at device latencies of 1 to 12 cycles, and MEI rises 0 to 95 cycles after its arming store and MTI 24 to 119 cycles after its compare write. Each read is performed once, so the sent mark must follow the bundle from E4 to W, and some interrupts of each kind must be taken inside the run of loads
   * - ``device_early_runahead``
     - self
     - guest pairs behind a FENCE with runahead on, a miss timer of 2 and 150 and 250-cycle memory: the device read in ``LS0`` beside a missing load, which goes out from E4, the missing load in ``LS0`` beside the device read, and the device read alone ahead of a missing load. Each read is performed once, so runahead must not start on the first pair after its read has gone out, and the pairs with the miss first must still start runahead
   * - ``firmware_device_store_order``
     - self
     - a device store in ``LS0`` and a device load in ``LS1`` of one firmware bundle: the load reads the SEIP line before the store that raises it is written, and the guest reads the raised line afterwards
   * - ``device_firmware_consumer``, ``_slow_device``, ``_slow_memory``, ``_backpressure``
     - self
     - firmware bundles whose own micro-ops read the result of their device load or of the load beside it. The device load in ``LS0`` is read by ``ALU0``, is ``LS1`` store data, or sits beside a missing ``LS1`` load that ``ALU0`` reads, and in ``LS1`` behind a missing ``LS0`` load it is read by ``ALU0``. Further cases make the ``LS1`` device load ``LS0`` store data and the ``ALU0`` result of the device load ``LS1`` store data, read the device load from MD and from an FP conversion, read an FP device load with an FP move, put a refill that ends in DECERR in either pipe beside a device load that ``ALU0`` reads, answer the device read with SLVERR, and place the load and its reader in the routine's first bundle. The same bundle with a main memory line in place of the device is the control. The cases run twice, with cold lines and then with the lines cached. Each case checks the device's read count and read log, the record that the firmware stores in the translation cache range (``r54`` is the loaded value plus one), and ``fwexccause``, ``fwexcpc`` and ``fwexctval`` for the three cases that end in a load access fault. A refill error leaves the device unread. At the bus the missing line's refill must return before the device read, and the SLVERR register is read exactly once a round. Memory takes 30 and 60 cycles against device latencies of 1 to 12 and of 20 to 90, 150 and 300 against 1 to 30, and 45 and 60 with 50 and 60 percent ready and valid against 1 to 90. A run past 400,000 cycles fails. On the RTL before the load/store unit's change (``234aaa8``) all four runs hang at the first case until the bench's 20,000-cycle watchdog ends them, and every case but the control hangs when run alone with the first run's latencies. With the change (``02228c1``) all four pass
   * - ``store_refill_error``
     - self
     - committed stores whose write-allocate refill ends in SLVERR are dropped, ``dbtstatus.BUSERR`` is set and interrupt 16 is taken, with no hang (review row B5)
   * - ``runahead_bundles``
     - self
     - load-load and load-store bundles in runahead and a store that runs only in runahead, with the architectural results checked (review row 18)
   * - ``native_fetch_refill``
     - self
     - lookup refills in guest mode. Every redirect target misses, its hash bucket holds no entry for it, and the refill installs negative entries. The loop runs with the lookup off and on, and both results must agree
   * - ``native_fetch_lookup_error``
     - self
     - every hash bucket read ends in SLVERR. Nothing is installed, ``dbtstatus.LOOKUPERR`` is set without an interrupt, fetch goes on in guest mode, and a write of 0 clears the bit
   * - ``native_commit_smoke``
     - self
     - firmware entry through ``dbtswuint``, a hand-assembled translated region with commit points and an exit, and a rollback on an illegal bundle. The native code sits in its own 4 KB page, which is the translation cache range, and the expected values come from the program and the firmware CSR rules
   * - ``return_cold_call``
     - self
     - 32 call sites fetched once, so that only the decoder finds their calls (below)
   * - ``late_read_distance``
     - Spike
     - every producer kind against every read stage, 0 to 15 fillers between them (review row 19, section "Late register read")
   * - ``late_read_rewrite``
     - Spike
     - two writes of one register in consecutive bundles, then a reader at 0 to 10 fillers, and ``x5`` and ``f5`` written in one bundle
   * - ``late_read_hold``, ``late_read_hold_slow``
     - Spike
     - the distance sweep with missing loads placed at random among the fillers, at 40/90 and 120/200-cycle memory with 50 and 25 percent ready (review row 20)

``random_program.py`` writes the random programs: ALU and M operations on all
registers but the stack, globals and data base, loads and stores of every width
into a 2 KB data area, short forward branches, compressed forms and FP moves
and arithmetic. Every register is loaded with a random value first.

``device_firmware_consumer_order`` enters one firmware routine per case
through ``dbtswuint`` and then checks the routine's record, the device's read
count, counter and access log, and the memory the routine stored to. The
cases follow the rules of the device row in turn.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Rule
     - Cases
     - Checked
   * - older stores drain first
     - The two bundles before the consumer bundle store to two lines that
       miss, then to one of them again and to a device register. The
       consumer bundle stores to another device register itself. ALU, store
       data, multiply and FP consumers, each with the device load reading the
       open refills, the access log and the counter, and once without the
       older stores
     - no refill open and the older device store newest in the log at the
       read. Afterwards the log holds the older store, the read and the
       bundle's own store in that order, and every stored word is in place
   * - no read while another access can fault
     - a misaligned load, a load above the 40-bit address space or one in an
       SLVERR line beside the device load: in LS1 with the ALU reading LS0 or
       both loads, and in LS0 with the device load in LS1
     - the firmware exception with that load's cause and address, ``fwexcpc``
       at the bundle, no register written and no device read
   * - the other load is served first
     - the same routines with the other load missing or hitting, the device
       load reading the counter or the open refills
     - both loads and the consumers' results, one read, no refill open at it
   * - one read under interrupts
     - the pairs with a missing LS1 or LS0 load, and the device load alone.
       MEI and MTI rise at 48 offsets over one and a half times the routine's
       run without an interrupt
     - the bundle ends as it does alone, the counter is read once, and one
       interrupt is taken after the return (at ``fwresumepc`` when it was
       pending there), none in firmware context. Each refill sweep must put
       four arrivals in the wait and some before and after it
   * - runahead
     - runahead on with the miss timer at 2, 12, 40 and 120 cycles: the
       pairs with a missing LS1 or LS0 load, and a younger bundle whose own
       load misses while the consumer's read is out
     - the values and one read. A guest miss must start an episode first,
       and the program prints the episodes of the firmware rounds. In all
       four runs none starts in firmware context, so these rounds show that
       the setting leaves the read alone rather than an episode beside it
   * - a translation rolls back
     - guest functions whose translation holds a device load and an ALU
       consumer in one region bundle, with a guest-class and a native-class
       load, six calls each
     - a rollback with cause 36 at each function in the commit log, and one
       read and the right result per call

The four runs differ in timing. The base run has 200 and 300-cycle memory
and a device that answers in 1 to 12 cycles, ``_slow_device`` 60 and 150
against 40 to 150, ``_backpressure`` 100 and 200 with 40 and 50 percent
ready and valid against 1 to 30, and ``_runahead`` the 150-cycle memory of the
runahead figures against 60 to 120.

Interrupt checking scheme
^^^^^^^^^^^^^^^^^^^^^^^^^

An interrupt can arrive at any instruction, so the interrupt test checks
outcomes rather than arrival points. The handlers count arrivals per cause and
clear the source. At known points (a device write, a compare value, a delayed
line) the program waits with a bounded loop until the count moves, and fails if
it does not. For random arrivals it runs the same computation with interrupts
off and on and requires equal results and at least one arrival.

Native tests
------------

A native test is a gcc-built guest program together with its translation. The
translator ``dv/scripts/translate.py`` reads the ELF and turns straight-line
blocks into native routines, then writes the translation cache image that the
memory model loads on top of the program (``+native_image``). The program
enables translation with ``native_setup()`` from ``native.h``, so the core
reaches every routine through a real lookup and a bucket refill. Spike runs the
same ELF. ``native_setup()`` skips its DBT CSR writes when ``marchid`` is not
zero, which is the case on Spike, and the comparison leaves its records out.

Translation
^^^^^^^^^^^

Blocks start at every symbol named ``xlate_*`` and, with ``--function``, at a
function's entry and at every direct branch target inside it. Each guest
instruction becomes one micro-op, and instructions without a dependence on each
other share a bundle. A block ends with an exit, which carries the commit
attribute, the guest instruction count and the register holding the next guest
PC:

* at a branch or jump, with the exit targets in x62 and x63;
* before any instruction without a native encoding (system instructions,
  atomics, fences, CSR accesses and compressed instructions);
* at the end of the guest page, as the native code contract requires.

A conditional branch back to the block's entry becomes a native loop with one
commit point per iteration. Programs are built with ``-march=rv64g``, so the
translator sees no compressed code, and linked with ``native_link.ld``, which
starts the data on a page of its own. A store of the program to a page with
translated code would otherwise raise the code-modification micro-interrupt.

.. list-table::
   :header-rows: 1

   * - Option
     - Effect
   * - ``--mode single``
     - one guest instruction a bundle
   * - ``--commit-every N``
     - a commit point after every N guest instructions, its guest PC written
       into x60 or x61 by an earlier bundle
   * - ``--same-bundle``
     - use the contract's same-bundle results, and let a load share a bundle
       with an older store
   * - ``--hoist-loads``
     - move a load above the store before it, as a protected load and a
       checking store
   * - ``--illegal SYMBOL=N``
     - set a reserved header bit in bundle N of that routine (-1 is the last)
   * - ``--priv``, ``--va``, ``--ppn``
     - privilege, guest virtual address and guest page of an entry
   * - ``--prologue-words SYMBOL=N``
     - N empty bundles at the entry, which move the rest of the routine
   * - ``--native FILE``
     - hand-written routines, for firmware and for cases no translation
       produces

The translation cache is ``0x8030_0000`` to ``0x803F_FFFF``, with the hash table
of 1,024 buckets at its base, the bitmap at ``0x8031_0000`` and the routines from
``0x8034_0000``. A map file lists every routine and bundle.
``top.native_image_selftest`` decodes every bundle of every native test with the
reference decoder and checks each lookup entry, bucket address and bitmap bit
with the functions of ``lod_native_pkg``. It also checks the contract's hash
example.

Checks
^^^^^^

The commit monitor writes two lines at each native commit: the bundle address
and guest count, then the guest PC and the registers x1 to x31 and f0 to f31 as
the W writes leave them. ``dv/scripts/native_compare.py`` compares guest-mode
records one by one, as for the guest tests. At a native commit it advances by
the guest count and compares the state line with Spike's state after the same
number of instructions, and the guest PC with Spike's next PC. So at every
commit point the guest state must equal Spike's. A run also fails without a
native commit, or when a rollback named by ``--expect-rollback SYMBOL:CAUSE``
did not happen.

At every rollback the monitor compares the shadow copy (``lod_commit``'s
``commit_issue_shadow_x`` and ``commit_issue_shadow_f``) with the registers at
the last commit point.

The restore itself is checked in the commit unit's bound checker. In the cycle
after every restore, ``a_restore_x`` and ``a_restore_f`` compare each working
register x1 to x31 and f0 to f31, as ``lod_issue`` returns them on
``issue_commit_regs_x`` and ``issue_commit_regs_f``, with the copy that
``lod_commit`` drove in the restore cycle, and ``a_restore_x0`` checks that x0
is still zero. The copy is sampled at the commit unit's own output, so a fault
on the wires to the issue unit or in its restore path fails the assertion. We
tried this on a copy of the design in which the issue unit received x10 and f8
with one bit flipped: ``native_interrupt`` then failed both assertions at every
rollback, where before only the program's own check had noticed.

The reference model runs inside the monitor. At the first native bundle after
guest mode it takes the registers from the monitor, and it executes every
native bundle that writes at W. It then compares the bundle's register writes,
its fault cause, its commit attribute and guest PC, and the next native
address. Loads of bytes that the model has not seen written in the current
native episode take the core's value, which the model then remembers. A
device load in firmware context always takes the core's value, because a
device register can change between two reads. Device loads in both pipes of a
firmware bundle are an illegal bundle there. FP and firmware operations
outside the model's subset take the core's result. A
fault that the model cannot predict (page faults, access faults, code
modification) is followed. Bundles that pass W in runahead are not executed,
because their results never retire, and at runahead entry the model returns to
the last commit point, where the core resumes after the episode. The model does not see the core's stores directly.
A gated store is checked through later loads of the same episode and through
Spike's state at the commit points.

Tests
^^^^^

.. list-table::
   :header-rows: 1

   * - Test
     - Check
     - What it covers
   * - ``native_basic``
     - Spike
     - gcc loops, calls, loads, stores, multiply, divide and FP, translated by function
   * - ``native_device``
     - Spike
     - a device load and store in the middle of a region and a device load on its commit bundle
   * - ``native_misaligned``
     - Spike
     - a misaligned load in mid-region and a misaligned store on the commit bundle, then the precise trap
   * - ``native_illegal``
     - Spike
     - an illegal bundle in mid-region and as the commit bundle
   * - ``native_no_forward``
     - Spike
     - loads over gated stores: full overlaps forward, partial ones roll back, in mid-region and on the commit bundle
   * - ``native_sb_full``
     - Spike
     - 40 stores in one region, and 33 with the last on the commit bundle
   * - ``native_alias``
     - Spike
     - hoisted loads with pointers that alternate between equal and distinct
   * - ``native_page_fault``
     - Spike
     - a page fault inside a translated region in S-mode, the handler maps the page, the region is re-entered
   * - ``native_store_load``
     - Spike
     - row 4 in native mode. Each routine is first called 32 times on its own so that its lookup entry is installed before the six checked rounds, because a miss that finds the refill queue full starts nothing and the routine runs in guest mode until a later visit. The checked rounds, between the symbols ``checked_begin`` and ``checked_end``, must hold at least 24 native commits and 24 rollbacks. Each of the four full-overlap routines ends in one commit point and each of the four partial ones rolls back once a round, so a round that ran any routine in guest mode falls short, although Spike would still agree
   * - ``native_same_bundle``
     - Spike
     - case B6
   * - ``native_remap``
     - Spike
     - case B3
   * - ``native_interrupt``
     - self
     - row 11
   * - ``native_commit_regions``
     - self
     - row 2
   * - ``native_bus_error``
     - self
     - row 6 in native mode
   * - ``native_firmware``
     - self
     - row 8
   * - ``device_firmware_refill``, ``_slow_device``, ``_backpressure``
     - self
     - a device counter load in ``LS0`` of a firmware bundle beside an ``LS1`` load whose refill ends in SLVERR, refills without error or hits, the two loads swapped, a misaligned ``LS1`` load, and device loads in both pipes. In two more cases a store to an uncached line and a wait of 0 to 15 loop turns come before the loads, so the refill returns from a few cycles before to well after the end of the drain that holds the device read back. The program counts the counter's reads of each case and checks ``fwexccause``, ``fwexcpc``, ``fwexctval`` and the loaded values. An error or an illegal bundle must leave the counter unread, and a good refill must read it once. The runs take 30 and 60-cycle refills against device latencies of 1 to 12 and 20 to 90 cycles, and 45 and 60-cycle refills with 50 and 60 percent ready and valid against 1 to 90 cycles
   * - ``native_random_1`` to ``_4``
     - Spike
     - 24 random blocks called in a data-dependent order, a fifth of them with an illegal bundle
   * - ``native_random_irq_1``, ``_2``
     - self
     - the same with random software interrupts, against a run in guest mode
   * - ``native_random_alias_1``, ``_2``
     - Spike
     - random blocks with their accesses inside 32 bytes, translated with each store and load pair hoisted into a protected load and a checking store, so that stores, loads and empty slots meet the checking store in LS1
   * - ``device_firmware_random_1`` to ``_3``
     - self
     - 48 random firmware streams of two to six bundles each, seeds 1 to 3. LS0 and LS1 each hold a device load (the counter or one of four scratch registers), a load that hits, misses or meets SLVERR or DECERR, a misaligned load, a cacheable or device store, or nothing, beside random ALU operations. Memory is 20/80, 60/200 and 150/400 cycles with 100, 50/60 and 30/40 percent ready and valid. Every case's registers, stores and firmware exceptions must match the generator's model, and the device reads at the bus must match its list in order (below). On the RTL in which a bundle held in E4 or E5 for its own device load while the read waited for W, all three stopped at their first bundle that read its own device load
   * - ``device_firmware_random_later_1`` to ``_3``
     - self
     - the same, except that in a bundle with a device load no micro-op reads a load result of that bundle
   * - ``device_firmware_random_consumer_4`` to ``_6``
     - self
     - the streams of ``--consumers``, seeds 4 to 6. Four bundles in five hold a device load in ``LS0`` or ``LS1`` beside a load that misses, hits, meets a bus error or is misaligned, or beside a store, and in most of them ALU, MD and FP operands and the store data of either pipe read that device load or the load beside it. About 30 percent of the loads go to FP registers, and some device reads answer with SLVERR or DECERR. Memory is 30/60, 80/250 and 10/400 cycles, the device takes 1 to 8, 1 to 120 and 40 to 200 cycles, and ready and valid are 100, 40/50 and 70/25 percent. On that RTL each run stopped at its first such bundle, where the cycle watchdog ended it
   * - ``native_loop_a0`` to ``_a7``
     - figure
     - micro-ops per cycle on a loop of seven-slot bundles
   * - ``native_lookup``
     - figure
     - bubbles on a lookup hit
   * - ``exit_to_native``
     - figure
     - bubbles on a predicted EXIT into another translation, at most 2 (the lookup-hit target)
   * - ``exit_to_guest``
     - figure
     - bubbles on a predicted ``EXIT x1`` back to guest code, at most 0.1, the target that ``top.branch_nfp`` sets for a taken guest transfer on a next-fetch hit, as a guest return from the same call site would be
   * - ``exit_to_native_btb``
     - figure
     - bubbles on a predicted ``EXIT x1`` into a translated return site when the next-fetch entry of the exit's block holds the other call site's return address, so only the BTB and return stack predict the exit, at most 2 (the lookup-hit target)
   * - ``exit_call_site``
     - Spike
     - a translated region that reaches a guest call exits to the call instruction, which pushes in guest mode, and the callee's translation returns with ``EXIT x1`` (below)
   * - ``exit_stale_jal``
     - Spike
     - row D6: a translation cache slot reused for a routine with a direct JAL where the old routine's EXIT was predicted, the JAL's native target equal in value to the old exit's guest target (below)
   * - ``exit_handover``
     - Spike
     - row D2: the decoder hand-over at predicted exits to guest code, with return sites that start with a cold jump and an exit predicted to the wrong return site (below)
   * - ``exit_handover_irq``
     - self
     - the same under random software interrupts, against a run in guest mode
   * - ``native_fetch_invalidate``
     - self
     - lookup hits, then a bucket entry changed by the firmware and a TLC invalidate of that address, then of everything. The probe returns 1 in guest mode and 2 or 3 from its first and second translation, so the value shows which code ran. The probe is called until the expected translation answers, because a lookup misses while its refill is in flight
   * - ``lookup_queue_visits``
     - self
     - a round of four untranslated calls and then a translated probe, in which every call target and return site misses. The probe must run in guest mode at exactly its first two visits, the number of the microarchitecture description (section "Lookup refill"), and natively from the third (below)
   * - ``lookup_queue_reset``
     - self
     - ``lookup_queue_visits`` with a reset of the core and the memory as soon as eight bucket reads are outstanding. The program then runs again from the start and must see the same visits
   * - ``lookup_queue_invalidate``
     - self
     - eight translated probes called back to back fill the refill queue, and a software micro-interrupt right behind them enters the firmware, which points every probe entry at a second translation, cleans the bucket lines and invalidates the TLC. Bucket reads take their data at the AR handshake and return after 3,000 cycles, so a kept read would install the first translation. Every probe must answer 1 or 3, never 2, and at least two flushes must meet a full queue with reads in flight (below)
   * - ``lookup_queue_sfence``
     - self
     - the same fill of the queue, then the program itself turns the range off, points the probe entries at the second translation, writes the lines back with FENCE.I, turns the range on and executes SFENCE.VMA. Nothing invalidates the TLC afterwards, so a kept read would install the first translation for good. Bucket reads return after 10,000 cycles, beyond the FENCE.I (below)
   * - ``exit_to_native_btb_empty``
     - figure
     - row D1 measured: the loop of ``exit_to_native_btb`` with a CSR write before each call, so the fetch queue is empty ahead of each exit; at most 2 (the lookup-hit target, below)
   * - ``exit_probe_stale``
     - self
     - row D1: exit returns into a translated return site, predicted by the BTB and the return stack, while the firmware switches the site's bucket entry to a second translation with a TLC invalidate of the line and then back with an invalidate of everything; the translation switched away from must never run again (below)
   * - ``exit_probe_remap``
     - Spike
     - row D1: the same kind of exit return, in S-mode, into a return site at the start of a page that is switched to a second frame with SFENCE.VMA and back (below)
   * - ``late_read_distance_native``, ``late_read_rewrite_native``, ``late_read_hold_native``
     - Spike
     - the guest sweeps translated one guest instruction a bundle with a commit point every 16 instructions; no translated routine may retire in guest mode in the checked rounds (rows 19 and 20)
   * - ``late_read_held_native``
     - Spike
     - hand-laid bundles whose read stages hold while a producer drains: the worked examples of the microarchitecture description and a missing load that holds E4 or W (row 20)
   * - ``late_read_commit_native``
     - Spike
     - writes in the bundle before a commit bundle, in the commit bundle and two bundles before it, then an alias fault, an illegal bundle, a device access or an access fault 0 to 2 bundles into the next region (row 21)
   * - ``late_read_commit_runahead``
     - Spike
     - the same writes, then a missing load that starts a native runahead episode, the miss timer swept from 1 to 16 cycles (row 21)
   * - ``late_read_commit_interrupt``
     - self
     - the same writes, then a software interrupt raised 0 to 63 cycles after each call is armed, against a run in guest mode (row 21)

Interrupts, the DBT CSRs, bus errors and firmware are outside Spike, so those
tests judge themselves, and the model still checks every native bundle.
``native_random.py`` writes the random programs. Each block reads only
registers it has written, so a run with interrupts can be compared with a
run without.

``device_firmware_random.py`` writes the firmware streams. The guest enters
each case through ``dbtswuint`` with the address of the case's record, which
the routine reads back from ``fwuintaddr``. The routine sets up its base
registers, runs its stream and stores its 17 result registers to the record.
The firmware exception handler appends ``fwexccause``, ``fwexctval`` and
``fwexcpc`` to the record and goes on at the bundle after the one that
trapped, whose address it takes from the ``LEN`` field of that bundle's
header. The generator predicts each bundle from the memory ordering rules.
A bundle in which another access faults reads no device, a device load in
LS1 beside one in LS0 makes the bundle illegal with the LS1 address and
neither is read, and an LS1 load over the LS0 store is illegal too. For
example, a device load in LS0 beside a load in LS1 whose refill returns
SLVERR takes cause 5 with the LS1 address, and the counter must not have
moved. The generator also writes the device reads in bus order, and
``native_compare.py --device-reads`` checks the bench's read trace
(``+read_trace``) against that list, ID 13 included. A last case reads every
device register once, so that the last device stores are seen too.

With ``--consumers`` most bundles also hold an MD operation and FP
operations, and ALU, MD and FP operands and the store data of either pipe
read the loads of their own bundle. That includes a store in ``LS0`` whose
data is the ``LS1`` load, because the loads of a bundle are performed before
its stores. FP loads and stores (FLW, FLD, FSW, FSD) and the FP operations
FMV.X.W, FMV.X.D, FCVT.D.L, FCVT.D.LU and double add, subtract, multiply and
divide come in too, predicted in round to nearest even (``frm`` is 0), and the
case stores f40 to f47 in the last 64 bytes of its record. Some device loads
go to ``0x4000_0700`` to ``0x4000_07FF``, which the bench answers with SLVERR
or DECERR as ``dv/tests.mk`` sets per seed, or just below the bench's device
window, where the bench answers DECERR as for any unmapped address. Such a
read is sent as any other device read and raises a load access fault (cause
5) at the load's address. It is not sent when another access of the bundle
faults first or the bundle is illegal. For example, a device load in ``LS0``
whose read answers DECERR beside an ``LS1`` load that misses takes cause 5 at
the device address after the refill, and the trace holds the read, while
beside an ``LS1`` load whose refill returns SLVERR it takes cause 5 at the
``LS1`` address and the device is not read. The bench's ``device reads`` line
counts the reads of its own window only, and the list holds them all.

The micro-ops figure counts the valid slots of the native bundles at W from
the second visit of the loop head (``+native_window``, written by the
translator) to the last, over the cycles between. The lookup figure takes the
cycles from a guest bundle at W to the native bundle after it, minus one,
averaged over the entries after the first four, which fetch the routine into
the I-cache.

Both exit figures come from ``exit_figure.c``. A guest loop calls
``exit_first``, whose translation exits through ``t2`` to ``exit_second``,
which has a translation of its own that ends with ``EXIT x1`` back to the loop.
One loop runs 96 rounds. The bench opens its window at the 65th visit of the
loop head (``+window_skip=64``), so the first 64 rounds warm the lookup cache,
the I-cache and the predictor, and the last 32 are measured. The warm-up was
sized for a refill engine that served one miss at a time, which installed the
entry of ``exit_second`` only after some 25 rounds, and no new call or branch
target may lie between warm-up and measurement. For every EXIT that passes W in that window, the monitor counts
the cycles from its bundle at W to the next bundle at W, less one, and adds
them up apart for a native next bundle (``exit_to_native``) and a guest one
(``exit_to_guest``).
Runahead cycles are left out. The figure is the sum divided by the number of
exits, as in the microarchitecture description, section "Exit prediction".
Both figures fail when the window holds a different number of exits of the
two kinds, which shows that a round ran ``exit_second`` in guest mode.

``exit_to_native_btb`` comes from ``exit_btb.c`` and is measured in the same
way. The loop calls ``btb_callee`` from two call sites, and each return site
has a translation that exits through ``t2`` to the guest code after it. The
callee's translation ends with ``EXIT x1``, so its block alternates between
two targets and the next-fetch entry always holds the wrong one. That is the
case of row D1 in the design review. Without the return probe of the
microarchitecture description (section "Exit prediction") it costs three
bubbles, and with it one. In both loops fetch sets the pace, because every
exit into a translation follows the lookup hit that entered the routine
before it, and the queue is empty when the routine's block arrives.
``exit_to_native`` measures 1.00, part of each exit's two bubbles being
covered by the bundles of the routine's own block. ``exit_to_native_btb``
measured 1.50 before the return probe and measures 0.00 with it. Neither
figure tells the rows of the table apart. Before the guest decoder started
behind the exit, both measured 0, because the two bubbles of each exit to
guest code let the queue fill, and each round took one cycle more.

``exit_to_native_btb_empty`` (``exit_to_native_btb_empty.c``, the same
routines) does. Each call is preceded by ``csrw fflags, zero``, a CSR write
that retires with a flush and a refetch of the call, so fetch starts again
from an empty queue behind a drained pipeline. The call's lookup hit then
brings the callee's EXIT to decode with nothing queued behind it, and the
bubbles of the exit show at W. The check is the lookup-hit target, at most 2
bubbles over the 64 exits into a return site in the measured rounds. On the
release RTL and with the late register read every one of them cost 3 bubbles,
which missed the target. With the return probe each costs 1.

``exit_probe_stale`` keeps the two call sites and the callee of
``exit_btb.c``, so the exit returns are predicted by the BTB and the return
stack and go through the return probe. The return site ``stale_return_a``
adds 1 in guest mode, 2 in its first translation and 3 in its second, and the
other site adds 16 in both modes, so the sum of a round tells which code ran.
The firmware routine of ``native_fetch_invalidate`` rewrites the site's
bucket entry, cleans the line and invalidates the TLC, by line for the switch
to the second translation and whole for the switch back. After each switch
the rounds may sum to the guest value until the refill installs the new
entry, then must give the new translation's sum for 64 rounds in a row, and
the old translation's sum fails the test at once.

``exit_probe_remap`` runs in S-mode with Sv39. The callee is identity-mapped,
and its translation ends with ``EXIT x1``. One call returns to a translated
site in identity-mapped code, which jumps to the last word of page A at
``0xc0000ffc``, and the call there returns to ``0xc0001000``, the first word
of page B. The translation of that site was made from the first frame of page
B, which adds 1, and the second frame adds 7. Page B holds the first frame
for 48 rounds, then the second, then the first again, each switch followed by
SFENCE.VMA. Spike runs the same program, so a round that entered the first
frame's translation while the second frame is mapped fails the comparison,
and the program checks the three sums as well.

A trial copy of fetch that kept the native addresses of its last two probe
hits and used them again for the same return address, without the TLC read,
failed both tests: ``exit_probe_stale`` ran the old translation after the
first switch (exit code 7), and ``exit_probe_remap`` ran the first frame's
translation while the second frame was mapped. With only the last hit kept,
``exit_probe_remap`` passed, because its two return sites alternate.

``exit_call_site`` checks the native code contract for a region that reaches
a guest call (row D4). The region at ``call_region`` ends with an EXIT through
a scratch register to ``call_site``, the guest ``JAL`` then pushes, the
callee's translation returns with ``EXIT x1``, and ``call_outer`` returns
through the entry its own caller pushed. Two rounds and a pause install the
lookup entries, 40 more rounds warm up (the callee's entry takes after some
25), and 48 rounds are measured. In the window the branch monitor must show
no mispredicted return and 48 ``EXIT x1`` resolved without a mispredict, and
every exit must go to guest code, 96 of them, which shows that every round ran
both translations. Every commit point is checked against Spike. With a
region that exits straight to the callee, as the old plan did, all 48 exits
mispredict.

``exit_stale_jal`` runs in S-mode with paging. Its guest function
``stale_entry`` jumps through ``s2``, and the old translation in the slot at
``0x8038_0000`` exits through ``x18`` from its second bundle. In the first
40 rounds ``s2`` holds ``0x8038_0020``, a guest page mapped to ``stale_page``
outside the translation cache, so the predictor learns an exit to that
address. The firmware, raised through ``dbtswuint``, then copies the new
routine over the slot, cleans the D-cache, invalidates the I-cache and the
lookup entry. The new routine has a direct JAL in the place of the old exit,
to its bundle at ``0x8038_0020``, which exits to ``stale_near``. The request
sits in a function that the comparison leaves out, because Spike has no DBT
CSRs. In the 40 rounds after the reuse the run must commit the new routine's
exit bundle, resolve every native JAL without a mispredict, and read the line
of ``stale_page`` again after the I-cache invalidate. Nothing in the program
fetches that line after the reuse, so the read shows that fetch followed the
stale exit entry down to the guest address. Every commit point is checked
against Spike, and the native decoder's checker asserts that the redirected
bundle carries no ``pred.exit``. The bench's native model takes the words
that firmware stores write into the translation cache, so it decodes the new
routine. The guest decoder has already started at the stale exit's guest
target when the native decoder redirects the JAL, so the decode monitor must
count at least one guest flush by the native decoder.

``exit_handover`` checks the decoder hand-over at predicted exits to guest
code (row D2). Two guest functions have translations that end with ``EXIT
x1``: ``handover_leaf`` returns normally, and ``handover_skip`` adds 4 to
``ra`` first, so the return stack predicts its exit to the instruction after
the call and the exit mispredicts every time. Two rounds, a pause and 40 more
rounds install both lookup entries. Then a block of 24 call sites runs three
times. Each site calls ``handover_leaf``, whose return site starts with a
``j`` over an ``addi`` that must not run, and then ``handover_skip``, whose
predicted return site holds an ``addi`` that must not run either. In the first
pass every jump is cold, so the guest decoder redirects on the first guest
bundle behind the exit. Every commit point is checked against Spike, and the
decode monitor must show guest bundles issued right behind an exit and guest
redirects on the first guest bundle. ``exit_handover_irq`` runs the warm-up
loop and 40 passes of the sites first in guest mode and then through the
translations with random software interrupts (``+irq_period=150``), and
compares the two results. The decode monitor must count flushes from issue
while both decoders hold work, which come from the interrupts and from the
mispredicted exits of ``handover_skip``. The checkers assert in every test
that the guest decoder never holds a bundle for IS, or redirects, in the same
cycle as the native decoder, and that a flush by the native decoder never
meets a guest bundle already delivered.

Late register read
^^^^^^^^^^^^^^^^^^

The register files are read in the stage before each operand's read stage (IS
for addresses, E3 for ALU, multiply and FP operands, E4 for store data) and
written one cycle after W from the write register. These tests place a
consumer at every distance from its producer, so that some case has the
consumer's read port meet the producer in the write register. With the
producer in IS in cycle 0, it is in W in cycle 8 and in the write register in
cycle 9, so that case is a distance of 6 bundles for an ALU, multiply or FP
operand, 9 for an address and 5 for store data (microarchitecture
description, section "Issue and bypass", the write-through example). A
design without write-through reads the old value there and shows it at the
consumer's own W write.

``late_read.py`` writes every program. A case sets up an address that moves on
by 8 every case, so a stale value always differs, then the producer, then a
chain of ``addi a7, a7, 1`` fillers that go one to a bundle, then the consumer,
which folds what it read into ``a0``. Stores are read back, so a wrong store
address or store data also reaches a register.

.. list-table::
   :header-rows: 1

   * - Producers
     - Consumers
   * - integer: ALU, load, multiply, divide, ``fmv.x.d``, ``fcvt.lu.d``
     - load address, store address, ALU, multiply, ``fmv.d.x`` (integer source of an FP operation), store data
   * - FP: ``fmadd.d``, ``fld``, ``fmv.d.x``, ``fcvt.d.lu``, ``fdiv.d``
     - ``fadd.d``, third source of ``fmadd.d``, ``fmv.x.d``, ``fsd`` data

Each producer and consumer pair is one routine with 16 cases, 0 to 15
fillers. In native mode every guest instruction is a bundle of its own, so
the bundle distance is the filler count plus one, and the critical distances
are the cases with 5, 8 and 4 fillers. In guest mode the set-up, the producer
and the consumer can pair with their neighbours, which moves the distance by
a bundle either way. A divide or FP divide waits in W, and the bundles behind
it wait where they are, so the same filler counts meet the write register
when the divide leaves. The fillers depend on each other only through the
ALU, so they issue one a cycle.

The distance and rewrite sweeps have a distance check each
(``top.late_read_distance_cover``, ``top.late_read_rewrite_cover`` and their
``_native`` forms) that shows the critical case was reached rather than
assuming it. With ``+w_trace`` the
commit monitor writes the cycle in which every retired guest instruction, or
every native bundle, left W. ``late_read_cover.py`` takes the cases that the
generator lists and the labels it puts in front of each producer and
consumer, and measures how many cycles after its producer each consumer left
W. A consumer whose read port met the producer in the write register, and
that did not stall after its port stage, leaves W 6 cycles after the producer
for an E3 port, 9 for an IS port and 5 for an E4 port. The check fails when
any pair of producer kind and port stage has no case at that gap. On the
release RTL and on the issue unit with the late register read every pair has
one in both modes. The hold sweeps have no such
check, because their missing loads move the gaps on purpose, and on the
release RTL several of their pairs have no case at the critical gap.

``late_read_rewrite`` writes one register twice in consecutive bundles from
two addresses, for every ordered pair of producers of one file, and reads it
after 0 to 10 fillers in three read stages, so that the second write is in W
while the first is in the write register and the other way round. Two
writes of one register in one bundle are illegal in native code and never
paired in guest code, so the closest legal case is ``x5`` and ``f5`` written
by one bundle, each read after it, which checks that the write register
compares the file along with the number.

``late_read_hold`` drops a load from a line that was never read at a random
place among the fillers of 70 percent of the cases, or in front of the
producer in 30 percent. The load waits in W, and the stages behind it hold
with the consumer in every position, while the memory model's latency and
backpressure vary the length of each hold. ``late_read_held_native`` lays its
bundles by hand (the generator writes the ``.nat`` file beside the guest
code):

* the row 20 example: B0 with ``add a5`` and ``mul a6``, 0 to 2 fillers, B2
  reading ``a6``, which holds in E4 for two, one or no cycles, 0 to 2 fillers,
  and a bundle reading ``a5`` as an ALU operand, an address or store data;
* a missing load in LS0 whose ALU consumer and an LS1 store share its bundle,
  so the bundle holds in E4, while their other operand comes from a bundle 0
  to 3 bundles older that drains into the file meanwhile;
* a missing load alone in its bundle, which waits in W, with readers of an
  older bundle's result 0 to 2 bundles behind it in each read stage;
* the held read stage example: ``fadd.d`` waiting in E4 for ``fmadd.d`` beside
  an ALU operation whose operand was written 1 to 4 bundles before the FMA.

``late_read_commit_*`` cover row 21. Each routine writes ``x5`` and ``x16``
around a commit point in one of three ways (``x5`` in the bundle before the
commit bundle, in the commit bundle itself, or two bundles before it), with
the guest PC register ``x60`` written one or two bundles before the commit
bundle, so the W read of the guest PC meets the write register too. The next
region rolls back 0 to 2 bundles in, and the replay in guest mode reads both
registers from the restored checkpoint. Spike checks the replay, and the
monitor compares the shadow copy with the last commit's state at every
rollback. The alias routines overlap their protected load and checking store
on odd rounds only, so they also commit on the even ones. In
``late_read_commit_runahead`` the region's first load misses, the episode
ends in a rollback to the commit point in native mode, and the region runs
again natively. The miss timer moves from 1 to 16 cycles between calls, which
moves the entry against the commit point's copy cycle. In
``late_read_commit_interrupt`` the device raises the software interrupt 0 to
63 cycles after each call is armed, and the result must equal a run of the
same calls in guest mode.

The hand-written routine reader takes FP operations for these cases: the
arithmetic and fused forms, ``fcvt.d.l`` and ``fcvt.d.lu``, and ``fmv.x.d``,
always with the rounding mode from ``frm``. Their encodings equal the
translator's encodings of the same guest instructions.

The native runs call every routine before the checked rounds, through one
register jump, so the lookup cache holds the routines and a single return
site. The first call runs in guest mode and installs the lookup entry, and the
second runs the translation. ``late_read_rewrite_native`` stops there. A third
and a fourth call right after the second took the same number of cycles as
each other in all but one of its 162 routines, and its coverage run covered
the same lines and branches without them. ``late_read_distance_native``,
``late_read_hold_native`` and ``late_read_held_native`` make four calls. In
the hold sweep each call meets other memory timing, and with fewer calls the
distance sweep left lines and branches of the predictor update uncovered.
``--checked-native`` of the comparison then fails the test if any instruction
of the routines retires in guest mode between ``checked_begin`` and
``checked_end``. A commit point whose next guest instruction traps is accepted
with the guest PC of that instruction, as neither log retires it and the
reference continues at the trap vector.

None of these tests has been run on a design without write-through, without
moving selects or with the checkpoint taken in the commit bundle's W cycle,
because no such copy of the RTL exists to run, so that they fail there is
shown by the timing above and not by a run.

Feature tests
^^^^^^^^^^^^^

The tests of alias checks, code modification, translation cache protection,
profiling and runahead corner cases are self-checking or run against Spike
with the native comparison. Native routines are hand-written in ``.nat`` files
beside the programs and entered through real lookups, so each routine's first
call runs in guest mode and installs the lookup entry. The lookup cache
refills one bucket at a time and a miss while a refill is busy starts none, so
the programs call each routine once on its own with a pause before the
checked calls. Micro-interrupts enter
``firmware_log.nat``, which appends a record per entry (cause, address, resume
PC, ``dbthot``, the word at the address as the firmware found it, resume mode)
at ``0x8050_0000``. On a code modification it clears the page's bitmap bit, and
on every entry it can empty one named hash bucket, cleans it, and flushes the
L1 TLBs and the lookup cache.

Runahead entry is also checked in every test by the bound checkers. The
runahead checker asserts that each entry finds the oldest pending load waiting
for a refill in the held bundle, at E3 or later, in the mode of the last
bundle that left W, and with no interrupt pending. The issue checker asserts
that no bundle older than the held one is in the pipe and the write register
is empty at entry, and that in the next cycle the held bundle, in its stage or
the next, waits for no load and has an invalid ready result for each load it
was waiting for. The load/store unit's checker asserts that the oldest pending
load at entry is a refill and that no valid stage is older than its own.
While runahead is active it asserts that no pending load waits for a refill
or a drain, and in the cycle after the exit that no pending load is left.

.. list-table::
   :header-rows: 1

   * - Test
     - Check
     - What it covers
   * - ``runahead_interrupt``
     - self
     - an interrupt raised by the device 0 to 10 cycles after runahead entry, in mid-episode and on every cycle from four before the calibrated end of the episode to two after it, in M-mode and delegated in S-mode; ``mepc`` or ``sepc`` at the held load, the load's value right, the episode ended within 8 cycles of an early raise, and the monitor must count at least one interrupt that ended runahead (the event of ``c_runahead_interrupt``)
   * - ``runahead_mispredict``, ``_100``
     - self
     - a branch trained taken runs not taken in runahead, eight bundles behind the held load so that it resolves only after entry. The miss timer is swept one cycle at a time over 69 values, so the exit falls on every cycle from before the branch's E4 to well after its refetch, at 150 and 100-cycle memory. Results are checked
   * - ``runahead_mispredict_returns``
     - self
     - the 150-cycle sweep again, passing only when the branch monitor counts no mispredicted return in the window around the sweep. Eight guest returns follow every episode, so a return stack that the exit does not put back to the checkpoint shows up as mispredicts there, or in the training calls after it
   * - ``profile_hot``
     - self
     - hot-target requests at ``dbthot`` 0xFFFF (the 65,535th transfer), thresholds lowered below and raised above a count in progress, threshold 1 with four spaced jumps, a request held while native execution is off with the three after it dropped, a software request taken first and its address replaced by a second write, threshold 0
   * - ``profile_lock``
     - self
     - nothing is counted while profiling is off; after ``dbtctrl.LOCK`` guest reads and writes of the DBT CSRs trap, counting goes on under the old threshold, and the firmware reads and writes ``dbthot``
   * - ``profile_flip``
     - self
     - the back edge of a translated loop, run in phases of one-iteration and 80-iteration calls, at ``dbtflip`` 0, 1, 40 and 0xFFFF: every report names the loop's translation, none comes from the firmware's own branches, and at 40 the reports are no more than one per 40 iterations
   * - ``profile_stores``
     - self
     - with ``dbthot`` 2 a store loop's back edge enters the firmware every second iteration; every device and memory store of the loop must be performed once
   * - ``codemod_guest``
     - self
     - in S-mode under Sv39, a plain store, a store second in a pair, an AMO and an SC to marked pages enter the firmware at the store with its address and before it is performed; a store to an unmarked page raises nothing; then a store in M-mode without translation
   * - ``device_codemod``
     - self
     - a device counter read paired with a store to a marked page in M-mode: the firmware is entered at the store, and the read is performed once
   * - ``codemod_native``
     - Spike
     - a translation stores into its own code page and patches another translated routine: rollback with cause 37, the firmware entered at the guest store, and after FENCE.I the patched code runs, never the old translation
   * - ``tcprot_native``
     - self
     - translated guest-class loads, stores and a walk through a page-table entry inside the range roll back and fault precisely with ``mepc`` and ``mtval``; native-class accesses inside the range are allowed. Each routine is first called outside the range, because the lookup stays off for a rollback target until an instruction there retires in guest mode, which a faulting first instruction never does
   * - ``alias_cases``
     - Spike
     - store in LS0 over a protected load in LS1 of the same bundle (cause 32 or 33), overlap across bundles, a protected load of the region after a commit point in flight, and the faulting store last before a commit in LS0 and LS1 with the commit on the same bundle and the next; every faulting region also writes a canary word that must never change
   * - ``alias_ls1_pairs``, ``alias_ls1_stale``
     - Spike
     - a checking store in LS0 with an LS1 store to the same doubleword, a store or load elsewhere, or nothing, at every store size and aligned offset against a protected load of the store's size and of the whole doubleword; then LS1 empty in the checking bundle with an LS1 load or store of the same bytes one to six bundles earlier, or a load pair or AMO in guest mode just before the lookup hit. Every overlapping call must roll back with cause 32
   * - ``alias_throughput``
     - self
     - a one-bundle loop with a load in LS0 and a store in LS1 that do not overlap, in four copies that differ only in the alias attribute bits and the count. It times the loop body alone, as the difference between warmed-up calls of 4 and 20 iterations with every loop exit predicted, and the 16 iterations must take 16 cycles plain (one bundle a cycle) and no more with alias checks. The earlier version timed the whole call around the loop, which counted lookup, exit, store drain and padding differences as alias cost
   * - ``runahead_native_exit``
     - Spike
     - a region whose gated store lies before the missing load (row 7), and a store beside a load followed by two loads in one bundle in runahead (row 18), with at least one native episode
   * - ``runahead_native_interrupt``
     - self
     - interrupts at entry, in mid-episode and around the return during a native episode; rollback to the region's checkpoint and the interrupt taken at its guest PC. The run needs a rollback to ``ra_irq_checkpoint``, a native episode and an interrupt that ended runahead
   * - ``runahead_held_native``
     - Spike
     - runahead entered from native bundles that hold in E4 or E5 on their own missing load: a region with a gated store before the held bundle, whose ALU adds the loaded value; two misses in one bundle with ALU0 reading the one in LS1; a store in LS1 whose data comes from the load in LS0 of its bundle, followed by a load of the stored word; an FP add reading an FP load of its bundle. Each routine is called on fresh lines with the miss timer swept one cycle at a time from 120 to 176, across the refill, so that entry meets the trigger's return in its own cycle. The run needs at least 10 native episodes and one episode that ends two cycles after entry, the shortest possible
   * - ``runahead_held_interrupt``
     - self
     - the program of ``runahead_native_interrupt`` with the missing load and its add in one bundle, so that each episode starts from E4, with the same checks
   * - ``runahead_held_bus_error``
     - self
     - a region whose load and add share a bundle, called alternately on fresh lines and on a line that the bench answers with SLVERR. Each call on the failing line starts an episode from E4, the error ends it, the region replays and rolls back with cause 5, and the access fault is taken precisely in guest mode with ``mtval`` at the line; the calls on good lines find them brought in by those episodes. The run needs that sequence of entry, exit and fault rollback in the commit log
   * - ``uint_privilege``
     - self
     - software micro-interrupts taken from U-, S- and M-mode code, with the privilege recorded in ``fwresumemode`` and the return at that privilege, at a different privilege written by the firmware for all six pairs of privileges, at U for the reserved value 2, and with bits 63:3 written as ones, ``sepc`` unchanged (below)
   * - ``firmware_tvm``
     - self
     - with ``mstatus.TVM`` set and every counter disabled, S- and U-mode code traps on ``satp``, SFENCE.VMA, ``cycle``, ``time``, ``instret`` and ``stimecmp``, while firmware entered from that code reads and writes ``satp``, flushes the L1 TLBs and reads the counters and ``stimecmp`` without an exception (below)
   * - ``uint_exit_commit``
     - self
     - a hot-target request raised by the guest call into a translated function and taken at the function's ``EXIT x1`` commit point, the first commit point after the call (below)
   * - ``uint_native_privilege``
     - self
     - a hot-target request taken at a commit point inside a region, resumed in native mode at M, S and U as the firmware writes ``fwresumemode``; the region then exits to the probe, or rolls back on an illegal bundle to the interrupted commit point's guest PC at the written privilege (below)
   * - ``fwckpt_rollback``
     - self
     - ``fwckptnative`` read after rollbacks on an alias fault, an access fault, an illegal bundle, a device access, a device interrupt in mid-region and an interrupt that ends a native runahead episode (below)
   * - ``return_native``
     - self
     - guest call chains 13 deep that jump into a translation making one or two native calls behind a random native branch, where no return of either mode may mispredict (below)
   * - ``return_native_exit``
     - self
     - the same translation entered by a guest call and left by an EXIT to ``ra``, where no return may mispredict (below)
   * - ``return_firmware_abort``
     - self
     - a micro-interrupt at the bottom of six guest levels whose firmware leaves a native call through its exception handler, where no guest return may mispredict (below)
   * - ``runahead_alu1_native``
     - Spike
     - invalid bits of ALU1 beside a load in LS1 in a native episode, issued ten bundles behind the missing load. ALU1 computes probe addresses from an invalid register that holds zero whatever the missing value is (the missing value ANDed with zero) next to an LS1 load that hits, from the LS0 load of its own bundle whose base is the missing value, and from the LS1 hit of its own bundle together with that register; it also computes one from valid registers next to an LS1 load whose base is the missing value. An ALU1 branch on the missing value next to an LS1 hit must follow its taken prediction past two more probes. Each of the 12 episodes must send exactly the one probe line with a valid address (bench lines ``most sent in one episode`` and ``lines sent in runahead``)
   * - ``runahead_restore_write``, ``_slow``, ``_random``
     - Spike
     - a region loads a missing line alone in its bundle and then streams 64 bundles that each write two integer and two FP registers, so that every register from ``x1`` to ``x31`` and ``f0`` to ``f31`` is written four times in an episode. Each block adds to the integer registers and doubles the FP ones, so a runahead write that lands on a restored register makes the replay count it twice, and the exit commit point shows it. The miss timer runs from 24 to 309 in steps of 3 over 96 rounds, so the refill returns while the stream passes W at a different place in each round. The three tests run the program with 150-cycle memory, with L2 and DRAM latencies of 97 and 263, and with latencies of 131 and 150 under random backpressure. The monitor counts the restores that end an episode and those in whose cycle a bundle writing registers is complete in W (``commit_issue_ctrl.restore`` with ``issue_commit_w`` valid and complete), and each test needs at least 10 native episodes and one such restore
   * - ``runahead_restore_write_guest``, ``_guest_random``
     - Spike
     - the same program with no translation, so the stream runs in guest mode as paired instructions, checked at every instruction; at least 10 episodes and one restore that meets a writing bundle in W
   * - ``runahead_lookup_guest``
     - Spike
     - a guest-mode episode runs 768 bytes of guest code and then a call to a guest PC with a lookup entry, so the call is fetched only after the entry. The native version loads a probe line that the guest code never touches. Every probe line is loaded after the exit, so a probe sent in runahead shows up as a line the program used. None may, so the call ran in guest mode in all 12 episodes, and the replay after each exit must enter the native version (15 native commits at least). Lines that the runahead path sends elsewhere are not counted, because after a mispredicted exit from the sweep loop that path can wander through code that never runs
   * - ``runahead_mispredict_native``
     - Spike
     - the native version of ``runahead_mispredict``, reached from eight guest calls by a plain jump and left through ``t4``, so that neither its native exit nor its guest version on the first call moves the return stack. The region makes a native call, and the subroutine holds the missing load and, six bundles later, a branch trained taken that runs not taken. Timers 96 to 180 give episodes of 2 to 71 cycles, so the exit falls before, on and after the branch's E4 and E5 and after its refetch. Every commit point is checked against Spike, and the window around the sweep must count no mispredicted return. The call before the load runs again in the replay, so the stack must be the one at the commit point, not the one at entry. One sweep point without an episode runs before the window, so that no call site is seen for the first time inside it. The run needs at least 10 native episodes

Privilege across micro-interrupts
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``uint_privilege`` and ``firmware_tvm`` enter ``firmware_privilege.nat``,
which logs each entry in a mailbox at ``0x8050_0000`` and reads its orders
from there: a value to write into ``fwresumemode``, a ``satp`` value to write
before an L1 TLB flush, and whether to read ``satp`` and the counters. Its
exception routine counts firmware exceptions and keeps the last cause, PC and
``fwexcpriv``.

M-mode code writes ``dbtswuint`` and then returns with MRET to the code under
test. Both have a flush of their own, so the micro-interrupt is taken after
the first instruction of that code, at the privilege it runs at. The code is a
probe that shows its privilege by what traps: a read of ``mstatus`` below M, a
read of ``sstatus`` in U-mode, and the cause of its ECALL (8, 9 or 11). The
handler logs ``mcause``, ``mepc``, ``mstatus.MPP`` and ``mtval`` of each trap,
so a return at the wrong privilege shows up as a different list. For example,
a probe resumed in S-mode must give an illegal-instruction trap at the
``mstatus`` read with ``mtval`` holding that instruction, then cause 9 at the
ECALL, both with MPP 1.

In ``firmware_tvm`` U-mode code runs from an alias of the program one gigabyte
up that has the U bit, because S-mode may not execute U pages. The firmware
has no SFENCE.VMA, SRET or WFI (none has a native encoding), so of the
TVM, TSR and TW checks only the ``satp`` accesses can be reached from it.
The control case with TVM clear runs first.

Resume points
^^^^^^^^^^^^^

``uint_exit_commit`` and ``uint_native_privilege`` enter ``uint_resume.nat``.
It sets ``dbthot`` to 0, so no request follows, records the micro-interrupt
CSRs, ``fwckptpc``, ``fwckptnative`` and the guest ``a0``, ``a3`` and ``ra``
in the mailbox at ``0x8050_0000``, and writes ``fwresumemode`` when the
mailbox asks for it. The program writes ``dbthot = 1`` right before a jump into
a warmed-up translation, so the jump is the first counted transfer and its
request is pending when the region's first commit point retires. The guest
versions add 1 to ``a3`` and the translations add 2, so the firmware can tell
which one ran.

In ``uint_exit_commit`` that commit point is the EXIT bundle, which also writes
the result. The firmware must find cause 1, the function's address,
``fwresumepc`` and ``fwckptpc`` at the return address, ``fwresumemode`` 6
(guest mode, M), ``fwckptnative`` at 1, and the EXIT bundle's writes in
place. The instruction at the return address adds 16 to ``a3``, so a
micro-interrupt taken one instruction late shows, and the commit log must
show that instruction in guest mode right after the return.

In ``uint_native_privilege`` the commit point is inside the region, so
``fwresumemode`` must read 7 and ``fwresumepc`` and ``fwckptnative`` must both
hold the native address of the next bundle. The firmware leaves 7 in one case
and writes 3 or 1 in the others.
The region either exits to the probe of ``firmware_privilege.h`` or rolls back
on an illegal bundle and replays the probe's jump in guest mode from the
interrupted commit point. The probe's traps must show the written privilege
in both cases, because the return is a commit point that checkpoints it.

Checkpoint CSRs after a rollback
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``fwckpt_rollback`` checks the rollback table of the interface
specification, section "Firmware CSRs". Each case is a translation that
commits once, so ``fwckptnative`` holds a native address, and then rolls back
to the guest PC of that commit point. The guest code there reads
``fwckptnative`` three times as its first instructions, and every read must
be 1. When the cause traps again in guest mode (the access fault) or is an
interrupt, the trap vector reads it twice before any other instruction, and
those reads must be 1 too. The interrupt case raises the software interrupt
line from the device after 300 cycles while the region spins in a loop
without commit points, and the runahead case raises the external line two
cycles into a native episode on a miss to a fresh line. Every case runs eight
times, and the commit log must show at least one rollback of each. A runahead
exit that resumes in native mode leaves ``fwckptnative`` unchanged, which no
guest read can see, and an episode that started in guest mode finds it at 1
already, so neither is checked.

Runahead from a held bundle
^^^^^^^^^^^^^^^^^^^^^^^^^^^

A native bundle whose own ALU, FP or store-data micro-op reads its missing
load holds in E4 or E5, not in W. The miss timer counts while the oldest
bundle in the pipe holds on a cacheable data miss in any stage from E3 to W,
once every older bundle has passed W. On entry the load/store unit drops the
pending loads of that bundle, their destinations become invalid and the held
stage proceeds. The tests below hold a bundle in each of these ways and meet
the entry with each event that can arrive with it (design review row 30).

Every test runs a hand-written translation from a ``.nat`` file, entered
through a real lookup, with 150-cycle memory (L2 and DRAM latency 150, no
backpressure) and the miss timer at 8 or 16 unless the test sweeps it. Each
routine is called once in guest mode first, which installs its lookup entry.
Apart from the three loops, every routine starts with a commit bundle that
writes ``a4``, and in all but ``runahead_entry_gated`` the held bundle follows
it directly. The checkpoint must then take that write from the write register
(row 21), and a replay that starts from anything else shows in the result.
A call whose line must miss adds a zero read from the device's scratch
register to the line address. Runahead never performs a device read, so an
episode of one call cannot send the next call's line ahead of it.

.. list-table::
   :header-rows: 1

   * - Test
     - Check
     - What it covers
     - Review rows
   * - ``runahead_entry_fma``
     - Spike, figure
     - a sum over 256 lines 64 bytes apart, each line's double loaded in LS0 and added by ``fmadd.d`` in FP0 of the same bundle, so the bundle holds in E4; the sum is exact, checked at every commit point and by the program, and one native episode must have at least 4 refills outstanding
     - 30
   * - ``runahead_entry_store``
     - Spike, figure
     - a copy over 256 lines, two lines an iteration: an ``fsd`` in LS1 stores the ``fld`` of LS0 in its own bundle, and in the next bundle an ``sd`` stores an ALU0 sum of the LS0 load, so both bundles hold in E5. The destination lines are cached first, the program checks every copied word, and one native episode must have at least 4 refills outstanding
     - 30, 18
   * - ``runahead_entry_two_misses``
     - Spike, figure
     - two strided sums whose loop loads a line of each array in LS0 and LS1 of one bundle and adds the LS1 value in ALU0 of that bundle, so the bundle holds in E4 with two misses and the one read is the younger; one native episode must have at least 4 refills outstanding
     - 30
   * - ``runahead_entry_younger_miss``
     - Spike, figure
     - two strided sums whose loop holds in E4 on the load of one array, with the load of the other array in the next bundle, so that it misses one cycle later and before the entry; one native episode must have at least 4 refills outstanding
     - 30
   * - ``runahead_entry_younger_store``
     - Spike
     - the loop of ``runahead_entry_younger_miss`` with the second load stored to a scratch word in LS1 of its own bundle and loaded back in the next bundle, which forwards from that store buffer entry. The bench must count at least one load that waited for store data taken into the store buffer as invalid in runahead, and one native episode must have at least 4 refills outstanding
     - 30
   * - ``runahead_entry_return``
     - Spike
     - the miss timer swept from 110 to 190 one cycle a round, so that the refill of the held bundle's load moves from long after the entry, through the entry cycle, to before it (no episode). The bench must see an entry in a cycle in which the trigger's refill writes a D-cache row, the case "Runahead entry as the trigger line arrives" of the memory ordering description
     - 30, 21
   * - ``runahead_entry_gated``
     - Spike
     - a region increments a counter in memory, so its gated store lies ahead of the held bundle, whose LS1 store takes the missing value and whose ALU0 adds it; a store and a load of another line follow in the episode. The counter must go up once a call and the three stored words must be right after each replay, and the store scoreboard fails the run if any store of the region or of runahead reaches the D-cache or the bus before it commits
     - 30, 7, 18, 21
   * - ``runahead_entry_interrupt``
     - self
     - the external interrupt line raised by the device's delay register at 29 delays one cycle apart around the entry, found by a calibration call that reads the entry delay register. Every round must take the interrupt once, with ``mepc`` at the region's checkpoint or its entry whenever it lands in the routine, and the result right. The monitor must count an interrupt that ended runahead, and the earliest rise of the interrupt in an episode must be 0 or 1 cycles after its entry, so that the sweep has passed the entry cycle whatever the core does with an interrupt that arrives in it
     - 30, 7, 21
   * - ``runahead_entry_error``
     - self
     - the held bundle's line answers SLVERR on every read. The episode must start and end, the region must roll back with cause 5 after its replay, and the load must then trap in guest mode with cause 5, ``mepc`` at the load and ``mtval`` at its address, in each of 8 calls
     - 30, 6, 21
   * - ``runahead_entry_off``
     - self
     - four calls with runahead on, each with one episode; four with ``dbtctrl.RUNAHEAD`` cleared right before the call, with none; and one call whose return leads straight into the clearing write and four loads of new lines, so that the episode's runahead path runs the write and sends the loads. That call must have exactly one episode, the four loads behind the retired write none, and ``dbtctrl`` must read with runahead off afterwards. The bench must see a native episode with 5 refills outstanding, which shows that the runahead path passed the write
     - 30, 21
   * - ``runahead_entry_two_misses_random``, ``runahead_entry_gated_random``
     - Spike
     - the programs of ``runahead_entry_two_misses`` and ``runahead_entry_gated`` with L2 and DRAM latencies of 131 and 150 and random backpressure (ready 70 %, valid 60 %, seed 5), each with at least one native episode
     - as their programs

A CSR access serializes: it issues only once every older bundle has left W,
and nothing issues behind it until it has left W. So a ``dbtctrl`` write can
never retire while a younger bundle waits on a miss, and the two ways that
``runahead_entry_off`` tries are the only ones a program can reach: the write
retires right before the bundle, or it runs in the episode and retires only in
the replay.

Four bench readings serve these tests. The device's entry delay register
(``0x080``) gives the cycles from the last write of the delay mask to the next
``runahead_ctrl.enter``. The commit monitor prints how many entries met a
pending interrupt (``commit_runahead.interrupt_pending``), how many of them in
the cycle it became pending, and the earliest cycle after an entry at which
an interrupt became pending during an episode. The bench follows every data
refill from its read address to the D-cache rows that its line writes (from
the D-cache monitor), takes the oldest refill still open at an entry as that
entry's trigger, and prints how many entries fell in a cycle that wrote one of
its rows. With ``+entry_trace`` it prints every entry and its trigger's row
writes. For example, in ``runahead_entry_return`` the four rows of a line are
written in four consecutive cycles. The last four rounds with an episode enter
one cycle before the first row write, in its cycle, and one and two cycles
after it, and the round after them starts none. Last, a monitor bound into the
load/store unit's pending stages counts the store data words written to the
store buffer as invalid in runahead, those of them from bundles younger than
the held one, and the loads that waited in runahead for such data.

Each of the nine programs was first run on the release RTL with its held
bundles split, the consumer one bundle after the load, so that the bundle
waits in W and enters runahead there. Seven of them passed that way, which
checks the expected values, the sweeps and the bench readings before the held
entry existed. ``runahead_entry_store`` and ``runahead_entry_younger_miss``
reached 2 refills in each episode there too, for the reason given below. On
the release RTL as they are, all nine fail, because no native episode starts.
With the RTL that enters from a held bundle and releases the loads of younger
bundles, the results are:

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Native episodes
     - Most refills outstanding in one native episode
   * - ``runahead_entry_fma``
     - passes
     - 32
     - 8
   * - ``runahead_entry_store``
     - passes
     - 32
     - 8
   * - ``runahead_entry_two_misses``
     - passes
     - 76
     - 8
   * - ``runahead_entry_younger_miss``
     - passes
     - 64
     - 8
   * - ``runahead_entry_return``
     - passes, 3 entries in a cycle that wrote a row of the trigger
     - 59
     - 2
   * - ``runahead_entry_gated``
     - passes
     - 19
     - 3
   * - ``runahead_entry_interrupt``
     - passes, earliest rise 1 cycle after an entry, no entry with an interrupt pending
     - 14
     - 1
   * - ``runahead_entry_error``
     - passes
     - 11
     - 3
   * - ``runahead_entry_off``
     - passes
     - 8
     - 5

In ``runahead_entry_store`` and ``runahead_entry_younger_miss`` the bundle one
cycle behind the held one has sent its own miss when the entry comes. Until
the loads of younger bundles were released at entry (section "Runahead" of
the microarchitecture description), that bundle waited in runahead for its
refill, no later line was sent before the trigger returned, and both tests
failed with 2 refills in every episode, 127 and 255 native episodes. The
release RTL behaves the same with the consumers split into later bundles.
``runahead_entry_younger_miss`` is the smallest loop that shows it.

The two random variants pass, with 74 and 19 native episodes. Run by hand
once with the same memory timing at seed 1, ``runahead_entry_fma``,
``_return``, ``_interrupt``, ``_error`` and ``_off`` passed too. The bench
with these readings was also built in Verilator (without coverage), where
``runahead_entry_return``, ``_interrupt`` and ``_gated`` passed with the same
bench readings, the first and last also against Spike.

With the prefetcher on (``make TOP_BUILD=build/top_prefetch PREFETCH=0x441``)
the programs of ``runahead_entry_fma``, ``_store``, ``_two_misses``,
``_younger_miss`` and ``_gated`` ran to their own checks with 8, 2, 8, 2 and 2
refills outstanding in one native episode. That build writes
``dbtprefetch`` at start-up, which the reference simulator does not have, so
their comparison with Spike cannot pass there and was not counted.

With the younger loads released, the 69 top-level tests whose names contain
``runahead``, ``held``, ``late_read``, ``native_commit``, ``axi_error`` or
``interrupts`` (``pf_runahead``, ``device_runahead`` and
``runahead_entry_younger_store`` included) passed, and so did the load/store
unit bench and both store buffer proofs. Every test of
``make runahead-figure`` still has 8 refills outstanding in its best episode,
and with ``make TOP_BUILD=build/top_prefetch PREFETCH=0x441 runahead-figure``
the figures equal those measured before the change (8, and 7 for
``pf_runahead_64``). The prefetcher build ran before the invalid store data
monitor was added to the bench, the 69 tests after it.

``runahead_entry_younger_store`` passes with 64 native episodes and 8 refills
outstanding. Its bench counts 62 store data words taken into the store
buffer as invalid and 62 loads that waited for them. All but one of those
stores belong to the held bundle, which in most episodes is the bundle with
the store, so a store of a younger bundle was seen once. The count shows that
the invalid bit is set and read, but nothing checks the value of a runahead
load, so a load that took the stale store data as valid would pass as well.

Return stack tests
^^^^^^^^^^^^^^^^^^

Each return stack test states how many returns may mispredict in its window.
The BTB holds four transfers per 32-byte block, so every routine of these
programs starts a fetch block and no block holds more than three transfers.
Without that, returns that the BTB cannot hold mispredict whatever the stack
holds.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Return mispredicts allowed
   * - ``return_wrong_path``
     - random branches in every level and at the bottom of each chain send calls and returns down wrong paths of different depths
     - 0
   * - ``return_mispredict``
     - every third round the return at the bottom goes one instruction past its return address, and the wrong path at the predicted address makes a call
     - exactly 20, one per skipping return
   * - ``return_wrap``
     - 12 rounds of a chain of 40 distinct functions
     - only the returns of ``level_1`` to ``level_8`` and of the kernel, whose entries are beyond the 32 newest (between the symbols ``returns_low`` and ``returns_high``); the others 0
   * - ``return_native``
     - guest chains jump into a translation that makes one or two native calls (``JAL x5``, ``JALR x0, 0(x5)``) behind a random native branch, and exits to the chain
     - 0, native returns included, and some native return must resolve
   * - ``return_native_exit``
     - the same translation reached by a guest call and left by an EXIT to ``ra``
     - 0, native returns included, and some native return must resolve
   * - ``return_cold_call``
     - 32 call sites that each start a fetch block and run once, so the decoder finds each call and redirects without a prediction. The callee is warm, its call of a long leaf is predicted, and the return goes through a warm tail shared with the warm-up
     - 0 (``return 0/N mispredicted/resolved``)
   * - ``return_firmware_abort``
     - eight rounds of a six-level guest chain whose bottom writes ``dbtswuint``. The firmware calls a helper with a native JAL, the helper's load faults, and the exception handler ends the micro-interrupt with ``SYS_UINT_RETURN``
     - 0 (``return 0/N mispredicted/resolved``)

``return_wrap`` shows 97 mispredicts in 12 rounds, which is 8 a round and the
kernel's own return. ``return_native_exit`` stands for every translated
function, which the translator ends with an EXIT to ``ra``. The EXIT must pop
the return address that the guest call pushed, by the rule in the
microarchitecture description, section "Return stack". ``return_cold_call``
and ``return_firmware_abort`` check the repair after a decode redirect and the
restart at a micro-interrupt return, from the same section.

Lookup refill queue tests
^^^^^^^^^^^^^^^^^^^^^^^^^

``lookup_queue_visits`` checks the number of guest visits that the
microarchitecture description gives for a translated routine behind four
untranslated call sites. One round of its loop calls four routines that have
no translation, then the probe, and ends in a 400-iteration delay loop that
outlasts the bucket reads (150-cycle memory, readies always high). A first
pass with the lookup off fills the I-cache and trains the predictors, so the
misses of a measured round come within a few cycles of each other. Because a
visit is a lookup in F2, also on a wrong path, each delay loop is followed by
96 no-ops, more than the fetch queue holds. Without them, fetch ran past an
early loop-exit guess into the next calls while the loop was still executing,
and those wrong-path lookups took the queue slots a round early. The probe is
the ninth or tenth distinct miss of round 1, so it must answer 1 at its first
two visits and 2 from the third.

The flush tests fill the queue with bucket reads of eight translated probes
and then flush it, by a micro-interrupt and a TLC invalidate in
``lookup_queue_invalidate`` and by SFENCE.VMA in ``lookup_queue_sfence``. The
memory takes read data at the AR handshake (``+read_early``) and returns the
lookup reads after a latency of their own (``+lookup_latency``), so a read
that the design kept would carry the old entry past the flush. The probes of
each group of four sit 2 KB apart, so they share one bucket line and one TLC
set. After the flush every probe is called until its second translation
answers, and an answer from the first fails the test. The lookup monitor
(``lod_tb_lookup_monitor``) prints how many flushes met a full queue and how
many met reads in flight, and each test requires at least one of each (two in
``lookup_queue_invalidate``, whose micro-interrupt entry and invalidate both
meet a full queue). In the SFENCE.VMA test the bucket rewrite is followed by
96 no-ops after FENCE.I, so that no probe lookup in the new generation reads a
bucket before the write-back.

The refill checker (``lod_fetch_refill_checker``), bound into
``lod_fetch_refill``, asserts the ring order and valid bits, that no target
and privilege is held twice outside stale slots, that a miss already held is
never queued, at most eight bursts on ID 12 with four beats each, the error
report, that a held F1 cycle writes the held result, and the generation rule.
For the last it keeps an epoch of its own that advances with every generation
change and every invalidate. Each miss takes the epoch of its F2 cycle, each
slot and the held result keep it, and an install must carry the epoch of its
own cycle. Its cover points are ``c_queue_full``, ``c_all_in_flight``,
``c_duplicate_dropped``, ``c_full_dropped``, ``c_flush_full``,
``c_flush_in_flight`` and ``c_install_steal``.

With the stale check of the head slot removed from the RTL, both flush tests
fail twice over, by the probe's answer and by ``generation_install``.

Walk hand-over
^^^^^^^^^^^^^^

``walk_handover`` makes a walk restart after a ``satp`` write and meet the
other walk of its page, which is cover point ``c_walk_handover`` of the MMU
checker. Each of 5 rounds enters the end of a code page that both address
spaces map, at a branch that the predictor has never seen, so it is predicted
not taken and is taken. The load after it runs only on the wrong path and
starts a data walk of the next page under ASID A, through page-table lines
pushed out of the D-cache and the memory's second level (600 cycles a level).
The ``satp`` write to B retires while that walk waits, fetch runs through 200
no-ops into the next page and walks it under B, and an SFENCE.VMA of another
page makes both walks stale. The data walk then restarts under B while the
fetch walk is in flight. The next page holds different code in A and B, and
Spike checks that B's code runs and then A's again after a switch back without
a flush. The code page holds eight such pairs of branch and load in a row, and
each round enters at the next pair, so the pairs behind it lie on its wrong
path.

Two routes did not reach the hand-over, and the test avoids both. A DTLB miss
holds every later load and store until its fill, also when the load that
missed was killed, so nothing may wait on memory between the wrong-path load
and the SFENCE.VMA. A second DTLB miss of the same page starts no walk while
the stale walk of that page is in flight, so the other walk has to come from
fetch. The Verilator coverage model run on this test alone counted
``c_walk_handover`` 4 times, once in every round after the first. Rounds
beyond the fifth covered no further line or branch in that model, and with 4
rounds five lines and branches were left uncovered.

Stride prefetcher tests
-----------------------

The prefetcher is checked at the bus and through its counters, both from the
interface specification, section "Stride prefetcher". Its requests use the
data refill IDs of demand misses, so the bench cannot tell them apart on AR.
Instead it keeps a record per line of the watched range (``lod_tb_line_pkg``):
when the line was first read and answered, whether that answer was an error,
and when the first demand load of the line reached E3. A demand load here is a
load that leaves W outside runahead, or faults there, as the store monitor
sees it. A line read before its first demand load was read ahead of it, by a
prefetch when runahead is off.

.. list-table::
   :header-rows: 1

   * - Check
     - Plusarg
     - Rule
   * - forbidden lines
     - ``+forbidN_low/high``
     - no data refill of a line in the range; the tests put a guard page on each side of their data pages, which no access of the program touches
   * - page rule
     - ``+page_rule=1``
     - no line is read before the first demand load of its page, because a request never leaves the page of the load that made it
   * - MSHR share
     - ``+prefetch_limit=N``
     - at no time are more than N lines read ahead of their demand load still in flight; a demand load that joins one ends its count
   * - error rule
     - ``+error_rule=1``
     - with ``+slverr_once=1``, a demand load of a line faults exactly when its first read, which failed, was still unanswered at the load's E3 (the load sent it or joined it); within 4 cycles of the answer either outcome is accepted and counted apart
   * - pairs
     - ``+pair_low/high``, ``+pair_gap``
     - in the range, an even line and the next one (the two misses of one bundle) are read no more than the gap apart
   * - covers
     - ``+expect_joined_errors``, ``+expect_early_errors``, ``+expect_runahead_joined``, ``+expect_prefetched_used``, ``+expect_pairs``, ``+expect_pairs_at_limit``
     - the run must show at least so many loads that joined a failing read, failing reads answered before their load, runahead loads that met a read of their line in flight, lines read ahead and then used, close pairs, and pairs sent with the prefetches at their limit
   * - device loads
     - none
     - every device read on AR is counted, and a test names the count it expects
   * - write before read
     - ``+range_wait_line=A``
     - once a write of line A has been accepted on AW, every later read of A on AR must come after the responses of all its writes, with the translation cache range in force covering A, and A must be read that way at least once

The programs read the counters themselves. Every request is counted once, as
issued or dropped, so after the prefetcher is turned off, which drops what
still waits, ``dbtpfissued + dbtpfdropped`` equals the number of requests
made. ``prefetch.h`` holds a model of the training rule that gives that
number, and the number that leave their page, from the addresses a load steps
through. For example, 256 loads 64 bytes apart from the start of a page make
253 requests, and the 4 of each page that point past its end are dropped.
Where every line that a request can name is loaded later in the loop and
nothing is evicted, ``dbtpfused`` must equal ``dbtpfissued``. The routines
that write and read the prefetcher's CSRs are named ``native_setup_*``, so the
comparison with Spike leaves them out as it leaves out the DBT CSR setup. They
print through the console and end a failing run through the exit register,
because any call would add records that Spike does not have.

Each loop keeps its load two bundles behind its loop branch (three dependent
adds in guest code, empty bundles in native code). A load of the wrong path
after the last iteration would otherwise reach E3, train the entry and make
one more request than the program counts, into a page the program never
reaches.

.. list-table::
   :header-rows: 1

   * - Test
     - Check
     - What it covers
   * - ``pf_stride_64``, ``pf_stride_256``, ``pf_stride_negative``
     - Spike, counters, bus
     - a load stepping 64 or 256 bytes up through four pages, or 64 bytes down; exact request count, page drops, used equal to issued, page rule, at most four read ahead, guard pages untouched
   * - ``pf_stride_4k``
     - Spike, counters, bus
     - a 4 KB step is outside the strides an entry holds, so no request is made: all three counters 0 and exactly 16 refills
   * - ``pf_page_end``
     - Spike, counters, bus
     - streams that end at the last line of a page and at the first, 15 strides ahead, and a byte stream 65 bytes apart; nothing read outside each stream's page
   * - ``pf_device``
     - self, counters, bus
     - 60 device loads a line apart and 32 a doubleword apart; every request dropped, no data refill in the device region, exactly 92 device reads
   * - ``pf_tc_range``
     - self, counters, bus
     - guest loads stepping down towards a translation cache range of two lines (the requests into it dropped), guest loads into it (they fault and train nothing), and native-class loads of a translation through the native range (every request dropped); no refill of a range line that no load asked for
   * - ``pf_error_alone``
     - self, error rule
     - prefetches 15 strides ahead whose reads fail with nobody waiting: no fault, no ``BUSERR``, no interrupt 16; each later load faults only on its own failed read and gets the data on the retry. In a range that always fails every load faults
   * - ``pf_join_error``
     - self, error rule
     - design review row 22 in guest mode: one stride ahead with 300-cycle memory, loads join the failing prefetch of their line and fault precisely at the load
   * - ``pf_join_error_native``
     - Spike, error rule
     - row 22 in native mode: the joining load rolls the region back (cause 5), and the replay in guest mode gets the data
   * - ``pf_join_error_runahead``
     - self, error rule
     - row 22 in runahead: runahead loads meet failing prefetches in flight, the episodes end, and the loads after them fault or get the data by the rule
   * - ``pf_mshr_cap``, ``pf_mshr_cap_full``, ``pf_mshr_cap_native``
     - Spike, bus
     - row 23: six streams make six requests each iteration, then a bundle of two loads misses; both misses are read within 40 cycles, with MSHRLIMIT 4 never more than four read ahead in flight and with 15 never more than the six that the rule of three free MSHRs allows, and some pairs go out with that many in flight. The last runs as a native loop
   * - ``pf_clear``
     - Spike, counters, bus
     - streams over the last eight lines of a page into the first line of the next: without a clear that load asks for line 4, which must be read; after SFENCE.VMA or a ``satp`` write before it nothing beyond line 0 may be read
   * - ``pf_store_race``
     - Spike, counters
     - each iteration stores into the line four on, whose request its load has just made, and into the line two on, whose prefetch is in flight or has arrived; every load reads the value stored before it
   * - ``pf_dirty_victim``
     - Spike, counters, bus
     - every way of the sets of the stream's page holds a dirty line, so prefetch fills write lines back; everything read back
   * - ``pf_drop_reasons``
     - Spike, counters
     - two loads of one line in one bundle (duplicate), MSHRLIMIT 0 (full, then cleared), a cached page (cached) and distance 0 (in flight), each with its exact count and none issued where none can be
   * - ``pf_stream_native``
     - Spike, counters
     - design review row 25: ``c[i] = a[i] + b[i]`` over doublewords as a native loop, whose bundles keep both pipes' E2 busy, from 150-cycle memory; a run four times as long must issue and use more prefetches
   * - ``pf_stream_native_runahead``
     - Spike, counters
     - row 25 in native runahead episodes: the same loop with runahead on and a miss timer of 16; at least one native episode, and the counters must grow as above
   * - ``pf_range_late``
     - self, bus
     - row 26: the translation cache range written over the line of a prefetch whose read is in flight; the read completes and is seen on the bus, a guest load of the line then faults, and without the range the line holds memory's data
   * - ``pf_range_wait``
     - self, bus
     - row 26 with the read held back: line 7 is stored to, then evicted by eight loads of its set just before the stream's fourth load asks for it, so the prefetch allocates while the writeback of line 7 waits for its write response (1,500 cycles, with 40-cycle reads). The range is written over the line in that wait. The write-before-read check requires the prefetch's read after the response and inside the range, a guest load of the line then faults, and without the range the line holds the stored value
   * - ``pf_counter_write``
     - self
     - row 27: the three counters written with the prefetcher off, read back and counted on exactly; ``dbtpfdropped`` written in the middle of a stream with MSHRLIMIT 0, after which it must hold the written value plus the requests after the write and at most the ten still waiting
   * - ``pf_held_check``
     - Spike
     - tag checks against a load held in E2: a divide, and in a second loop a demand miss 4 KB on each time, holds W behind seven bundles of two loads over a cached page, while the requests of those loads wait with no idle port. A check may take the port only during a refill wait before its last beat. A load whose array read a check takes reads its row again, so the values stay right either way, and the cost in cycles is checked by ``pf_check_cost``
   * - ``pf_check_cost``
     - self, cycles
     - row 25: sixteen loads of distinct cached lines behind four stores, whose drains take the loads' array ports and hold them in E2 for a cycle outside any refill wait. Every request is dropped as cached, none is issued, and the loop must take exactly as many cycles with the prefetcher on as off
   * - ``pf_drop_late``
     - self, counters, bus
     - requests that wait (MSHRLIMIT 0) until the prefetcher is turned off (cleared), and requests that wait while the range is written over their page and MSHRLIMIT then goes to 4 (range at allocation); nothing issued and none of their lines read
   * - ``pf_runahead_guest``, ``pf_runahead_native``
     - Spike
     - the prefetcher and runahead together on a stream that misses, with 150-cycle memory
   * - ``pf_runahead_chase``
     - figure
     - runahead over a list whose nodes lie 256 bytes apart, each load's address read by the one before, with ``DISTANCE`` 0 so that nothing is fetched ahead outside runahead: the episodes must request the predicted lines, at least 4 used in one episode (the runahead prefetch figure)
   * - ``pf_runahead_chase_cold``
     - figure
     - the same list with no node cached before the walk, so every node misses and the load learns its stride from the loads that the episodes replay; at least 4 predicted lines used in one episode
   * - ``pf_runahead_chase_off``
     - self
     - the same without the prefetcher: no line of the list is read in runahead
   * - ``pf_sv39_stream``
     - Spike, counters, bus
     - a load stepping 64 bytes over four virtual pages under Sv39, first in S-mode and then in U-mode, with the pages mapped to data pages 2, 0, 3, 1 and 6, 4, 7, 5; exact request count with the 4 page drops of each page, some used, page rule, guard pages untouched, at most four read ahead. A request that ran on past a virtual page's end would read the physically next page before any load reached it
   * - ``pf_reset``
     - self
     - reset of the core and the memory once 5 refills are outstanding, with the memory's readies high through reset and the interrupt lines raised after it; each start of the program finds ``dbtprefetch`` at 0x440 and the counters at 0, and the stream's sum is right
   * - ``pf_figure_base``, ``_prefetch``, ``_runahead``, ``_both``
     - figure
     - the prefetch figure (below)
   * - ``pf_ipc``, ``pf_native_loop_a0`` to ``_a7``, ``pf_native_lookup``, ``pf_runahead_64``, ``_4k``, ``pf_runahead_native_64``, ``_4k``
     - figure
     - the four figures of the targets with the prefetcher on, set by a CSR write at the start of the program

The data pages of these tests hold pseudo-random words laid out by the
assembler in the image, so no line is cached before the test and Spike checks
every value loaded. ``pf_data_sum`` gives their sums without reading them,
for the self-checked tests.

Three things about training shaped the programs. A load trains in E3, before
a bus error can reach it, so a load that faults and is retried trains its own
address twice. The second training now leaves the entry as it is, but the
bus-error tests were written when a step of 0 cleared the stride, and they
still skip a faulting load of the stream (the trap routine records its
address and clears its register, and the program leaves that word out of the
sum) and retry only the loads that warm lines beforehand. The trap routine
has no load, because any other load can take over the stream's entry. A
runahead episode's replay of its missing load used to clear the stride in the
same way, so the list of ``pf_runahead_chase`` starts with four cached nodes,
on which its load becomes confident before its first miss, and
``pf_runahead_chase_cold`` is the list that misses from its first node. On
the release RTL that test fails, with at most 1 used line in an episode and 2
lines sent in runahead over 255 episodes. Finally, a hitting load's
request needs some cycles to allocate, so the row 22 tests put thirty cycles
of work between a hitting load and the missing load after it, or the demand
miss allocates first and the request is dropped as in flight.

Cover points
------------

The cover points are ``cover property`` statements in the bench, collected by
the coverage build.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Event
   * - ``c_exception``
     - a trap of each exception cause 1 to 9, 11, 13, 15
   * - ``c_interrupt``
     - an interrupt of each cause 3, 5, 7, 9, 11
   * - ``c_pair``
     - a guest pair retires
   * - ``c_pair_second_faults``
     - the first of a pair retires and the second traps
   * - ``c_user``, ``c_supervisor``
     - instructions retire in U-mode and S-mode
   * - ``c_w_held``
     - a complete bundle is held in W by commit
   * - ``c_w_waits``
     - a bundle waits in W for 20 cycles
   * - ``c_csr_read``
     - a CSR read value replaces the ALU0 write
   * - ``c_runahead``
     - runahead is entered
   * - ``c_runahead_interrupt``
     - an interrupt is taken as the first retirement after a runahead episode during which ``commit_runahead.interrupt_pending`` was set (the exit is a rollback, so the interrupt is never taken while runahead is active)
   * - ``c_ar_stalled``
     - AR held by the model
   * - ``c_r_stalled``
     - R held by the core; excluded, because the core keeps ``rready`` high out of reset (interface specification, "Bus interface"), which the model asserts
   * - ``c_w_before_aw``
     - write data arrives before its address
   * - ``c_read_error``
     - an error response on R
   * - ``c_write_error``
     - an error response on B
   * - ``c_four_refills``
     - four data refills outstanding at once
   * - ``c_eight_refills``
     - eight data refills outstanding at once
   * - ``c_device_read``
     - a device read
   * - ``c_writeback``
     - a line writeback
   * - ``c_reset_in_traffic``
     - reset asserted with a read in flight

Figures
-------

.. list-table::
   :header-rows: 1

   * - Figure
     - Measurement
     - Target
   * - guest IPC
     - ``ipc``: a loop of 34 independent instructions with loads and compressed forms, 300 iterations, cache-resident
     - at least 1.8
   * - next-fetch bubbles
     - ``branch_nfp``: a loop of 8 jumps, each after one other instruction and in a fetch block of its own, 200 rounds
     - 0 (pass at most 0.1 a branch)
   * - BTB-hit bubbles
     - ``branch_btb``: the same with 48 jumps, more than the next-fetch predictor holds, 40 rounds
     - 1 (pass at most 1.1 a branch)
   * - runahead misses
     - ``runahead_64`` and ``runahead_4k``: a strided sum over lines that all miss, 150-cycle memory, runahead enabled through the DBT control CSR
     - at least 4
   * - BTB set
     - ``btb_set``: 48 jumps in blocks 32 KB apart, so each group of four shares one BTB set if the set comes from block address bits 14:5 and fills its four ways, 40 rounds
     - 1 (pass at most 1.1 a branch)
   * - BTB ways
     - ``btb_ways``: 1,536 jumps in consecutive blocks, more than the 1,024 sets hold in one way whatever the set index is, 4 rounds
     - 1 (pass at most 1.1 a branch)
   * - JALR pairs
     - ``ipc_jalr``: eight blocks of an independent instruction and a register jump (JALR, C.JR, JALR with a link, C.JALR), cache-resident, 200 rounds; ``ipc_jalr_pairs`` is the share of instructions retired in pairs
     - IPC at least 1.8; pairs at least 0.9
   * - return mispredicts
     - ``return_stack``: two functions calling each other 24 deep, within the 32-entry return stack, 30 rounds after two warm-up calls
     - 0
   * - return mispredicts behind wrong paths
     - ``return_wrong_path``: 48 rounds of chains 6 to 21 levels deep whose branches choose at random between returning, calling a leaf, calling three levels deep and calling two chains of two, with at most 26 entries live
     - 0
   * - runahead prefetch
     - ``runahead_prefetch``: ``runahead_64`` counting the lines sent in runahead that loads and stores outside runahead then use, largest number in one episode; ``runahead_gather`` the same for a gather whose addresses come from an index array in the D-cache, so runahead must use the data of its own loads
     - at least 4
   * - native micro-ops per cycle
     - ``native_loop_a0`` to ``_a7``: 400 iterations of sixteen bundles of independent loads, ALU operations, multiplies and FP operations (fifteen of them seven-slot), the loop head after 0 to 7 words of padding
     - at least 6.0
   * - lookup-hit bubbles
     - ``native_lookup``: 300 calls of a translated two-bundle routine
     - at most 2
   * - native runahead misses
     - ``runahead_native_64`` and ``runahead_native_4k``: the same sum translated into a native loop with a commit point each iteration; only episodes that start while ``csr_cfg.native_mode`` is set count
     - at least 4
   * - native runahead misses, load read in its own bundle
     - ``runahead_native_same_bundle``: a sum over 256 lines 64 bytes apart whose native loop holds the load in LS0, the add of its value in ALU0 and the address step in ALU1 of one bundle, with a commit point each iteration; ``runahead_native_same_bundle_copy``: a copy loop whose LS1 store takes its data from the LS0 load of its bundle. Such a bundle holds in E4 or E5 on its miss and starts runahead from there. ``runahead_native_next_bundle`` runs the sum with the add one bundle after the load. The first two are part of ``make runahead-figure``
     - at least 4
   * - native runahead misses, held bundle
     - ``runahead_entry_fma``, ``runahead_entry_store``, ``runahead_entry_two_misses`` and ``runahead_entry_younger_miss``: a strided sum, copy and two pairs of sums whose native loops read the missing load in its own bundle by an FMA, by store data, by an ALU behind a second miss and with a younger miss one bundle behind (section "Runahead from a held bundle"), measured by ``make runahead-entry-figure``
     - at least 4
   * - prefetch figure
     - ``pf_figure_base``, ``_prefetch``, ``_runahead`` and ``_both``: a sum over 512 lines 64 bytes apart that all miss, 150-cycle memory, the prefetcher (distance 4, four MSHRs) and runahead off and on; cycles per iteration, demand loads that waited for a refill, and the prefetch counters
     - none; with the prefetcher on, at least one line it brought in must be used by a demand load

Every block in the branch loops holds two instructions, one decode cycle, so
fetch rather than decode sets the pace and a fetch bubble shows up in the cycle
count. Longer blocks would hide the bubbles behind the fetch queue.

The monitor counts guest instructions, cycles and taken transfers between the
retirement of ``window_begin`` and of ``window_end``. A transfer is counted as
taken when a bundle's PC is not the ``pc_next`` of the bundle before it. Bubbles
per branch are the cycles beyond two instructions a cycle, divided by the taken
transfers. For runahead, the bench counts data refills (read IDs 2 to 9)
outstanding at the memory model while ``runahead_ctrl.active`` is set, and
reports the largest number in one episode. That number also holds misses sent
before runahead started, so the prefetch figure counts only lines sent while
runahead is active that a load or store later uses outside runahead. The branch
monitor counts resolutions on ``int_bpu_update`` while the window is open and
names the first mispredicts of each kind. These figures are sized from the
specification and the program: a 4-way BTB set holds four transfers, a nesting
within the return stack leaves no return to mispredict once the returns are
trained, and an independent instruction pairs with the JALR after it.

Running
-------

The make fragment ``dv/tests.mk`` is included by the project Makefile and runs
the simulator only through the macros in ``tools/``.

.. list-table::
   :header-rows: 1

   * - Target
     - Does
   * - ``test-top``
     - every test above; each prints ``TEST PASSED`` or ``TEST FAILED`` and its name
   * - ``ipc``
     - the IPC and branch bubble figures, and the IPC with the prefetcher on
   * - ``runahead-figure``
     - the runahead figure at both strides, in guest and in native mode, without and with the prefetcher
   * - ``native-figure``
     - the micro-ops per cycle at the eight alignments, without and with the prefetcher
   * - ``lookup-figure``
     - the lookup-hit bubbles, also with the prefetcher on
   * - ``prefetch-figure``
     - the four runs of the prefetch figure and their table
   * - ``exit-btb-empty-figure``
     - the exit bubbles with the fetch queue empty (row D1)
   * - ``runahead-entry-figure``
     - the native runahead figure of the four held-bundle loops, one log line each
   * - ``test-native``
     - the native tests alone
   * - ``spike-logs``
     - builds the programs and Spike logs only
   * - ``mem-selftest``
     - the memory model self-test
   * - ``compare-selftest``
     - the comparison self-test

Outputs go to ``build/top`` (``TOP_BUILD``): programs, images and Spike logs in
``prog/``, and per test the simulation log, commit log and verdict in ``run/``.
Tests are independent, so ``make -j8 test-top`` runs them in parallel. The
Python scripts need Python 3 and the ``spike`` package, and Spike needs
``dtc`` from Debian's ``device-tree-compiler``.

What is run and what is not
---------------------------

``test-top`` runs every test above in the simulator with the design's bound
checkers, so their assertions are on. The bench and the memory model self-test
also build and run in Verilator. The coverage run uses the bench there for
every test that simulates the core, guest and native (see Coverage), and the
cover points are collected only there, because the simulator counts no
coverage.

The native tests cover native bundles, commit and rollback, the
translation lookup and firmware context. Not covered at the top level yet by
them: a page fault in firmware context (row 8 is tested with an illegal bundle
and an access fault). The alias, code-modification, profiling and
runahead feature tests use the same bench.

Reset in mid-traffic is run once, at one cycle. Holds are injected only
through memory: missing loads placed at random among the cases of
``late_read_hold``, with random latency and backpressure. Holds that start
inside the issue unit at a random cycle are not in the suite, because the top
level can only hold the pipeline through memory and the issue unit has no
testbench of its own.

Stride prefetcher runs
^^^^^^^^^^^^^^^^^^^^^^

Every ``pf_`` test above was run in the simulator on the RTL with the
prefetcher, and all pass. ``make ipc``, ``native-figure``, ``lookup-figure``,
``runahead-figure`` and ``prefetch-figure`` were run on it, and the four
targets hold with the prefetcher on as without it. The six mutant rows of the
prefetcher (M32 to M37) were run against their tests, and all six are killed,
M33 by ``pf_check_cost``. The coverage model ran with the
prefetcher's tests included (section "Coverage").

These were not run: a prefetch that waits for a writeback's response when
the range is written (row 26 is tested with the read in flight), a counter
write in the very cycle whose events it loses (row 27), the dense stream of
row 25 in a native runahead episode, and any test of the prefetcher in S-mode
or U-mode under translation, where requests use the physical page of the
training load. The netlist runs were not repeated.

Lookup refill queue runs
^^^^^^^^^^^^^^^^^^^^^^^^

The distance check of ``late_read_rewrite_native`` failed on the RTL with the
queue: with two warm-up calls of each routine, no case of ``mul`` and
``fcvtld`` read the IS port, and none of ``fcvtdl`` the E3 port, while its
producer sat in the write register. With four warm-up calls, the count used
before the run-time cut of the suite, every pair is met again, so the test
now makes four. We did not trace which change of lookup timing moved the
checked round.

On the RTL with the eight-slot refill queue we ran, in the simulator with the
bound checkers, the four ``lookup_queue_`` tests and every test whose name
contains ``lookup``, ``tlc``, ``native_fetch``, ``exit_`` or ``codemod``
(``codemod_guest``, ``codemod_native``, ``exit_call_site``,
``exit_handover``, ``exit_handover_irq``, ``exit_stale_jal``,
``exit_to_guest``, ``exit_to_native``, ``exit_to_native_btb``,
``exit_to_native_btb_empty``, ``native_fetch_invalidate``,
``native_fetch_lookup_error``, ``native_fetch_refill``, ``native_lookup``,
``pf_native_lookup``, ``runahead_lookup_guest``, ``uint_exit_commit``), and
``test-unit-fetch``, and as a sample of the rest ``hello``, ``native_basic``,
``native_random_1``, ``native_random_irq_1``, ``reset_traffic``,
``axi_error``, ``native_loop_a0``, ``ipc``, ``runahead_native_64``,
``tcprot_native``, ``native_firmware``, ``alias_throughput``,
``return_native`` and ``native_image_selftest``. All pass, ``make
lookup-figure`` gives 2.00 bubbles with the prefetcher off and on, and ``make
lint`` and ``make elab`` are clean. The F1 hold for a waiting result was taken
only in the refill bench (891 held cycles), never in a top-level test.

These were not run on it: the rest of ``make test``, ``make coverage``, so the
refill checker's cover points have not been collected, ``make mutants``,
``make formal`` (no proof covers the queue), and the synthesis, layout,
equivalence and netlist runs. The 400 MHz clock of ``lod_fetch`` rests on the
structure (a registered miss, an eight-entry compare of flops in a cycle of
its own, and one more flop input on the F1 fire) and was not timed. The
lookup tests and the refill bench were written with the RTL in view, so they
are not an independent check.

Runs after the replay rule and the FPU register change
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The replay rule of the prefetcher was checked by ``make lint``, ``make elab``,
``make formal-lsu_prefetch`` (proved by k-induction), every test whose name
starts with ``pf_`` (62, the four new ones included, all pass),
``make prefetch-figure``, ``make runahead-figure``, and ``make
TOP_BUILD=build/top_prefetch PREFETCH=0x441 runahead-figure``. Every runahead
figure holds at 8 refills in one episode. In the prefetch figure the row with
both features on moved from 28.9 to 29.2 cycles per iteration, with 124
demand misses instead of 108 and 335 prefetched lines used instead of 319.
``pf_runahead_chase`` has 5 used lines in one episode and
``pf_runahead_chase_cold`` 4. The four rows that were listed above as not run
(rows 25 and 26, and S-mode and U-mode under translation) now have tests.
The lost cycle of row 27 still has none.

The FPU without constant or duplicated register bits was checked by ``make
lint``, ``make elab``, ``make test-unit-fpu`` (three seeds of 15,000 random
cases against SoftFloat, the directed corners in the first), and ``fp``,
``random_1`` to ``_4``, ``random_1_random_start``, ``native_basic``,
``native_random_1`` to ``_4`` and ``native_random_irq_1`` and ``_2`` at the
top level, all of which pass, and by ``make pnr-fpu``, which meets every
figure at both corners, and ``make equiv-fpu`` on the routed netlist, which
proves it in ``replace`` and in ``reset`` mode (synthesis notes, sections
"Layout" and "Equivalence with the RTL").

These were not run after the two changes: ``make test`` as a whole, ``make
coverage``, ``make mutants``, ``make synth`` of the full core, the layout and
equivalence of the load/store unit, and ``make gate``.

Runs of release 1.0
^^^^^^^^^^^^^^^^^^^

Release 1.0 was checked by these runs on its RTL. CI ran lint, elab, the
formal proofs, every test of the suite with the bound checkers, coverage over
every test that runs the core, and the 30 mutants with the equivalence proofs
of the four rows marked equivalent. Outside CI we ran ``make synth`` on the
full core, ``make pnr`` on each of the twelve units, ``make equiv`` on each
routed unit netlist, and ``make gate`` on the full-core netlist. Their results
are in the README and in the synthesis notes. The two known failures of the
suite are ``exit_to_guest`` (a missed figure) and mutant M31 (the one waived
row).

These were not run for the release:

* a layout of the whole core, or of the units joined, so the paths between
  units are timed only by the synthesis estimate of the full core;
* a DRC or LVS deck beyond the router's own DRC, and any extraction beyond the
  flow's own;
* simulation of a routed netlist, and any netlist simulation with timing
  (the netlist runs have no delays);
* a page fault in firmware context, random hold injection inside the
  pipeline, and reset in mid-traffic at more than one cycle (see above);
* a test that separates two from three bubbles on an EXIT into another
  translation that only the BTB predicts (design review row D1), because the
  fetch queue hides the bubbles in the loop of ``exit_to_native_btb``.

Runs after the decoder hand-over change
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The change that starts the guest decoder behind a predicted EXIT (row D2) was
checked by ``make lint``, ``make elab`` and ``make test``, in which all 142
top-level tests and figures and the 13 unit testbench runs passed, and by
``make pnr-gdec``, ``make pnr-ndec`` and ``make equiv-gdec`` and
``make equiv-ndec`` on the two routed netlists. The native decoder bench
needed one fix of its own, because its reference took a header at an address
not 4-byte aligned as an illegal bundle even when the header's block faults,
which the native code contract orders the other way. A changed random stream
showed it.

These were not run again after the change: ``make coverage``, ``make
mutants`` and ``make mutants-prove`` (rows M01, M12, M15, M27 and M30 lie in
the two decoders, and the proof of M15 covers ``lod_gdec``), ``make formal``,
``make synth`` of the full core, ``make gate``, and the layout and
equivalence runs of the other units. No test measures the BTB-only exit to
guest code that the exit table of the microarchitecture description puts at
one bubble.

Runs of the merged tree
^^^^^^^^^^^^^^^^^^^^^^^

The late register read, the decoder hand-over, the stride prefetcher and the
FPU operand and page walker changes were merged into one tree and checked
together. On that tree ``make test`` passed every result but the two known
failures of ``runahead_native_same_bundle``, and ``make synth`` and ``make
gate`` gave the figures in the synthesis notes and under "Netlist
simulation". One run of ``bash .ci/run`` on a clean clone of it, with
``CI=true`` and an empty ``HOME``, on a host shared with other jobs, took
2,623 s of wall time (16,788 s of user CPU time), of which the test step took
1,279 s, coverage 1,261 s beside the mutants, the coverage build 1,209 s and
the formal proofs 596 s. It ended with 269 passed and 2 failed:

* mutant M29 reached its time limit of 138 s with no verdict, because the
  mutant prints an error in every cycle and the host was loaded. Run again
  alone it was killed by ``memcpy`` in about two minutes, and the floor of the
  time limit is now 600 s;
* coverage stopped at the cover point ``c_drop_range_alloc`` of the prefetch
  checker, which no test of that clone reached. ``pf_drop_late``, added after
  the clone, hits it three times in the coverage model of the same RTL.

Coverage in that run was 98.4 % of lines and 97.4 % of branches over 223
runs, and every line and branch arm that the changes added ran. After the
clone the tree gained ``pf_check_cost`` (which kills M33), ``pf_drop_late``,
the proof of M38 and documents. Those two tests, ``pf_held_check``, the
mutants M29, M33 and M38, the proof of M38, ``make lint`` and ``make elab``
were run on the final tree and pass, and no RTL or testbench file changed
after the clone. A whole ``.ci/run`` of the final tree was not run before it
was merged, and CI then passed on it (section "Run time").

Runs of the tree with runahead entry from a held bundle
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Runahead entry from a held bundle, the return probe, the lookup refill queue,
the prefetcher's replay rule, the FPU without constant register bits and the
vector modules were merged into one tree. The first run of ``bash .ci/run`` on
a clean clone of it, with ``CI=true`` and an empty ``HOME``, on a host shared
with layout runs, took 1,800 s of wall time and ended with 312 passed and 1
failed: the distance check of ``late_read_rewrite_native`` (section "Lookup
refill queue runs"). With four warm-up calls in that test, a second run on a
clean clone took 1,666 s of wall time (10,614 s of user CPU time), of which
the test step took 1,023 s and coverage 1,475 s beside it, and ended with 316
passed and 0 failed, the waived mutant M31 reported as a known failure.
Coverage was 98.4 % of lines and 97.4 % of branches over 250 runs. After that
clone only documents changed.

Runs of the tree with the device read, alias check and boot address changes
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The device read kept under interrupts and paired traps, the alias fault of
the LS0 checking store beside LS1, the single boot address register and the
``vsetvli x0, x0`` rule were merged into one tree with their tests. One run of
``bash .ci/run`` on a clean clone of it, with ``CI=true`` and an empty
``HOME``, on a host shared with netlist proofs at its start, took 2,682 s of
wall time (18,353 s of user CPU time), of which the test step took 1,595 s and
coverage 2,316 s beside it, and ended with 330 passed and 0 failed, the waived
mutant M31 reported as a known failure. All 262 top-level results and 27 unit
testbench runs passed, and every figure met its target with the values of the
README. The prefetch figure, which has no target, moved with runahead on:
32.3 cycles per iteration and 2 demand misses with the prefetcher off (32.1
and 1 before), and 29.1 cycles, 113 misses and 320 prefetches used with it on
(29.2, 124 and 335 before). Coverage was 98.5 % of lines and 97.5 % of
branches over 263 runs. Three lines and one branch arm that were added since
the release did not run: the filter in ``lod_issue_wr`` that drops the older
of two writes of one register in a bundle. No run of this clone reached it,
where the runs of "Runs of the merged tree" did, and the cause was not
traced. After that clone only documents changed.

Runs of the tree with the device loads of native bundles
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The ``LS0`` device read of a native bundle that waits for its ``LS1`` load,
the illegal bundle with device loads in both pipes, the firmware device tests
and the random firmware streams were merged into one tree. One run of
``bash .ci/run`` on a clean clone of it, with ``CI=true`` and an empty
``HOME``, took 1,533 s of wall time (11,419 s of user CPU time), of which the
test step took 828 s and coverage 1,374 s beside it, and ended with 339 passed
and 0 failed. Four known failures were reported and not counted: the waived
mutant M31 and ``device_firmware_random_1`` to ``_3``, which stopped at a firmware
bundle that reads its own device load. The other 271
top-level results passed, and every figure met its target with the values of
the README, the prefetch figure included. Coverage was 98.5 % of lines and
97.5 % of branches over 275 runs, the three known failures among them. The
three lines and one branch arm of the ``lod_issue_wr`` filter again did not
run, and every other line and arm added since the release did, the new ones
of ``lod_lsu_pending`` and ``lod_lsu_pipe`` included. After that clone only
documents changed.

Runs of the tree with the early device read
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The device read that goes out once its bundle is the oldest in flight in E4 to
W, the layout and proofs of the load/store unit, the consumer tests of firmware
bundles, the consumer mode of the random firmware streams, the ordering tests
with the device's access log and the guest tests of reads sent from E4 were
merged into one tree. One run of ``bash .ci/run`` on a clean clone of it, with
``CI=true`` and an empty ``HOME``, took 1,423 s of wall time (10,736 s of user
CPU time), of which the test step took 669 s and coverage 1,269 s beside it,
and ended with 355 passed and 0 failed. One known failure was reported and not
counted, the waived mutant M31. All 287 top-level results passed, and every
figure met its target with the values of the README. Coverage was 98.5 % of
lines and 97.5 % of branches over 288 runs, none of them failed. Of the lines
and branch arms added since the release, all ran but the three lines and one
arm of the ``lod_issue_wr`` filter and one line and one arm of
``lod_lsu_pending``: the drop of a device answer whose bundle is killed while
its read is out. No test reaches it, because a bundle whose read has gone out
leads the pipe and is not killed before W (``a_device_read_bundle_kept``), and
commit decides on a W bundle only once its loads have returned. A run of every
top-level test on the RTL before this change, with a message on that line,
never printed it either. After that clone only documents changed.

Runs after the return probe
^^^^^^^^^^^^^^^^^^^^^^^^^^^

The return probe of fetch (design review row D1) was checked by ``make lint``,
``make elab``, the unit testbench runs ``unit-bpu-profile``, ``unit-bpu-ras``
and ``unit-fetch-itlb``, and 130 top-level results: all 117 tests of the
native lists in ``dv/tests.mk`` (``NATIVE_SPIKE_TESTS``,
``NATIVE_SELF_TESTS`` and ``NATIVE_FIGURE_TESTS``, ``exit_probe_stale`` and
``exit_probe_remap`` included), every other test whose name starts with
``return_``, ``native_fetch``, ``btb`` or ``branch_``, and the results of
``make ipc``. All passed but the two known failures,
``runahead_native_same_bundle`` and ``_copy``, which still have no native
episode. In guest mode the probe reads nothing and fetch takes the same
addresses as before. The figures before and after the change:

================================================  ==========================  ======  =====
Figure                                            Make target                 Before  After
================================================  ==========================  ======  =====
EXIT into a translation, next-fetch hit           ``exit-native-figure``      1.00    1.00
EXIT into a translation, BTB only                 ``exit-btb-figure``         1.50    0.00
EXIT into a translation, BTB only, queue empty    ``exit-btb-empty-figure``   3.00    1.00
``EXIT x1`` back to guest code                    ``exit-guest-figure``       0.00    0.00
lookup hit, without and with the prefetcher       ``lookup-figure``           2.00    2.00
guest IPC, without and with the prefetcher        ``ipc``                     1.99    1.99
taken branch, next-fetch hit and BTB only         ``ipc``                     0.05,   0.05,
                                                                              1.03    1.03
micro-ops per cycle, every alignment, both        ``native-figure``           6.58    6.58
================================================  ==========================  ======  =====

``make synth-bpu``, ``make synth-fetch`` and ``make synth`` were run with two
threads on this tree and on the tree before it. The predictor's estimate went
from 24 to 10 ps and its netlist slack from -43 to -44 ps, and fetch went from
33 to 23 ps and from -131 to -141 ps. The predictor's second worst path now
runs from the return stack's top pointer through the probe compare to
``bpu_fetch_pred`` (18 ps). The full core grew from 801,543 to 808,095 cells
and from 127,781 to 127,926 flops, and its estimate went from 57 to 54 ps,
with its three worst paths in the issue unit and the commit timer as before.
Its netlist slack went from -374 to -412 ps, at a load/store unit endpoint
that the change does not touch.

``make gate-native`` passed on the netlist of that full-core run (36,169
cycles, none with an unknown control output), and so did the same netlist
run of ``exit_probe_stale`` (15,966 cycles, none unknown either, run as
``make gate-exit_probe_stale`` with the test added to ``GATE_TESTS`` on the
command line).

The mutant rows of fetch and of the predictor that have a test (M03, M11,
M18, M19 and M22) were run with ``make mutants MUTANT_FLAGS="--ids ..."`` and
all five were killed. These were not run after the change: ``make test`` as a
whole, the other mutant rows and the proofs of ``make mutants-prove``, ``make
coverage``, ``make formal``, the netlist run of ``hello``, and the layout and
equivalence runs.

Continuous integration
----------------------

``bash .ci/run`` is the check that every change must pass. It installs the
cross compiler, Spike and softfloatpy, then runs lint, the design check, the
tests, coverage, the mutants with the proofs of the rows marked equivalent,
and the formal proofs. Jobs that need nothing from each other overlap:

#. The formal proofs, the mutant proofs and the build of the coverage models
   start in the background right after the install.
#. Lint and the design check run, and then every program that the tests load
   is built once (``make coverage-programs``).
#. The tests run. The coverage runs start beside them as soon as the coverage
   models are built. The two make calls read the same programs, which is why
   these are built first, and write nothing in common.
#. The mutants run once the tests are done, and the run then waits for
   coverage and the proofs.

The mutant proofs and the build of the coverage models run at normal
priority and everything else at a lower one. A proof must close within its
wall-clock budget, and the coverage runs wait for their models. Each job
writes its wall time and its user and system CPU time, children included, to
``build/ci/NAME.time``, and the run ends with all of them and with the CPU
time of the whole run.

Simulator runs
^^^^^^^^^^^^^^

Most of a run is simulator runs: 237 results in ``make test``, 217 of them
from runs of the core, and for the mutants one run per row and three unit
baselines. Every run gets one simulator
thread, because the parallel make jobs already fill the cores. With its
default threads ``vm`` took 66 s of CPU time and ``native_basic`` 55 s,
against 56 s and 39 s with one thread, with identical commit logs (measured
before the start-up change below).

The core runs of ``make test`` share the simulator's compile cache. Three
short runs (``sort``, ``vm`` and ``native_basic``) fill one cache folder one
after another, and then every core run reads it through hard links of its
own, so no run can spoil it for the others. Each run also keeps to one
compiled form whatever the load of the host. Without that, the simulator
gave up the compiled code of a cache folder under load, and every later run
of that folder compiled again. The details are in ``tools/README.rst``. The
simulator compiles again when the sources differ from what the cache holds,
so a changed design never runs from a stale compile. The mutant trees and
the netlist runs compile their design once and have no cache.

Run time
^^^^^^^^

On the tree before the changes of this section (commit ``9742cf3``) CI passed
in 3,307 s. A run of ``.ci/run`` on a clean clone of that tree, on the same
kind of host (eight cores) with nothing else running, took 3,059 s and ended
with 275 passed and 0 failed. The tests and the coverage runs took most of
it, one after the other. The same run on the tree with the changes took
2,390 s and ended with 276 passed and 0 failed (the programs are now a step of
their own), with every test, mutant, proof and coverage run of the run before
and the same coverage (98.4 % of lines and 97.4 % of branches over 225 runs).
An earlier run of the changes failed ``late_read_distance_native_cover``,
because its coverage run, now beside the test, wrote the W trace file that the
distance check was reading. The coverage runs now write their traces to their
own folder. The aim of half an hour is not met on this host.

.. list-table::
   :header-rows: 1

   * - Job
     - Before, wall
     - Before, CPU
     - After, wall
     - After, CPU
   * - ``lint``
     - 36 s
     - 52 s
     - 75 s
     - 60 s
   * - ``elab``
     - 3 s
     - 2 s
     - 3 s
     - 3 s
   * - programs
     - part of ``test``
     - part of ``test``
     - 142 s
     - 212 s
   * - ``test``
     - 1,563 s
     - 10,376 s
     - 1,334 s
     - 6,769 s
   * - coverage build
     - 1,286 s
     - 1,018 s
     - 395 s
     - 1,135 s
   * - coverage runs
     - 1,430 s
     - 6,887 s
     - 1,991 s
     - 6,265 s
   * - mutants
     - 424 s
     - 2,625 s
     - 364 s
     - 2,233 s
   * - formal proofs
     - 369 s
     - 221 s
     - 367 s
     - 242 s
   * - mutant proof M16
     - 634 s
     - 628 s
     - 788 s
     - 748 s
   * - mutant proofs M15, M17 and M38, each
     - 57 to 133 s
     - 79 to 128 s
     - 66 to 181 s
     - 86 to 160 s
   * - whole run
     - 3,059 s
     - 22,130 s
     - 2,390 s
     - 18,006 s

CPU time is user and system time, children included. The jobs overlap, so
the wall times do not add up to the run's. What changed:

* **Compile cache.** In the run before, seven of the eight cache folders of
  the test step were given up by the simulator within the first ten minutes,
  and a run of ``crc`` from such a folder took about 60 s of CPU time against
  7 s from a filled one. The warm folder, the private links and the one
  compiled form (above) took the test step from 10,376 s to 6,769 s of CPU
  time. A run in which the core runs read and extended the warm folder
  itself, without links of their own, took the test step to 5,050 s, but in
  another run of that scheme a core run gave the folder up seven minutes into
  the test step, and every later run compiled again. With the links each run
  compiles what the warm folder lacks and keeps none of it, which costs the
  difference.
* **Mutant baselines.** A top-level test that ``make test`` has passed on the
  same sources is not run again as a baseline. The runner takes the result
  when ``make -q`` finds it current and its last line passes, and takes the
  time limit from the run's wall time, which each top-level run now writes to
  ``NAME.seconds``. The mutant trees start from hard links to the programs of
  that build. Only the three unit targets (``test-unit-fpu``,
  ``test-unit-ndec`` and ``unit-fetch-itlb``) still get a baseline run, where
  21 baselines ran before.
* **Coverage models.** The generated files are compiled one by one instead
  of joined into one file per build job, and the build runs at normal
  priority, so it took 395 s instead of 1,286 s. The coverage runs start when
  the models are built, beside the tests, instead of after them.
* **Shorter tests.** Eight tests with large zero arrays (page tables, frames
  and prefetch arrays) now place them in the image, so the start-up code no
  longer clears them one store at a time, each line a refill from slow
  memory. ``walk_handover`` runs 5 rounds instead of 8 (``c_walk_handover``
  4 times instead of 7), and ``late_read_rewrite_native`` calls each routine
  twice before its checked round instead of four times, because the third
  and fourth calls took the same cycles as the second. Each cut was checked
  in the coverage model against the test's earlier coverage file. No cover
  point, line or branch that the suite reached before is lost, but the
  points that a test reached only while its start-up cleared memory (dirty
  evictions and write-backs, mostly) are now reached only by other tests.
  Line 504 of ``lod_lsu_fill.sv`` (a probe that meets a dirty line while the
  write-back path is busy) is now reached only by ``sfence_walk`` and
  ``pte_store_walk``.

.. list-table::
   :header-rows: 1

   * - Test
     - Cycles before
     - Cycles after
   * - ``sfence_walk``
     - 731,587
     - 92,107
   * - ``pte_store_walk``
     - 603,024
     - 54,321
   * - ``walk_handover``
     - 1,065,547
     - 391,881
   * - ``synonym``
     - 663,194
     - 374,171
   * - ``late_read_rewrite_native``
     - 595,085
     - 471,034
   * - ``walk_asid_restart``
     - 362,540
     - 103,964
   * - ``pf_model_synonym``
     - 271,729
     - 40,712
   * - ``pf_smoke``
     - 220,826
     - 158,734
   * - ``vm``
     - 131,982
     - 16,241

Not done: the same placement for tests whose start-up clear is estimated at
under 100,000 cycles (``pf_join_error``, ``reset_traffic`` and
``codemod_guest`` are the largest), a faster optimization level for the
coverage model, whose run and build times were not measured against each
other, and rounds of the other long tests, which sweep a timing, a position
or a cause, or measure a figure over their rounds. ``late_read_distance_native``
with two warm-up calls and ``synonym`` with one pass were tried and each lost
coverage points, so both stay as they were.

Netlist simulation
------------------

The full-core netlist that ``make synth`` writes runs two top-level tests in
the simulator: ``hello`` in guest mode and ``native_basic`` in native mode.
Each uses the same program, the same comparison with Spike and the same pass
line as its RTL run, because the gate targets call the RTL rule with another
design list. Synthesis keeps every unit as a module under its RTL instance
name, and its ports become flat vectors with the same names and widths. The
commit, store and branch monitors therefore bind to the netlist as they bind to
the RTL, and the native reference model runs beside the commit log as usual.

The cells are the platform's RVT Verilog models, with its empty modules for
the physical-only cells, run without their specify blocks. The macros are our
models in ``syn/models/`` (Synthesis and timing, section "Simulation models").
Nothing is filled at the start. Every flop and every macro word begins
unknown, so the netlist reaches a known state only through its reset.

Unknown-value check
^^^^^^^^^^^^^^^^^^^

``lod_gate_monitor`` is bound into the bench for the netlist runs. It samples
the core's AXI outputs on every falling clock edge, from the first cycle after
the release of reset to the end of the run, when the zero-delay netlist has
settled. An unknown bit on a checked output raises ``$error``, so the
simulator exits with status 1 and the test fails, and the run still goes on to
its end. The monitor then prints, for every output that was ever unknown, the
first cycle and the number of cycles.

.. list-table::
   :header-rows: 1

   * - Outputs
     - Checked
   * - ``axi_awvalid``, ``axi_wvalid``, ``axi_arvalid``, ``axi_bready``, ``axi_rready``
     - every cycle
   * - ``axi_awid``, ``axi_awlen``, ``axi_awsize``, ``axi_awburst``, ``axi_awlock``, ``axi_awcache``, ``axi_awprot`` and the same signals of AR
     - every cycle
   * - ``axi_wstrb``, ``axi_wlast``
     - every cycle
   * - ``axi_awaddr``, ``axi_araddr``
     - while the channel's valid is high

Write data is not checked, because it is data and not control.

What runs at gate level
^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Part of the bench
     - In the netlist run
   * - commit monitor, native reference model
     - runs: commit log against Spike, native commits and bundles as in the RTL run
   * - store monitor
     - runs: the store log against Spike's stores in commit order
   * - branch monitor
     - runs (it only reports)
   * - drain monitor, D-cache monitor
     - left out: ``lod_lsu_sb`` and ``lod_lsu_arrays`` are merged into ``lod_lsu`` and have no module to bind to
   * - store scoreboard
     - drain, D-cache row and bus write checks off (``drain_checked`` cleared by ``lod_gate_monitor``), because they are fed by the two monitors above
   * - memory model protocol assertions, lock assertion, hang and time-out checks
     - run, since they read only the AXI ports
   * - bound checkers ``lod_axi_checker`` (in ``lod_core``), ``lod_biu_checker``, ``lod_gdec_checker``, ``lod_int_checker``, ``lod_ndec_checker``, ``lod_runahead_checker``
     - run: each reads only the ports of its unit (list ``dv/gate/checkers.f``)
   * - the other bound checkers (bpu, commit, core, fetch, fetch queue, fetch refill, FPU, issue, LSU, LSU prefetch, MMU) and the formal checkers
     - left out: they read signals inside the units, which the netlist does not keep
   * - unknown-value check
     - runs, in the netlist runs only

Running
^^^^^^^

The targets run outside CI and need the netlist of ``make synth`` in
``build/syn/core``. Results go to ``build/gate/run``: per test the log, the
commit and store logs, the verdict (``NAME.result``) and ``NAME.time`` with
the wall time and peak memory of the whole run, compilation included.

.. list-table::
   :header-rows: 1

   * - Target
     - Runs
   * - ``gate-hello``
     - ``hello``
   * - ``gate-native``
     - ``native_basic``
   * - ``gate``
     - both, then one verdict line each

Results
^^^^^^^

The figures below come from one run of ``make gate`` on the netlist of the
current RTL (830,562 cells, 129,020 flops, 128 macros), in which a device read
goes out from E4 once its bundle is the oldest in flight, with the six
checkers above and one simulator thread. The host
was shared with other jobs, and CPU time is the better guide to what a run
costs. Peak memory is that of the whole run.

.. list-table::
   :header-rows: 1

   * - Test
     - Cycles
     - Result
     - Unknown control outputs
     - Wall time
     - CPU time
     - Peak memory
   * - ``hello``
     - 9,366
     - pass: 555 stores match Spike
     - none in 9,356 cycles
     - 1 min 11 s
     - 2 min 16 s
     - 2.7 GB
   * - ``native_basic``
     - 36,282
     - pass: 6,857 guest records and 1,711 native commits match Spike
     - none in 36,272 cycles
     - 3 min 28 s
     - 4 min 35 s
     - 2.9 GB

The commit logs of both runs are equal, byte for byte, to those of the RTL
runs of the same tree. On the tree before the device read from E4 (827,273
cells, 129,013 flops), on the one before the wait for the LS1 load (817,865
cells) and on the one before the device read, alias check and boot address
changes (819,378 cells, 128,948 flops) both tests passed in the same cycles.
On an earlier RTL (801,543 cells, 127,781 flops) both passed in 9,366 and
36,179 cycles, and with the late register read alone (785,527 cells, 123,648
flops) in 9,366 and 36,493 cycles, each time with no unknown control output
and commit logs equal to the RTL runs.

The commit logs of both runs are equal, byte for byte, to those of the RTL
runs of the same tree. The release RTL's netlist (829,258 cells, 126,046
flops, 128 macros) gave the results below, on a host shared with layout and
CI jobs.

.. list-table::
   :header-rows: 1

   * - Test
     - Cycles
     - Result
     - Unknown control outputs
     - Wall time
     - CPU time
     - Peak memory
   * - ``hello``
     - 9,366
     - pass: 2,395 instructions and 555 stores match Spike
     - none in 9,356 cycles
     - 23 min 27 s
     - 2 min 52 s
     - 2.3 GB
   * - ``native_basic``
     - 36,493
     - pass: 7,160 guest records and 1,672 native commits match Spike, 10,605 bundles match the reference model
     - none in 36,483 cycles
     - 45 min 55 s
     - 7 min 10 s
     - 2.4 GB

The commit logs of both runs are equal, byte for byte, to those of the RTL
runs of the same tree. Both tests also passed in earlier runs without the
checkers and with three simulator threads, with the same logs.

The first runs, on the netlist of the previous tree, ran both programs
correctly but failed the unknown-value check. From the release of reset until
the first request on each channel, AR's ID, length, size, cache and protection
outputs and AW's ID, length, size and cache outputs were unknown, and so were
``axi_wstrb`` and ``axi_wlast`` (1,030 cycles on AR and 8,760 on AW and W in
``hello``). The RTL showed the same cycles. The cause was in the bus
interface. The payload registers of ``lod_biu_skid`` (``main_data_q`` and
``skid_data_q``), which drive AW and W, and the AR register ``ar_q`` of
``lod_biu`` had no reset, and the outputs named above come straight from them.
Both are now reset to zero, and the runs in the table come from the netlist of
that RTL.

Coverage
--------

Line and branch coverage are measured in Verilator, because the simulator
counts none. ``make -j8 coverage`` builds four models with Verilator's line
and user coverage and the design's bound checkers: the top-level bench and the
FPU, native-decoder and page walker unit benches. It then runs every
top-level test that simulates the core, guest and native alike, each with its
own image, translation, plusargs and seed, and runs the FPU and decoder benches
on the seeds of ``test-unit`` and the walker bench once. Finally it merges the
results and prints one row per unit. The fragment is
``dv/coverage/coverage.mk``, the table comes from
``dv/coverage/coverage_report.py``, and the exclusions are in
``dv/coverage/exclusions.txt``.

.. list-table::
   :header-rows: 1

   * - Runs in the coverage model
     - Count
   * - guest-mode tests and figures (``TOP_TESTS``)
     - 88
   * - native tests and figures (``NATIVE_TESTS``), with firmware, profiling,
       alias, code-modification and native runahead tests among them, and the
       prefetcher's tests that run through the native flow
     - 96
   * - FPU bench, seeds 1 to 3
     - 3
   * - native-decoder bench, seeds 1 to 4
     - 4
   * - page walker bench
     - 1

Three top-level tests of ``make test`` are not in the model, because they do
not simulate the core. ``mem_selftest`` checks the memory model alone,
``compare_selftest`` checks the comparison script on edited logs, and
``native_image_selftest`` checks the translations against the reference
decoder. The unit runs of the reference model, the alias table, the profiling
counters, the return stack and the ITLB are not in the model either.

Only the design's own files (``rtl/lod_*.sv`` without the checkers) are
counted. Verilator instruments the statements of procedural blocks and
functions. A source line is covered when a block that contains it ran in any
instance, and every arm of an ``if``, ``case`` or ``?:`` in those blocks is one
branch. Continuous assignments carry no coverage points, so the figures speak
for the procedural logic only. Note that a function called from a continuous
assignment is reported as never run (``round_up`` in ``lod_fpu_round``). We
leave such lines counted as uncovered rather than exclude them.

A random start is made with ``+verilator+rand+reset+2`` and the test's seed.
It fills every variable without a reset, the bench's included, which the
bench tolerates because it clears its own memories.

The target fails when the total line or branch coverage is below 90 %, when a
cover point of the bench was never hit, when an excluded line ran, or when any
run failed that ``dv/known_failures.txt`` does not list. A failed run still
adds its coverage, and the report names it, a listed one as a known failure.

Exclusions
^^^^^^^^^^

Only code that no input can reach is excluded. Note that a default of a
state case whose state has unnamed encodings is not excluded, because the
random start state can put the register there before reset, and the default
then runs (the page walker's state has ten named encodings of sixteen).

Verilator gives both arms of an ``if`` the line of the ``if``, so the report
excludes an arm when every line it spans is excluded. An ``if`` whose taken
arm cannot run is therefore excluded from its own line to the end of that arm,
and its other arm still counts.

.. list-table::
   :header-rows: 1

   * - File
     - Lines
     - Reason
   * - ``lod_fpu_csa_tree.sv``
     - 20 to 30
     - constant function that sizes the tree at elaboration, with no run-time code
   * - ``lod_fetch_icache.sv``
     - 380 to 382
     - default of the fill buffer state, which is reset to ``BUFFER_FREE`` and only written with its five named states
   * - ``lod_mmu.sv``
     - 175 to 177
     - arm taken on ``commit_mmu_ctrl.flush_all``, which ``lod_commit`` drives with a constant 0 (the firmware flush comes as an SFENCE with every ASID)

Results
^^^^^^^

The table was measured by ``make coverage`` on the RTL with the stride
prefetcher, with the runs listed above: 184 top-level tests (88 guest-mode
and 96 through the native flow) and 8 unit bench runs, 192 runs in all, none
of which failed.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Line %
     - Branches
     - Branch %
   * - biu
     - 68/68
     - 100.0
     - 32/32
     - 100.0
   * - bpu
     - 694/703
     - 98.7
     - 217/222
     - 97.7
   * - commit
     - 951/987
     - 96.4
     - 261/274
     - 95.3
   * - fetch
     - 550/564
     - 97.5
     - 186/196
     - 94.9
   * - fpu
     - 542/550
     - 98.5
     - 182/184
     - 98.9
   * - gdec
     - 693/704
     - 98.4
     - 157/162
     - 96.9
   * - int
     - 319/319
     - 100.0
     - 80/80
     - 100.0
   * - issue
     - 478/484
     - 98.8
     - 127/132
     - 96.2
   * - lsu
     - 1840/1861
     - 98.9
     - 512/524
     - 97.7
   * - mmu
     - 458/460
     - 99.6
     - 115/115
     - 100.0
   * - ndec
     - 468/473
     - 98.9
     - 129/130
     - 99.2
   * - ram
     - 5/5
     - 100.0
     - 4/4
     - 100.0
   * - runahead
     - 32/32
     - 100.0
     - 7/8
     - 87.5
   * - total
     - 7098/7210
     - 98.4
     - 2009/2063
     - 97.4

The report also counts the lines that the prefetcher added since release 1.0
on their own (``COVERAGE_SINCE``, taken from ``git diff``): 448 of 448 lines
and 122 of 122 branch arms ran, in the prefetcher's three files and in its
lines of ``lod_lsu``, ``lod_lsu_arrays``, ``lod_lsu_fill_drive``,
``lod_lsu_miss``, ``lod_lsu_pipe``, ``lod_commit`` and ``lod_commit_dbt``. No
exclusion was added for them. The cover points of the prefetch checker
(``COVERAGE_CHECKER_COVERS``) must be hit like the bench's, and all were:
every drop reason (page, page in runahead, device, range before the queue and
at allocation, duplicate, full, cached, in flight, cleared), an issued
request, a demand load merging into a prefetch's MSHR, and an error response
on a prefetch with and without a demand access joined. The fewest hits were
the clear (1, in ``pf_drop_late``) and the range at allocation (3, the same
test), which a first run without that test missed.

Release 1.0 measured 98.3 % of 6,763 lines and 97.3 % of 1,939 branches, with
129 top-level tests and the same 8 unit runs.

The native tests and the two new walker tests raise the total from 95.7 % of
lines and 95.0 % of branches, the figures of the guest-mode tests with the FPU
and decoder benches on the same tree, to 98.1 % and 96.8 %. The walker bench
adds the rest. Apart from the walker, the largest gains are in the load/store
unit, commit and the predictor.

.. list-table::
   :header-rows: 1

   * - Runs merged
     - Lines
     - Branches
     - Page walker lines
     - Page walker branches
   * - guest-mode tests, FPU and decoder benches
     - 95.7 %
     - 95.0 %
     - 406/460
     - 101/115
   * - the same and the native tests
     - 97.7 %
     - 96.7 %
     - 421/460
     - 106/115
   * - the same and ``walk_faults``, ``walk_bus_error``
     - 98.1 %
     - 96.8 %
     - 445/460
     - 106/115
   * - every run, the walker bench included
     - 98.3 %
     - 97.3 %
     - 458/460
     - 115/115

The page walker had the lowest rows when only the guest tests and two unit
benches ran (87.7 % of lines, 87.1 % of branches). The annotated sources
showed what they missed, and the table below gives the answer to each group.
The walker bench now runs in the model, and its new cases are described under
Page walker testbench.

.. list-table::
   :header-rows: 1

   * - Missed code
     - Reachable
     - Answer
   * - fault exits of a walk: misaligned megapage and gigapage leaves, a
       pointer at level 0, a leaf, a table or a root at 2^40 or above
     - yes
     - ``walk_faults``, checked against Spike
   * - a bus error on a page-table read
     - yes
     - ``walk_bus_error``, whose expected causes come from the interface
       specification (bus errors)
   * - waits for the D-cache port, for the L2 TLB during an ASID sweep and
       for the fill port, and a walk in ``WALK_WRITE`` that meets a flush
     - yes
     - walker bench, stalling port and flush sweeps
   * - a stale walk that restarts or hands its requesters to the other walk
       in ``WALK_WRITE`` and ``WALK_FILL``
     - yes
     - walker bench, generation change over two walks of one page
   * - hand-over of a walk that turns stale in ``WALK_COMPARE``
       (``lod_mmu_walk.sv`` lines 300 and 301)
     - yes
     - not closed
   * - the arm for ``commit_mmu_ctrl.flush_all`` (``lod_mmu.sv`` 175 to 177)
     - no
     - excluded (above)

The hand-over in ``WALK_COMPARE`` needs a flush or a new generation in the
very cycle that the second walk of a page is granted its L2 lookup, while the
first walk of that page is restarting in the same cycle. None of the sweeps of
the bench produced that pair of states, so the two lines stay counted as
missed.

Every cover point of the bench was hit except ``c_r_stalled``, which is
excluded (``cover`` lines in the exclusions file name the point and the
reason; an excluded point that is hit fails the target). The generated cover
points are reported with their index, so ``g_cover_exception[6]`` is the
seventh cause of the list under Cover points (cause 7).

Outputs
^^^^^^^

Everything goes to ``build/cov`` (``COVERAGE_BUILD``).

.. list-table::
   :header-rows: 1

   * - Output
     - Contents
   * - ``top/``, ``fpu/``, ``ndec/``, ``mmu/``
     - model, build log, and per run the log, coverage file and verdict
   * - ``merged.dat``
     - all runs merged by ``verilator_coverage --write``
   * - ``merged.info``
     - the same in lcov format
   * - ``annotate/``
     - annotated sources, where ``%000000`` marks a line that never ran
   * - ``report.txt``
     - the table, the cover points and the verdict

In the last whole CI run the coverage runs took 6,265 s of CPU time beside
the tests (section "Run time"), and the longest ones (``synonym`` and
``walk_handover``) about 5 minutes each. The longest tests are
listed in ``TOP_LONG_TESTS`` (``dv/tests.mk``) and start first, in ``make
test`` as well.
The generated files of the models are compiled one by one, and CI starts the
builds right after its install step.

Unit testbenches and the native reference model
-----------------------------------------------

Three units get a testbench of their own, the FPU, the FP lanes of the vector
unit and the native decoder, because each has a large input space that the
top-level tests reach only slowly. A fourth bench checks the native reference
model, which the top-level testbench uses once native mode runs. All four are
written from the interface specification, the microarchitecture description
and the native code contract, never from the RTL, and their expected values
come from an independent implementation: Berkeley SoftFloat for the FPU and the
vector FP lanes, and our own reference decoder for ``lod_ndec``.

FPU testbench
^^^^^^^^^^^^^

The FPU bench (``dv/unit/fpu``) plays the part of ``lod_issue``. A Python
script writes a vector file before each run, and the SystemVerilog bench reads
it with ``$fscanf``, feeds the operations through a model of the skewed
pipeline and compares every result and flag set.

Vectors
~~~~~~~

``fpu_vectors.py`` takes the result and the flags of each operation from the
``softfloatpy`` binding of SoftFloat, with tininess detected after rounding.
SoftFloat does not know the register file, so the script adds the RISC-V rules
on top.

* Every NaN result is the canonical NaN (``0x7fc00000`` or
  ``0x7ff8000000000000``), except for sign injection and moves.
* Single results are NaN-boxed, and a single operand whose upper 32 bits are not
  all ones reads as the canonical NaN. FMV.X.W takes bits 31:0 as they are.
* FMIN and FMAX return the other operand when one is a NaN, the canonical NaN
  when both are, and order ``-0`` below ``+0``. A signalling NaN sets NV.
* FCLASS returns the 10-bit mask, FMV.X.W and every 32-bit conversion result
  are sign-extended to 64 bits, and an invalid conversion returns the largest
  or smallest integer of its type (the largest for a NaN).
* FCVT from a 32-bit integer reads bits 31:0 of ``a`` and ignores the rest.

One line holds, in hex, ``op fmt src_fmt rm frm int_unsigned int_long a b c
result flags``. ``rm`` is the micro-op's ``fp.rm`` field, 7 for the dynamic
mode. ``frm`` is the value ``csr_cfg.frm`` must hold for the vector, or 8 where
it does not matter. Operations that do not round get a random ``rm``, since the
unit must ignore it.

The first seed adds about 85,000 directed vectors to its random ones.

.. list-table::
   :header-rows: 1

   * - Group
     - Vectors
   * - add, subtract, multiply, divide
     - every pair of about 50 single and 60 double corner values, in round to nearest even and one other mode
   * - square root, conversions
     - every corner value in all five rounding modes
   * - fused forms
     - every triple of a fifth of the corner values
   * - min, max, compares
     - every pair of corner values
   * - sign injection
     - a fifth of the corners against all of them
   * - halfway cases
     - ``1 + ulp/2`` on each parity of the last bit, both signs, all five modes
   * - NaN-boxing
     - single operands with four kinds of bad upper half

The corner values are both zeros, the smallest and largest subnormals, the
smallest normals, the largest normal and its neighbours, one and its
neighbours, quiet and signalling NaNs with several payloads, both infinities,
values whose products overflow or underflow, and the integer conversion limits
(``±2^31``, ``2^32``, ``±2^63``, ``2^64`` and their neighbours in double). The
random vectors pick special values, extreme exponents and exponents near the
bias more often than a uniform draw would.

Pipeline driver
~~~~~~~~~~~~~~~

The bench keeps one entry per stage from IS to W and moves it with the rules of
"Stage control": a stage loads from the stage below when it is not held, a held
stage sends a bubble upwards, and a kill empties a stage whether or not it is
held. Holds are drawn per stage and widened into the thermometer code. Kills
are either a mispredict (IS to E4 with a bundle in E5) or a flush of every
stage. A killed bundle's vectors go back into the queue, so every vector is
checked once it leaves W.

.. list-table::
   :header-rows: 1

   * - Event
     - Bench behaviour
   * - bundle reaches E4
     - its operands may be missing for a few cycles; E4 is then held and ``issue_fpu_e4.valid`` is low
   * - divide or square root in E4
     - E4 is held while ``fpu_issue_divsqrt_busy`` is set
   * - bundle in E7
     - each pipelined operation must be presented on its pipe every cycle it stays in E7
   * - ``fpu_issue_divsqrt`` pulse
     - must match the oldest operation started and not killed; a pulse with none outstanding fails
   * - divide or square root in W
     - W is held until its pulse has arrived
   * - new dynamic rounding mode
     - waits for an empty pipe, as a CSR write does

A bundle holds at most one divide or square root. The bench resets the unit
once in mid-traffic, checks that every output is idle while reset lasts, and
issues work in the first cycle after it.

.. list-table::
   :header-rows: 1

   * - Plusarg
     - Default
     - Meaning
   * - ``+vectors=FILE``
     - none
     - vector file
   * - ``+hold=N``
     - 60
     - chance per stage source and cycle of a hold, per mille
   * - ``+kill=N``
     - 4
     - chance per cycle of a kill, per mille
   * - ``+wait=N``
     - 200
     - chance that a bundle reaches E4 without its operands, per mille
   * - ``+bubble=N``
     - 100
     - chance of an empty IS slot, per mille
   * - ``+reset_at=N``
     - random
     - cycle of the reset in mid-traffic
   * - ``+trace``
     - off
     - one line per cycle with the stage control

The log ends with a table of vectors checked, wrong and missing per operation
and format.

Vector FP lanes testbench
^^^^^^^^^^^^^^^^^^^^^^^^^

The bench of the vector FP lanes (``dv/unit/vpu_fp``) drives ``lod_vpu_fp`` the
way the FPU bench drives ``lod_fpu``, with the same pipeline driver, holds,
kills and reset in mid-traffic, and with the checker bound. A bundle holds up to
two parts, one per pipe, and a divide part only goes to V0. The bench decodes
each part from its RVV fields with ``vfp_decode``, so the decode of every listed
instruction is checked too. Before the parts it also runs ``vfp_decode`` on all
8,192 combinations of funct6, funct3 (OPFVV and OPFVF), vs1 and vm, against a
table the script derives from its own instruction list: only the listed
instructions may decode, FP reductions and moves between ``f`` and vector
registers included, and the divide and masked bits must match.

``vpu_fp_vectors.py`` writes one line per part: the instruction's funct6,
funct3, vs1 and vm fields, SEW, part, half, ``frm``, the four operands, the
mask and body bits, and the expected write, destination and flags. The
expected values are built element by element from SoftFloat as the V extension
defines each instruction, with the RISC-V rules of the FPU vectors on top. The
script knows nothing of the lanes, so the operand order of the FMA forms, the
widening of single operands, the placement of compare bits and narrowed
halves, and the undisturbed inactive elements are all checked against its own
reading of the specification.

* Widening forms convert their single operands with ``f32_to_f64`` and add the
  conversion's flags, so a signalling NaN operand raises NV as the widening
  operation does.
* ``vfncvt.rod.f.f.w`` is rounded towards zero and gets its last bit set when
  the conversion is inexact, which is the definition of rounding to odd.
* ``vfrec7`` and ``vfrsqrt7`` follow the definition and the two tables of the
  specification, typed into the script. The generator of the RTL table
  computes its entries from the error bound instead, so the two are
  independent.
* The scalar of a ``.vf`` form at SEW 32 is not NaN-boxed in one part in
  twenty.
* A conversion from single to a 16-bit integer rounds to a 32-bit integer and
  then saturates a value outside the 16-bit range with NV as its only flag.
  Half of these parts take their sources from values around ``±2^15`` and
  ``2^16``.

The generator prints how many parts raise each flag; the first seed has about
1,900 parts that raise NV, 600 OF, 230 UF and 5,400 NX. Only divides and the
estimates of a zero raise DZ, so the first seed adds parts of every divide
form and both estimates with zero divisors or inputs, at both SEWs and in every
rounding mode.

The first seed adds, for every instruction at every SEW it has and in every
rounding mode, six parts with random corner operands, one with every element
active and unmasked, and one with an empty body, and then parts that walk the
estimate tables over the extreme exponents and every subnormal leading-zero
count. Every seed adds 6,000 random parts. The second seed starts ``lod_vpu_fp``
from random two-state flop values, so nothing may depend on an initial value
that reset does not set. The third seed runs with kills ten
times as often, holds more than twice as often and operands late in E4 twice
as often (``+kill=40 +hold=150 +wait=400``), so that many divide parts are
aborted while they iterate.

The bench checks each pipe part on its pipe while its bundle is in W and each
divide part as its bundle leaves W, where the bundle is held until the divide result is valid. It
prints the parts checked and wrong per instruction and SEW (32, 64 and 16), the number of
divide parts killed while the divider was busy (71, 36 and 975 on the three
seeds), and for the divide parts the cycles from E4 to the end of W per active
element (hold cycles in W
included, so it is an upper bound on the cycles per element of the
microarchitecture description). ``+vectors=FILE`` and ``+names=FILE`` name the
vector file and the instruction list, ``+decode=FILE`` the decode table; the
other plusargs are those of the FPU bench.

Native decoder testbench
^^^^^^^^^^^^^^^^^^^^^^^^

The decoder bench (``dv/unit/ndec``) acts as the fetch queue and as
``lod_issue``. It lays out a stream of bundles in memory, cuts it into 32-byte
fetch blocks, and feeds them to ``lod_ndec`` through ``fetch_dec_window`` at a
random rate, following ``ndec_fetch_consume`` as the queue would. The expected
bundles come from walking the same blocks with the reference decoder
``decode_bundle``, which is written from the native code contract alone.

Each stream starts at a random address, mostly 4-byte aligned and now and then
at an address ending in 2, and ends with 16 empty bundles. Three percent of the
bundles are built to break one rule of the contract's table of illegal bundles,
and four percent have one bit flipped, which mostly yields an illegal length or
reserved field. One stream in 16 has a fetch fault on one of its blocks. Each
stream runs either in firmware context or not, with a random ``frm`` that is
illegal one time in ten. A flipped bit can also make a legal JAL out of another
micro-op; a random stream then expects the decode redirect to that JAL's own
target and ends there.

The bench draws every random number from its own generator (splitmix64),
seeded by ``+seed``, which the make targets set to the run's seed; a run
without it fails. Every draw is a statement of its own, because the order in
which a simulator evaluates the arguments of a call or the operands of a
concatenation is not defined. One seed therefore gives the same streams in
every simulator. The simulator's own ``$urandom`` gave Verilator a different
stream from the same seed, which is how seed 4 once failed there only: that
stream held a JAL made by a flipped bit, and the bench expected no redirect in
a random stream.

.. list-table::
   :header-rows: 1

   * - Stream
     - What it checks
   * - random
     - every delivered bundle against the reference; no decode redirect
   * - predicted JAL
     - a taken block ending at a JAL bundle and a target block starting mid-block; ``pred.taken`` and target
   * - unpredicted JAL
     - a decode redirect to the JAL target
   * - prediction without transfer
     - a taken block ending at a bundle without a control transfer; a decode redirect to its ``pc_next``

A bundle is taken when ``ndec_issue_bundle.valid`` is set and neither
``issue_dec_stall`` nor ``issue_dec_flush`` is. Every field of ``bundle_t`` is
compared, and every ``uop_t`` of a valid slot is compared whole. A faulting
bundle is compared on its address, cause and ``tval``, and must have no valid
slot and no commit attribute. A bundle presented under a stall must be
presented unchanged in the next cycle. After the last expected bundle the bench
watches a few quiet cycles, then flushes and starts the next stream. Random
flushes also cut streams short. The bench resets the decoder once in
mid-traffic, with the window empty as the fetch queue shares the reset.

.. list-table::
   :header-rows: 1

   * - Plusarg
     - Default
     - Meaning
   * - ``+streams=N``
     - 400
     - number of streams
   * - ``+stall=N``
     - 250
     - chance per cycle of a stall, per mille
   * - ``+flush=N``
     - 8
     - chance per cycle of a flush, per mille
   * - ``+fetch=N``
     - 700
     - chance per cycle that fetch delivers a block
   * - ``+illegal=N``
     - 30
     - chance that a bundle breaks a rule
   * - ``+mutate=N``
     - 40
     - chance that a bundle has a flipped bit

Bundle builder
^^^^^^^^^^^^^^

``dv/model/lod_native_pkg.sv`` holds the encoding, the reference decoder and
the bundle builder, so the top-level testbench can lay out native routines with
the same code. A micro-op is built by a constructor that picks the short
immediate form when the value fits and an extension word otherwise, and
``encode_bundle`` places the micro-ops in slot order behind the header.

.. list-table::
   :header-rows: 1

   * - Function or class
     - Result
   * - ``alu_reg``, ``alu_imm``, ``pass_a``
     - ALU micro-op, register or immediate
   * - ``branch``, ``jal``
     - control transfer to a bundle index of the routine, resolved at layout
   * - ``jalr``, ``exit_to``
     - indirect jump, exit to a guest address
   * - ``md``
     - multiply or divide
   * - ``load``, ``store``
     - guest- or native-class access
   * - ``load_protected``, ``store_checking``
     - access with an alias attribute
   * - ``fp_op``, ``fp_fma``
     - FP micro-op, fused form
   * - ``csr_op``, ``firmware_op``
     - firmware operations
   * - ``bundle_of``, ``empty_bundle``
     - bundle with its commit attribute
   * - ``lod_native_routine``
     - routine at a base address
   * - ``hash_bucket``, ``lookup_entry``
     - bucket address and the two words of a lookup entry
   * - ``bitmap_byte``
     - byte of the translated-page bitmap
   * - ``lod_lookup_table``
     - bucket and bitmap contents for a set of entry points, at most four a bucket
   * - ``decode_bundle``
     - reference decoder

``lod_native_routine.layout`` gives every bundle its address. The first bundle
and every branch target must end inside their first 32-byte block, so the
layout puts empty bundles in front of one that would straddle, and then fills
in the branch offsets. For example, a loop head of seven words that would
start at offset 16 of a block gets four empty bundles in front of it and
starts the next block.

Reference model
^^^^^^^^^^^^^^^

``lod_native_model`` (``dv/model/lod_native_model.sv``) executes bundles one
at a time on 64 integer and 64 FP registers, a byte memory, the gated stores of
the current region, the 16-entry alias table and the checkpoint. It follows
the contract's same-bundle rules: loads are performed first and feed the ALU,
multiply, FP and store-data operands of their bundle, ALU results feed store
data, and addresses read the registers from before the bundle. Memory effects
happen in order, LS0 before LS1.

.. list-table::
   :header-rows: 1

   * - Event
     - Model behaviour
   * - store in native mode
     - appended to the gated stores with the region; a 33rd gated store rolls back
   * - load
     - forwards from the youngest overlapping gated store when it covers every byte, rolls back when it overlaps gated stores otherwise, and reads memory when nothing gated overlaps
   * - protected load
     - writes its alias entry
   * - checking store
     - rolls back when an entry in its mask overlaps
   * - load in LS1 over a store in LS0
     - illegal bundle, rolled back
   * - bundle with the commit attribute
     - checkpoint of registers 1 to 31, ``fcsr``, the guest PC from ``GPC`` and the next native address; gated stores written to memory; alias entries of the region cleared; ``minstret`` advanced by ``GCOUNT``
   * - illegal bundle, exception, device access, interrupt
     - rollback: registers 1 to 31 restored, gated stores and alias entries dropped, guest mode at the checkpoint guest PC
   * - device load in firmware context
     - takes the core's value, because a device register need not return what was written to it; device loads in both LS0 and LS1 make the bundle illegal at the LS1 address
   * - EXIT
     - commit, then guest mode at the exit target

In guest mode and in firmware context every bundle is a commit point. The
model assumes untranslated addresses. Its FP support covers moves, sign
injection and double arithmetic in round to nearest even without flags, and
it reports any other FP operation and every firmware operation as
``MODEL_UNSUPPORTED``, so a test that needs them compares those results
elsewhere.

The self-tests in ``dv/unit/model`` run hand-built bundles through the model.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - encoding
     - the contract's five-word example, slot order and decoded fields
   * - illegal decode
     - double write, x0 exempt, EXIT without commit, LEN too long, dynamic rounding with ``frm`` 5, firmware operations in and out of firmware context
   * - same bundle
     - load feeds ALU, address reads the old value, ALU feeds store data but not MD, load before store, store then overlapping load
   * - commit and rollback
     - gated store invisible until commit, checkpoint contents, interrupt rollback
   * - alias
     - mask and overlap, commit clears the region's entries, alias fault on the commit bundle itself
   * - forwarding
     - full forward, partial overlap rolls back
   * - store buffer full
     - 33 gated stores
   * - routine
     - loop with padding, back edge, commits and exit
   * - lookup tables
     - the contract's hash example, entry words, a full bucket, bitmap bits
   * - native exceptions
     - misaligned, device, guest-class access to the translation cache, native-class store into it
   * - firmware device
     - a device load completes in firmware context, device loads in LS0 and LS1 are illegal at LS1, a device load and a device store complete

Alias table bench
^^^^^^^^^^^^^^^^^

The alias table bench (``dv/unit/lsu``) drives ``lod_lsu_alias`` alone with a
pipeline of its own from E3 to W: random bundles of protected loads and
checking stores over four doublewords and four entries, commit points in one
bundle of six, and a rollback in one cycle of a hundred. Its model applies each
bundle's protected loads and then its checking stores in program order, and
clears the region's entries at each commit point and every entry at a rollback.
A checking store names only entries its own region has written while a commit
point is between E4 and W, where the specification leaves older entries open,
and any entry otherwise. 20,000 cycles give about 10,000 checked stores. Unlike
the other benches its model was written with the RTL in view, from the
microarchitecture description, so it is not an independent check.

Profiling counters
^^^^^^^^^^^^^^^^^^

``lod_bpu_profile_tb`` drives the hot-target and flip inputs of
``lod_bpu_profile`` directly and checks the micro-interrupt request after each
step against the counting rules of the interface specification, section
"Micro-interrupts". Its directed cases are thresholds of 1, 3 and 0xFFFF, a
threshold lowered in mid-count, a report dropped while one is pending and in
the cycle of the acknowledgment, another target taking over an entry, the
periods that count nothing (firmware context, runahead, profiling off,
threshold 0), a request kept pending while profiling is switched off, flip
intervals of 3, 1 and 0, and a hot-target and a flip report in one cycle. A
process beside the cases checks that the request never changes before its
acknowledgment. Like the alias table bench its model was written with the
RTL in view, from the specification.

Return stack bench
^^^^^^^^^^^^^^^^^^

``lod_bpu_ras_tb`` (``unit-bpu-ras``) runs ``lod_bpu_ras`` against a
program-order model. A random program of 40,000 calls, returns and branches,
nested up to 28 deep, goes through a small in-order pipeline model with fetch
in F2, resolution in program order and retirement from a four-stage queue.
Branches mispredict at random, and fetch then runs a random wrong path until
the branch resolves. Some calls are found only at decode, after fetch has run
past them, and commit flushes, rollbacks to a commit point and runahead
episodes come at random too. Every return fetched on the right path must be
predicted with the address of its own call. Like the alias table bench its
model was written with the RTL in view.

Page walker testbench
^^^^^^^^^^^^^^^^^^^^^

The walker bench (``dv/unit/mmu``) drives ``lod_mmu`` with its bound checker
in place of fetch, the load/store unit and commit. It builds Sv39 tables for
two address spaces in its own memory, answers PTE and bitmap reads after three
cycles or holds them on request, and checks every fill against the tables it
wrote. The directed cases are two walks in flight at once, bitmap bits at an
unaligned ``dbtbitmap`` (set and clear, from an L2 hit, for a DTLB request
that joins an ITLB walk), a generation change while the bitmap read is out, an
error on the bitmap read, a level-1 table and a root inside the translation
cache range, bare-mode requests beside translated ones, and a ``satp`` write
without a flush followed by a restart, once by a generation change and once by
an SFENCE.VMA, where the walk of the old ASID restarts onto the page that the
other walk holds. The last case counts the DTLB fills of the page, which must
be one.

Four sweeps follow, written to reach the waits and restarts of a walk that
the fixed cases miss. In the first the D-cache port refuses two cycles of
every three while walks and bitmap reads of two requesters overlap. In the
second a walk starts during, and beside, the sweep of an ASID flush. The third
flushes another page 1 to 40 cycles after a walk starts, and the walk must
still fill once. The last one starts two walks of one page under two ASIDs,
the second up to five cycles later or with the first one's PTE read held, and
changes the generation count 0 to 39 cycles later. Either walk may then hand
its requesters to the other, so the check is that every fill carries the
translation of its own ASID and the last one that of the new ASID.

ITLB bench
^^^^^^^^^^

``lod_fetch_itlb_tb`` (``dv/unit/fetch``) drives ``lod_fetch_itlb`` alone in
place of fetch and the MMU. It reads a set in F1, compares in F2, and answers
each walk request with a fill three cycles after the request is taken. The
cases follow the ITLB's fault record. Out of reset every page misses without a
fault, page 0 included. A fill with a page fault makes the replayed fetch of
that page fault, while other pages (page 0 among them) still miss. A redirect
(``fault_clear``) forgets the record. An access fault is recorded as one, and a
TLB flush forgets it. A good fill then hits with its own PPN.

At the top level the record cannot be seen before the first redirect, because
the first translated fetch always follows a trap return, so the reset value of
the record is checked here.

Vector integer lane testbench
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``lod_vpu_int_tb`` (``dv/unit/vpu_int``) drives both vector integer lanes,
``lod_vpu_int_pipe`` with the multiplier as V0 and without it as V1, in place
of ``lod_vpu``, with their bound checkers. Its expected values come from the
reference simulator. ``vpu_int_oracle.py`` writes one bare-metal program per
seed in which every case loads v0, the destination group v8 to v15 and the
source groups v16 to v23 and v24 to v31 with whole-register loads, sets
``vtype`` and ``vl`` with ``vsetvl`` (``vstart`` = 0, tail and mask
undisturbed), clears ``vxsat``, sets ``vxrm``, runs one instruction and
stores v8 to v15, ``vxsat``, ``vl`` and its own instruction word. Spike runs
it with ``--isa=rv64gcv_zvl128b`` and dumps the stores through its signature.
A case that traps fails the run. The script keeps the program, Spike's output
and the case file in ``build/unit/vpu_int`` and makes them again only when
it changes.

Each seed has every operand form of every instruction in the lanes' list at
every legal SEW, unmasked and masked where the form allows a mask, every
fixed-point form in all four rounding modes, and 1,500 more cases drawn at
random from the same list. LMUL is drawn per case (fractional for the forms
that allow it, up to 8, and up to 4 for widening and narrowing), and ``vl``
is 0, 1, VLMAX, or random below VLMAX, so the body bits of a part are a
prefix of its elements. Operand elements are random or one of a set of edge
values (zero, one, all ones, the signed limits and their neighbours, powers
of two and small odd multiples of them), and the divide and ``vsmul`` cases
also get forced overflows and exactly half-way products.

The script cracks every instruction into parts by the rules of the
microarchitecture description (section "Vector integer lanes"). The bench
gives each part the registers, mask and body bits it names, takes the old
destination from the group as the earlier parts left it, and waits for the
previous part of a compare or of the second half of a narrowing before it
issues the next one. Parts go to V0, or to either pipe when the operation
does not need V0, and two independent parts share a bundle at random. The
pipeline model is the one of the FPU bench: random holds from E3 to W, kills
of IS to E4 or of every stage with the killed parts issued again, W held for
a divide until its result arrives, and a divide never started while one is
outstanding. A part's result is taken as its bundle leaves E7 (or from the
divider's pulse) and written into the group when the bundle leaves W. Once per
run, at a random cycle, reset is asserted for three cycles in mid-traffic.
Both lanes must show no valid result and no busy divider during it, the parts
in flight are issued again, and the next bundle enters E4 in the first cycle
after it. At the end of a case the group and ``vxsat`` must equal Spike's. The bench also
checks that every part sets ``write`` exactly when its body is not empty, that
V1 never reports a divide, and that each divide part takes the cycles that the
microarchitecture description gives. Before the cases it decodes a list of reserved and foreign
encodings (``vadc`` with ``vm`` = 1, ``vsbc.vim``, ``vsub.vi``, ``vrsub.vv``,
``vmsgt.vv``, ``vminu.vi``, the whole-register move, ``vrgather``, the
reserved ``vs1`` values of VXUNARY0, ``vwmaccus.vv``, the FP and
configuration categories), none of which may be legal for the lane, and
``vmv.v.v``, which must be.

Lookup refill bench
^^^^^^^^^^^^^^^^^^^

``lod_fetch_refill_tb`` (``dv/unit/fetch``) drives ``lod_fetch_refill`` with
its bound checker in place of F2, the TLC and the bus for 60,000 cycles. Misses
of twelve targets with buckets of their own come in 30 % of the cycles, so
most are duplicates. Invalidates and generation steps come about once in 300
cycles each, and three resets fall in mid-traffic with a miss shown in the
first cycle after each. F1 reads the TLC in 92 % of the cycles unless the
engine holds it, AR is ready in 60 % of them, line fills on ID 0 share the
port and the R channel, and 4 % of the bucket reads carry an error on their
second beat. The bucket memory changes at every flush and every reset (an
epoch), and a bucket read returns the contents of the epoch in which its AR
was taken. Each install must be of a target missed in the current epoch and
carry that epoch's entry, so an install from a stale read fails. A held
result may not wait more than ten cycles, every error burst must be reported
once, and after 3,000 quiet cycles at the end nothing may be left in flight.
With the stale check of the head slot removed, the bench fails on its own
installs as well as through the checker, and with the F1 hold removed it
fails on the waiting time.

Vector front bench
^^^^^^^^^^^^^^^^^^

``lod_gdec_vector_tb`` (``dv/unit/vcrack``) checks ``lod_gdec_vector`` with its
bound checker. A Python script writes the cases of each seed: V instructions
drawn mostly from the assigned encodings (arithmetic, loads and stores of every
addressing mode, and set-length instructions), each with a random ``vtype``
(every SEW and LMUL, fractional ones included, with random ``vta`` and ``vma``,
and unsupported values that set ``vill``), a ``vstart`` of 0 or 1 to 127,
``VS`` Off in one case of 16, ``FS`` Off in one of 25 and a reserved ``frm`` in
one of 33. The first seed adds a directed list of 66 instructions, each at
every supported ``vtype`` and at ``vill``, with ``vstart`` 0 and 6, and once
each with ``VS`` Off, ``FS`` Off and ``frm = 5``.

Legality comes from the reference simulator. The script builds one bare-metal
program per seed that, for each case, sets ``mstatus``, runs ``vsetvl`` with
the case's ``vtype``, writes ``vstart`` and ``frm``, turns ``VS`` or ``FS`` off
when the case asks, and executes the instruction, with a trap handler that
steps over it. The program runs with ``--isa=rv64gcv_zvl128b``, and a case is
illegal when the log shows an illegal-instruction exception at its address.
The outcome is cached in ``build/unit/vcrack`` under a hash of the case list.

Before it writes the cases, the script checks the model against the worked
examples of the microarchitecture description and the native code contract
(the restarted ``vle32.v``, ``vwadd.vv`` at ``e32,m2``, ``vmslt.vv`` at ``m4``,
``vluxei64.v`` at ``e8,m1``, ``vsseg8e8.v`` and ``vsseg2e8.v`` at ``m4``),
and against the part counts of the cracking table for ``vrgather.vv`` at
``m8`` (64), ``vslideup.vx`` at ``m4`` (10) and ``vslide1down.vx`` at ``m4``
(7).

The parts of a legal instruction come from a small reference model
(``vcrack_model.py``) written from the cracking table of the microarchitecture
description and the part rules of the native code contract. The model was
written with the RTL in view, so it is not an independent check of the
cracking, only of the RTL against the tables. The model also decides legality, and the
script reports every case where it differs from the reference simulator.

The bench offers the cases back to back and takes bundles with random
backpressure (one cycle in four not ready). It compares the illegal flag of
every case with the reference, the set-length bundle, the ``vtype_write``,
``decode_stop`` and ``vstart_clear`` outputs, and for a cracked instruction
every bundle: the number of bundles, the slots used, each part's number and
field, registers and register types, the ``vm``, ``funct6``, ``funct3`` and ``vstart``
fields, ``vstart_next``, ``mid_instruction``, ``range_last``, ``defer_commit`` and
``vtype_after``. ``flush`` is asserted in one cycle of 300 at random, which
drops the case in flight, and no instruction may be taken in that cycle.
Halfway through, ``rst_n`` is asserted for one cycle in mid-traffic, the case
in flight is dropped, and the next case is offered in the first cycle after
reset.

The set-length run ``unit-vcrack-setvl`` sweeps the form that keeps ``vl``.
It offers ``vsetvli x0, x0`` from every decoder ``vtype`` (each supported SEW
and LMUL with every ``vta`` and ``vma``, and ``vill``) to every ``vtypei`` of
bits 7:0 and four with bits 10:8 set, ``vsetvl x0, x0`` from every decoder
``vtype``, and ``vsetivli x0`` from every supported ``vtype`` with the policy
bits clear and from ``vill`` to every ``vtypei`` of bits 7:0 and three above.
That is 29,186 cases. The expected ``vtype`` after each comes from the
reference simulator, which the script runs with a ``csrr vtype`` after every
case, and the script stops unless the simulator agrees on every case with the
rule of the interface specification, section "vtype and vl" (for example
``vsetvli x0, x0, e8, m2`` from ``e8,m1`` gives ``vill`` alone, and
``vsetvli x0, x0, e8, m1`` from ``e16,m2`` gives ``e8,m1``). The run takes the ``vtype`` from the simulator, not
from the cracking model, and the script reports how many cases the model
gives another one.

.. list-table::
   :header-rows: 1

   * - Run
     - Cases
     - Illegal in the reference
     - Checked illegal
     - Checked cracked (bundles)
     - Dropped
   * - ``unit-vcrack-s1``
     - 7,234
     - 4,314
     - 4,292
     - 2,642 (7,040)
     - 47
   * - ``unit-vcrack-s2``
     - 4,000
     - 2,621
     - 2,607
     - 1,120 (1,863)
     - 23
   * - ``unit-vcrack-s3``
     - 4,000
     - 2,644
     - 2,631
     - 1,100 (1,853)
     - 29

A dropped case is one that a flush or the reset removed in flight, so the bench
checks no bundle of it. The cracked cases include 381 segment accesses, 203
of them stores. The model agrees with the reference simulator on all 15,234
cases. Two changes
to the model were needed for that, and both are now in the interface
specification: a masked ``vmsbf``, ``vmsif`` or ``vmsof`` into ``v0`` is
reserved, and whole-register loads and stores are legal while ``vill`` is set.

Vector register file bench
^^^^^^^^^^^^^^^^^^^^^^^^^^

``lod_vpu_regs_tb`` (``dv/unit/vpu_regs``) drives ``lod_vpu_regs`` with its
bound checker in place of ``lod_issue`` and ``lod_commit``, and checks it
against a model written from the microarchitecture description (sections
"Register file and ports", "Bypass distances" and "Shadow copy and restore").
The model keeps the bundles of IS to W, the bundle in WR, the file as it stands
after every bundle that has left W, and the shadow copy.

Each cycle a new bundle enters IS with a probability of 85 %. It writes a
random register from each vector slot with a probability of 45 %, mostly
``v0`` to ``v7`` so that bundles depend on each other, and about two bundles
in a thousand name one register from two slots. Each of its 12 port operands and
four masks is read with a probability of 60 %. When the bundle enters IS the
model finds each operand's producer, the youngest older bundle in E1 to W
that writes the register, and takes the expected value from it or from the
model's file. A load part's result arrives in E4 and a pipe part's in E7, and
a quarter of the load parts and a fifth of the V0 parts return theirs late
instead, through ``late_result``, while their bundle is in E5 to W. The select
of an operand is the place of its producer in that cycle, so it follows the
producer through holds.

The bench holds a read stage while an operand's producer has no result
yet, holds W until every result of its bundle has arrived, and adds a random
hold of one stage in about one cycle of eight, with every younger stage held
behind it. It kills IS up to a random stage in one cycle of 50, and in one of
100 it lets the W bundle trap with a random ``write_mask`` and kills every
younger stage. Three bundles in ten are commit points, and ``copy`` follows
each of them one cycle after its W. A rollback restores at W in one cycle of
100, and in 15 % of the copy cycles, so that the copy and the restore meet.
Runahead episodes of 20 to 80 cycles begin in one cycle of 100. Results in
them are invalid with a probability of 30 %, no copy is taken, and each ends
in a restore. Reset is asserted twice in mid-traffic, and a bundle enters IS
in the first cycle after each.

In every cycle the bench checks each operand in its read stage for ``ready``
against the model and, when ready, for its data and invalid bit. It also
checks the merged view against the model's file. After a reset, or a restore
from a copy that was never taken, the model marks the registers unknown until
they are written. The run fails unless it has read from every listed stage at
each read stage, read a load held in E4 from E1, followed a write register
entry in a held read stage, and met a copy, a restore in the copy cycle, a
runahead exit, a trap, a kill, a late result, a register written from two
slots and an invalid operand. Each seed runs 20,000 cycles, and the last seed
starts from a random state of the module.

Running the tests
^^^^^^^^^^^^^^^^^

``dv/unit/unit.mk`` adds these targets to the build. Each run writes
``build/results/NAME.result`` with ``PASS`` or ``FAIL`` and its log beside it.
A run passes only when the simulator exits with status 0 and the last line of
the log is ``TEST PASSED``.

.. list-table::
   :header-rows: 1

   * - Target
     - Runs
     - Seeds
   * - ``test-unit-fpu``
     - ``unit-fpu-s1`` to ``unit-fpu-s3``
     - 1 (with the directed vectors), 2, 3
   * - ``test-unit-ndec``
     - ``unit-ndec-s1`` to ``unit-ndec-s4``
     - 1 to 4, 1,000 streams each
   * - ``test-unit-model``
     - ``unit-model``
     - 1
   * - ``test-unit-lsu``
     - ``unit-lsu-alias``
     - 1
   * - ``test-unit-bpu``
     - ``unit-bpu-profile``, ``unit-bpu-ras``
     - 1
   * - ``test-unit-mmu``
     - ``unit-mmu``
     - 1
   * - ``test-unit-fetch``
     - ``unit-fetch-itlb``, ``unit-fetch-refill``
     - 1
   * - ``test-unit-vpu-int``
     - ``unit-vpu-int-s1`` to ``unit-vpu-int-s3``
     - 1 to 3, about 3,200 cases each
   * - ``test-unit-vcrack``
     - ``unit-vcrack-s1`` to ``unit-vcrack-s3``, ``unit-vcrack-setvl``
     - 1 (with the directed cases), 2, 3, 4,000 random cases each; the set-length sweep
   * - ``test-unit-vpu-regs``
     - ``unit-vpu-regs-s1`` to ``unit-vpu-regs-s3``
     - 1, 2, 3 (from a random state), 20,000 cycles each

Each bench compiles ``lod_pkg.sv``, its unit's files and the unit's bound
checker, taken in order from ``rtl/lod_core.f`` and ``rtl/lod_checkers.f``, so
a file added to a unit joins its bench without a change here. Setting
``FPU_RTL_FILES`` or ``NDEC_RTL_FILES`` on the make command line overrides the
list. All runs together take well under a minute of CPU time, and the vector
files are written into ``build/unit/fpu``.

Readings of the specification
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Where the documents leave a choice open, the benches take the reading below.

* ``fp_req_t.rm`` carries the rounding mode in force (``frm`` resolved), and
  ``uop.fp.rm`` the field as decoded. The bench keeps ``csr_cfg.frm`` equal to
  the mode of any dynamic operation in flight and random otherwise.
* ``fpu_issue_e7`` is valid only for a pipelined FP operation in E7. Its value
  for a divide or square root in E7 is not checked.
* A ``fetch_block_t`` has a 32-byte aligned ``pc``, and byte ``i`` of the block
  is ``data[8i+7:8i]``.
* A fetch fault wins over an illegal bundle whenever the header gives a legal
  length and a byte of the bundle lies in the faulting block, except for a
  bundle whose address is not 4-byte aligned: that is illegal from its address
  alone, whatever its bytes. The native code contract does not order the two.
* The prediction delivered with a bundle that holds no control transfer but
  ends a predicted-taken block is not checked, and ``pred.meta`` of a bundle
  that straddles two blocks is checked only when it ends a taken block.
* ``commit.guest_pc_reg`` and ``commit.guest_count`` are checked only with the
  commit attribute.

What is not covered
^^^^^^^^^^^^^^^^^^^

The benches leave some behaviour to the top-level tests or to later work.

* The decoder bench never predicts a direct jump to a wrong target, and it
  checks only the address and mode of a decode redirect, not its cause or
  timing.
* Guest blocks in the window, which the native decoder must leave alone, are
  not sent.
* The reference model has no address translation, no FP flags and no FP
  operations beyond those listed above, and it does not run firmware
  operations or runahead.
* The vector register file bench makes the selects itself from the place of
  each producer, so the select movement of ``lod_issue`` for vector operands
  is left to the top-level tests. It sends no load part whose result arrives
  in E4 of a later cycle than its first, and no result for a bundle in E4
  through ``late_result``.
* The vector front bench feeds no ``vtype_write`` back into the next case's
  ``vtype``, so a set-length instruction followed by a dependent one is left
  to the top-level tests once the front is integrated.
* All three benches also build and run in Verilator 5.052, which was tried by
  hand. The make targets run them in the simulator only. The decoder bench's
  seeding was changed after the last Verilator run and has been run in the
  simulator only since.
