Lodi-DBT interface specification
================================

Lodi-DBT is one RV64GC hart with a single clock, a single active-low reset, an
AXI4 master for every memory access, a time input and three interrupt inputs.
This document gives everything that can be seen at those ports and in the
CSRs, and the outcome wherever two requests meet on one address or resource.
The native bundle encoding and the firmware's view of translation are in the
native code contract.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``clk``
     - in
     - core clock, 400 MHz
   * - ``rst_n``
     - in
     - active-low reset, asserted asynchronously, deasserted synchronously to ``clk`` by the integrator
   * - ``boot_address[39:0]``
     - in
     - first fetch address after reset, sampled at the first rising edge of ``clk`` after ``rst_n`` rises
   * - ``hart_id[63:0]``
     - in
     - value of ``mhartid``, constant while out of reset
   * - ``time_value[63:0]``
     - in
     - the SoC's ``mtime``, read by ``time`` and compared with the timer compare registers
   * - ``m_external_irq``
     - in
     - machine external interrupt, level-sensitive
   * - ``s_external_irq``
     - in
     - supervisor external interrupt, level-sensitive
   * - ``m_software_irq``
     - in
     - machine software interrupt, level-sensitive
   * - ``axi_aw*``
     - out
     - AXI4 write address: ``awvalid``, ``awready`` (in), ``awid[3:0]``, ``awaddr[39:0]``, ``awlen[7:0]``, ``awsize[2:0]``, ``awburst[1:0]``, ``awlock``, ``awcache[3:0]``, ``awprot[2:0]``
   * - ``axi_w*``
     - out
     - AXI4 write data: ``wvalid``, ``wready`` (in), ``wdata[127:0]``, ``wstrb[15:0]``, ``wlast``
   * - ``axi_b*``
     - in
     - AXI4 write response: ``bvalid``, ``bready`` (out), ``bid[3:0]``, ``bresp[1:0]``
   * - ``axi_ar*``
     - out
     - AXI4 read address, the same fields as AW
   * - ``axi_r*``
     - in
     - AXI4 read data: ``rvalid``, ``rready`` (out), ``rid[3:0]``, ``rdata[127:0]``, ``rresp[1:0]``, ``rlast``

There is no debug or trace port. The interrupt inputs and ``time_value`` must be
synchronous to ``clk``; the integrator synchronizes them if they are not.

Physical memory map
-------------------

Physical addresses are 40 bits wide. Addresses from ``0x80_0000_0000`` down to
``0x8000_0000`` form cacheable main memory, and everything below ``0x8000_0000``
is device memory. Device memory is never cached, never accessed speculatively,
and every access to it is performed exactly once, in program order with the
other device accesses. Instruction fetch from device memory raises an
instruction access fault. A physical address at or above 2^40 (bare mode with
address bits 63:40 not zero) raises an access fault of the access's kind.

PMP is not implemented (zero entries), and there are no other physical memory
attributes.

Reset
-----

While ``rst_n`` is low the core asserts no AXI ``valid`` and no ``ready``.
``rready`` and ``bready`` are high from the first clock edge after it rises.
No ``valid`` is asserted, and the interrupt inputs are ignored, until the
internal valid-bit sweep has finished.
The sweep clears every valid bit of the caches, TLBs,
translation lookup cache and predictor tables; it ends before the first fetch.
The core then fetches from the sampled ``boot_address`` in M-mode, in guest
mode, with every DBT feature off. Changes of ``boot_address`` after the
sampling edge have no effect until the next reset.

Because AXI has no way to abandon a burst, ``rst_n`` must be asserted together
with the reset of the AXI interconnect and of every slave that has an access of
the core outstanding. A reset of the core alone while it has a transaction
outstanding leaves the interconnect in an undefined state (a slave could take
the data of the next burst as the rest of the old one), and is not supported.

The reset values of the CSRs are in the CSR tables below. The register files
are not reset; software must write a register before it reads it, as RISC-V
allows.

Bus interface
-------------

The core is one AXI4 master with 128-bit data and 4-bit IDs. Each requester
owns fixed IDs, so responses are routed by ID and requesters never share one.

.. list-table::
   :header-rows: 1

   * - Requester
     - Channel
     - IDs
     - Transfer
     - Outstanding
   * - instruction refill
     - AR
     - 0, 1
     - 64-byte line
     - 2
   * - data refill, demand or prefetch (one per MSHR)
     - AR
     - 2-9
     - 64-byte line
     - 8
   * - page walker
     - AR
     - 10, 11
     - 64-byte line
     - 2
   * - lookup refill
     - AR
     - 12
     - 64-byte hash bucket
     - 8, in order
   * - device load
     - AR
     - 13
     - one beat
     - 1
   * - D-cache writeback
     - AW, W
     - 0
     - 64-byte line
     - several, in order
   * - device store
     - AW, W
     - 1
     - one beat
     - several, in order

A line transfer is an INCR burst of four 16-byte beats (``len = 3``,
``size = 4``) at a 64-byte-aligned address. A device access is a single beat
(``len = 0``) at the access's own address with ``size`` equal to the access
size, and for stores ``wstrb`` selects the bytes within the 16-byte beat.
``awlock`` and ``arlock`` are 0. ``arcache``/``awcache`` are ``0011`` for main
memory and ``0000`` for device memory. ``arprot`` is ``100`` for instruction
reads and ``000`` otherwise; ``awprot`` is ``000``.

Read addresses from the two requester groups (instruction side and data side)
are arbitrated round-robin among those with a request ready. Write data of a
burst follows its write address in order, and writes are issued in the order
the core produces them. ``rready`` and ``bready`` are held high while the core
is out of reset, so responses are never back-pressured. Responses may return in
any order across IDs; within one ID they return in order, as AXI requires.
Every requester but the lookup refill keeps one burst in flight per ID. The
lookup refill sends up to eight bucket reads on ID 12 and relies on their
in-order return to match each burst with its target.

Error responses
^^^^^^^^^^^^^^^

``SLVERR`` and ``DECERR`` are handled by the requester:

.. list-table::
   :header-rows: 1

   * - Response with an error on
     - Outcome
   * - instruction refill
     - instruction access fault on the instruction that needed the line; the line is not allocated
   * - data refill for a load
     - load access fault on that load, precise; the line is not allocated. In runahead the load returns invalid
   * - data refill of a prefetch that no demand access joined
     - nothing is installed and nothing is raised; the MSHR is freed (see "Stride prefetcher")
   * - data refill for a committed store
     - the store is dropped, ``dbtstatus.BUSERR`` is set and interrupt 16 is raised (imprecise)
   * - page-walker read (PTE or translated-page bitmap)
     - access fault of the access that needed the walk; an error on a bitmap
       read reaches only the DTLB requesters of the walk
   * - lookup refill
     - the bucket is ignored, no entry is installed and ``dbtstatus.LOOKUPERR`` is set; no interrupt is raised and fetch goes on in guest mode
   * - device load
     - load access fault, precise
   * - writeback or device store
     - ``dbtstatus.BUSERR`` is set and interrupt 16 is raised (imprecise)

An error on a store is imprecise because the store has already retired when
its write or its write-allocate refill returns.

Interrupts and timers
---------------------

The interrupt inputs are level-sensitive and are seen in ``mip`` one cycle after
they change. ``MTIP`` is set while ``time_value >= mtimecmp``, where ``mtimecmp``
is the custom CSR at 0x7D0. ``STIP`` is set while ``menvcfg.STCE`` is 1 and
``time_value >= stimecmp`` (Sstc); while ``STCE`` is 0, ``STIP`` is the bit that
M-mode writes. ``SEIP`` reads as the OR of the bit written by M-mode and
``s_external_irq``. Interrupt 16 is the bus-error interrupt, pending while
``dbtstatus.BUSERR`` is set and enabled by ``mie`` bit 16; it is never
delegated.

Interrupts are taken between bundles at a guest instruction boundary, so in
guest mode never between the parts of one vector instruction (see "Vector
extension"). Their priority is MEI, MSI, MTI, SEI, SSI, STI, then interrupt 16,
and delegation follows ``mideleg`` as the privileged architecture defines. WFI
waits until an interrupt is pending and enabled in ``mie``, whatever the global
enables. In native mode an interrupt first rolls the region back to its
checkpoint, and is taken with ``mepc`` or ``sepc`` at the checkpoint's guest PC.
In firmware context guest interrupts stay pending until the firmware returns.

An interrupt that becomes pending after the read of a device load has been
sent is taken after that load retires, at the next instruction boundary,
because the load must not be performed a second time. For example, with
``ld t1, 0x100(gp)`` to device memory followed by ``add t2, t2, t1``, an
external interrupt that rises after the AR of the load has been sent is taken
with ``mepc`` at the ``add``, and ``minstret`` has counted the load.

CSRs
----

Standard CSRs
^^^^^^^^^^^^^

The core implements the machine, supervisor and user CSRs that an RV64GC hart
running a Linux-class operating system needs, with the fields and rules of the
RISC-V privileged architecture (version 1.12) and the Sstc extension.

.. list-table::
   :header-rows: 1

   * - Number
     - Name
     - Reset
     - Notes
   * - 0x001
     - ``fflags``
     - 0
     - illegal while ``mstatus.FS`` is 0
   * - 0x002
     - ``frm``
     - 0
     - 
   * - 0x003
     - ``fcsr``
     - 0
     - 
   * - 0x008
     - ``vstart``
     - 0
     - vector extension, see "Vector state"
   * - 0x009
     - ``vxsat``
     - 0
     - 
   * - 0x00A
     - ``vxrm``
     - 0
     - 
   * - 0x00F
     - ``vcsr``
     - 0
     - 
   * - 0xC00
     - ``cycle``
     - 0
     - ``mcounteren``/``scounteren`` rules
   * - 0xC01
     - ``time``
     - none
     - reads ``time_value``
   * - 0xC02
     - ``instret``
     - 0
     - counts retired guest instructions
   * - 0xC20
     - ``vl``
     - 0
     - read-only
   * - 0xC21
     - ``vtype``
     - ``vill`` set
     - read-only
   * - 0xC22
     - ``vlenb``
     - 16
     - read-only
   * - 0x100
     - ``sstatus``
     - none
     - view of ``mstatus``
   * - 0x104
     - ``sie``
     - none
     - view of ``mie`` through ``mideleg``
   * - 0x105
     - ``stvec``
     - 0
     - direct and vectored, and a MODE of 2 or 3 is written with bit 1 cleared
   * - 0x106
     - ``scounteren``
     - 0
     - 
   * - 0x10A
     - ``senvcfg``
     - 0
     - ``FIOM`` implemented, other bits read 0
   * - 0x140
     - ``sscratch``
     - 0
     - 
   * - 0x141
     - ``sepc``
     - 0
     - 
   * - 0x142
     - ``scause``
     - 0
     - 
   * - 0x143
     - ``stval``
     - 0
     - 
   * - 0x144
     - ``sip``
     - none
     - view of ``mip`` through ``mideleg``
   * - 0x14D
     - ``stimecmp``
     - all ones
     - Sstc
   * - 0x180
     - ``satp``
     - 0
     - Bare and Sv39; other modes leave it unchanged
   * - 0x300
     - ``mstatus``
     - see text
     - ``UXL = SXL = 2``
   * - 0x301
     - ``misa``
     - 0x8000_0000_0014_112D
     - RV64 IMAFDC S U, read-only
   * - 0x302
     - ``medeleg``
     - 0
     - 
   * - 0x303
     - ``mideleg``
     - 0
     - 
   * - 0x304
     - ``mie``
     - 0
     - bit 16 enables the bus-error interrupt
   * - 0x305
     - ``mtvec``
     - 0
     - direct and vectored, and a MODE of 2 or 3 is written with bit 1 cleared
   * - 0x306
     - ``mcounteren``
     - 0
     - 
   * - 0x30A
     - ``menvcfg``
     - 0
     - ``STCE`` and ``FIOM`` implemented, other bits read 0
   * - 0x320
     - ``mcountinhibit``
     - 0
     - CY and IR implemented
   * - 0x340
     - ``mscratch``
     - 0
     - 
   * - 0x341
     - ``mepc``
     - 0
     - 
   * - 0x342
     - ``mcause``
     - 0
     - 
   * - 0x343
     - ``mtval``
     - 0
     - 
   * - 0x344
     - ``mip``
     - 0
     - 
   * - 0x3A0
     - ``pmpcfg0``
     - 0
     - reads zero, writes ignored
   * - 0x3A2
     - ``pmpcfg2``
     - 0
     - reads zero, writes ignored
   * - 0x3B0..
     - ``pmpaddr0-15``
     - 0
     - read zero, writes ignored
   * - 0xB00
     - ``mcycle``
     - 0
     - 
   * - 0xB02
     - ``minstret``
     - 0
     - 
   * - 0xB03..
     - ``mhpmcounter3-31`` 0
     - 
     - read zero, writes ignored
   * - 0x323..
     - ``mhpmevent3-31``
     - 0
     - read zero, writes ignored
   * - 0xF11
     - ``mvendorid``
     - 0
     - 
   * - 0xF12
     - ``marchid``
     - 0
     - 
   * - 0xF13
     - ``mimpid``
     - 0
     - 
   * - 0xF14
     - ``mhartid``
     - none
     - ``hart_id`` port
   * - 0xF15
     - ``mconfigptr``
     - 0
     - 

``mstatus`` resets to ``0x0000_000A_0000_0000`` (``UXL = SXL = 2``, every
other field 0, so ``MPP`` reads U until the first trap, and ``FS`` and ``VS``
are Off). ``medeleg`` has the writable mask ``0xB3FF`` and ``mideleg`` bits 1, 5 and 9.
``hpmcounter3`` to ``hpmcounter31`` read zero under the counter-enable rules. Any other CSR number, a CSR above the current privilege, a write to a
read-only CSR, ``satp`` or SFENCE.VMA in S-mode with ``TVM`` set, and a counter
read that the counter-enable registers forbid raise an illegal-instruction
exception with ``mtval`` holding the instruction. Firmware context counts as
M-mode for these checks (see "Firmware CSRs").

DBT CSRs
^^^^^^^^

The DBT CSRs lie in the custom machine read/write space. Guest M-mode may read
and write them until it sets ``dbtctrl.LOCK``; after that only firmware context
can access them, and any guest access raises an illegal-instruction exception.
The lock is cleared only by reset. Two registers stay with M-mode after the
lock: ``dbtstatus``, so the operating system can clear a bus error, and
``mtimecmp``.

.. list-table::
   :header-rows: 1

   * - Number
     - Name
     - Reset
     - Contents
   * - 0x7C0
     - ``dbtctrl``
     - 0x1
     - bit 0 guest decode, 1 native execution, 2 runahead, 3 profiling, 4 translation lookup, 63 lock
   * - 0x7C1
     - ``dbthot``
     - 0
     - hot-target threshold (bits 15:0)
   * - 0x7C2
     - ``dbtflip``
     - 0
     - resolutions between flip reports of one branch (bits 15:0)
   * - 0x7C3
     - ``dbtmisstimer``
     - 0
     - runahead miss timer in cycles (bits 15:0)
   * - 0x7C4
     - ``dbttcbase``
     - 0
     - translation cache base, physical, 4 KB aligned
   * - 0x7C5
     - ``dbttcmask``
     - 0
     - translation cache size mask: the range is ``[base, base | ~mask]``, native code must lie in the range, and 0 disables it
   * - 0x7C6
     - ``dbthashbase``
     - 0
     - hash table base, physical, 64-byte aligned. It must point into the translation cache range, in main memory, before ``dbtctrl`` bit 4 is set, because the lookup refill reads it unchecked
   * - 0x7C7
     - ``dbthashsize``
     - 0
     - log2 of the number of buckets (bits 4:0)
   * - 0x7C8
     - ``dbtbitmap``
     - 0
     - translated-page bitmap base, physical
   * - 0x7C9
     - ``dbtuintvec``
     - 0
     - micro-interrupt vector, native address
   * - 0x7CA
     - ``dbtfwvec``
     - 0
     - firmware exception vector, native address
   * - 0x7CB
     - ``dbtstatus``
     - 0
     - bit 0 ``BUSERR``: an error response on a store; bit 1 ``LOOKUPERR``: an error response on a lookup bucket read (no entry is installed and no interrupt is raised). Software clears a bit by writing 0, and a new error in the same cycle wins
   * - 0x7CC
     - ``dbtswuint``
     - 0
     - a write raises a software micro-interrupt (cause 4) with the written value as its address; bit 0 reads 1 while it is pending
   * - 0x7CD
     - ``dbtprefetch``
     - 0x440
     - stride prefetcher control: bit 0 enable, bits 7:4 distance, bits 11:8 MSHR limit (see "Stride prefetcher")
   * - 0x7CE
     - ``dbtpfissued``
     - 0
     - prefetch requests that allocated an MSHR (bits 31:0)
   * - 0x7CF
     - ``dbtpfdropped``
     - 0
     - prefetch requests dropped (bits 31:0)
   * - 0x7D0
     - ``mtimecmp``
     - all ones
     - machine timer compare
   * - 0x7D1
     - ``dbtpfused``
     - 0
     - prefetched lines used by a load (bits 31:0)

Firmware CSRs
^^^^^^^^^^^^^

The firmware CSRs hold the micro-interrupt and firmware-exception state. They
follow the same access rule as the DBT CSRs.

A micro-interrupt is taken after a commit point retires (a guest bundle, or a
native bundle with the commit attribute), never inside a region, in runahead or
in firmware context, and only while ``dbtctrl`` bit 1 enables native
execution. It saves the address of the next bundle in ``fwresumepc``, sets
``fwresumemode``, ``fwuintcause`` and ``fwuintaddr``, enters firmware
context and continues at ``dbtuintvec`` in native mode. ``fwresumemode`` bit 0
is 1 when the next bundle is native, and bits 2:1 hold the privilege mode of
the interrupted code (0 U, 1 S, 3 M). A code modification in guest mode is
taken at the store instead, which is not performed. The resume point depends
on the bundle the micro-interrupt is taken at.

.. list-table::
   :header-rows: 1

   * - Taken at
     - ``fwresumepc``
     - ``fwresumemode`` bit 0
   * - guest instruction
     - next guest PC (the target of a taken branch or jump)
     - 0
   * - native bundle with the commit attribute
     - next native bundle (the target of a taken branch or jump)
     - 1
   * - native bundle with the commit attribute and an EXIT
     - the guest PC that the bundle commits, from its ``GPC`` register, which holds the exit target
     - 0
   * - guest store that modifies translated code
     - the store instruction's guest PC
     - 0

For example, a hot-target request that is pending when ``exit x1`` of a
translated function retires resumes in guest mode at the return address in
``x1``, which is looked up like any guest return. A micro-interrupt is not
taken at a bundle that flushes the pipeline by itself (MRET, SRET, a CSR
write, a fence, WFI, SFENCE.VMA or a micro-interrupt return). It waits for
the next commit point. The predictor keeps one pending request and drops a
new one while it waits. A write of ``dbtswuint`` while one is pending replaces
its address.

Entering firmware context does not change the privilege mode. The firmware's
guest-class loads and stores are translated and checked with the guest
privilege (``csr_cfg.data_priv``), so the firmware sees guest memory as the
interrupted code does. For every check that depends on the privilege,
firmware context counts as M-mode instead. These checks are the CSR privilege
level, ``satp`` under ``mstatus.TVM``, the counter enables of ``mcounteren``
and ``scounteren`` (with ``menvcfg.STCE`` for ``stimecmp``), and the ``TVM``,
``TSR`` and ``TW`` checks of SFENCE.VMA, SRET and WFI. The last three
instructions have no native encoding, so from the firmware only the CSR checks
can be reached. For example, with the guest in S-mode and ``mstatus.TVM`` set,
a firmware ``csrr`` of ``satp`` reads the register, and a firmware read of
``cycle`` succeeds whatever ``mcounteren`` holds.

In firmware context every bundle is a commit point and guest interrupts stay
pending. An exception or illegal bundle there sets ``fwexccause`` (the
exception cause, or 33 for an illegal bundle), ``fwexcpc``, ``fwexctval`` and
``fwexcpriv`` and continues at ``dbtfwvec``, still in firmware context.
``fwexcpriv`` holds the guest privilege, which is the one the firmware's
memory accesses use.

The micro-interrupt return continues at ``fwresumepc``, in native mode if
``fwresumemode`` bit 0 is 1 and in guest mode otherwise, at the privilege in
bits 2:1, and leaves firmware context. Only the privilege mode changes.
``mstatus``, ``mepc``, ``sepc`` and the other trap CSRs keep their values. If
the firmware leaves ``fwresumemode`` as entry wrote it, the code resumes at
the privilege it was interrupted in. The return is a commit point, so the
checkpoint takes the new privilege and a later rollback restores it. Bits 2:1
are WARL. A write of the reserved value 2 is stored as 0 (U), as for
``mstatus.MPP``, so a return never enters a reserved mode. Bits 63:3 read 0
and ignore writes.

``fwckptpc`` and ``fwckptnative`` show the checkpoint that a rollback returns
to. A CSR read takes place at W, so it returns the value left by the bundles
that passed W before the reading bundle. ``fwckptnative`` holds the native
address of the bundle after the last native commit point, or 1 when the
checkpoint has no native address. It reads 1 after every guest instruction
and after a native commit point with an EXIT.

Every rollback that resumes in guest mode sets ``fwckptnative`` to 1 in the
cycle in which W decides it. The first bundle that reaches W afterwards, and
every later one, reads 1 until a native commit point, a micro-interrupt
return to native mode or a firmware write changes it. ``fwckptpc`` keeps the guest PC at which the rollback
resumes. A runahead exit that resumes at the native checkpoint changes
neither register. The outcome for each cause is given below.

.. list-table::
   :header-rows: 1

   * - Rollback
     - Resumes at
     - ``fwckptnative`` reads afterwards
   * - alias fault at a native bundle (cause 32)
     - ``fwckptpc`` in guest mode
     - 1
   * - exception at a native bundle (an exception of one of its accesses, ECALL, EBREAK or an illegal system operation), which recurs in guest mode and traps there
     - ``fwckptpc`` in guest mode
     - 1
   * - interrupt at a native bundle, which is taken at the guest instruction
     - ``fwckptpc`` in guest mode
     - 1
   * - illegal bundle (cause 33)
     - ``fwckptpc`` in guest mode
     - 1
   * - other internal event at a native bundle (causes 34 to 39)
     - ``fwckptpc`` in guest mode
     - 1
   * - internal event other than a code modification at a guest instruction
     - ``fwckptpc`` in guest mode
     - 1
   * - runahead exit caused by an interrupt
     - ``fwckptpc`` in guest mode
     - 1
   * - runahead exit of an episode that started in guest mode
     - ``fwckptpc`` in guest mode
     - 1
   * - other runahead exit of an episode that started in native mode
     - ``fwckptnative`` in native mode
     - unchanged, the native address of the bundle the exit resumes at

For example, when a translation whose last commit point left ``0x8800_0140``
in ``fwckptnative`` rolls back on an alias fault, a ``csrr`` of
``fwckptnative`` in the guest instruction at ``fwckptpc`` reads 1, and so does
a read in the trap handler after an exception that recurs there.

A micro-interrupt return sets ``fwckptnative`` to ``fwresumepc`` when it
resumes in native mode and to 1 when it resumes in guest mode. Other
firmware bundles change it only by writing it.

.. list-table::
   :header-rows: 1

   * - Number
     - Name
     - Contents
   * - 0x7E0
     - ``fwresumepc``
     - PC at which a micro-interrupt return resumes
   * - 0x7E1
     - ``fwresumemode``
     - bit 0 native, bits 2:1 privilege of the resumed code (2 is written as 0)
   * - 0x7E2
     - ``fwuintcause``
     - micro-interrupt cause: 1 hot target, 2 prediction flip, 3 code modification, 4 software (bits 2:0, other bits read 0)
   * - 0x7E3
     - ``fwuintaddr``
     - address reported with the micro-interrupt, and for cause 3 the store's virtual address
   * - 0x7E4
     - ``fwexccause``
     - cause of an exception in firmware context
   * - 0x7E5
     - ``fwexcpc``
     - native PC of that exception
   * - 0x7E6
     - ``fwexctval``
     - faulting address or instruction of that exception, the bundle address for an illegal bundle that the native decoder finds, and the load's address for an ``LS1`` load that overlaps the ``LS0`` store or is the second device load of its bundle
   * - 0x7E7
     - ``fwexcpriv``
     - privilege at that exception
   * - 0x7E8
     - ``fwckptpc``
     - guest PC of the last commit; a write in firmware context sets it, and in guest mode it follows every instruction
   * - 0x7E9
     - ``fwckptnative``
     - native address of the bundle after the last native commit point, or 1 while there is none (after every guest instruction and every rollback to guest mode); a write in firmware context sets it

Translation cache protection
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The translation cache is the physical range ``[dbttcbase, dbttcbase |
~dbttcmask]``, and ``dbttcmask = 0`` turns the protection off. For example,
``dbttcbase = 0x8800_0000`` with ``dbttcmask = 0xFF_FF00_0000`` protects the
16 MB from ``0x8800_0000`` to ``0x88FF_FFFF``. The hash table and the
translated-page bitmap live inside the range, so only the firmware can change
them.

.. list-table::
   :header-rows: 1

   * - Access with a physical address in the range
     - Outcome
   * - guest-class load (guest mode, native mode or firmware context)
     - load access fault
   * - guest-class store, AMO or SC
     - store access fault
   * - guest instruction fetch
     - instruction access fault
   * - page-table read of a walk (the root PTE and every lower level)
     - the read is not made; the walk ends with the access fault of the
       access that caused it: instruction, load or store access fault
   * - translated-page bitmap read and lookup refill
     - allowed
   * - native-class load or store, in native mode or firmware context
     - allowed
   * - native fetch
     - allowed

Native fetch outside the range raises an instruction access fault. Every
translation, ``dbtuintvec`` and ``dbtfwvec`` must therefore lie in the range,
and native execution must not be enabled while ``dbttcmask`` is 0.

Every walk is the walk of a guest-class access, because native-class accesses
and native fetch use physical addresses. The walker compares the address of
each PTE with the range when it sends the read, so a guest non-leaf PTE that
points into the range ends the walk before any word of the range is read as a
PTE. A walk that ends in this fault installs nothing in the L2 or the L1 TLBs,
and the next access to the page walks again. The walker uses a copy of
``dbttcbase`` and ``dbttcmask`` that is one cycle old.

In native mode the fault rolls the region back and then recurs precisely at the
guest instruction in guest mode, like any other exception.

Micro-interrupts
----------------

Profiling requests
^^^^^^^^^^^^^^^^^^

The predictor raises two kinds of micro-interrupt: hot target (cause 1) and
prediction flip (cause 2). It holds at most one request and shows it to commit
until commit acknowledges it. Commit takes the request at the next guest
instruction boundary or native commit point outside firmware context and
runahead, writes the cause to ``fwuintcause`` and the reported address to
``fwuintaddr``, and enters the firmware. The rules below decide which events
become requests.

.. list-table::
   :header-rows: 1

   * - Situation
     - Outcome
   * - ``dbtctrl`` bit 3 (profiling) clear
     - nothing is counted or raised; both tables keep their contents, and a request already pending stays pending until it is taken
   * - firmware context or runahead active
     - nothing is counted or raised
   * - a request is pending and a new one arrives, also in the cycle the pending one is taken
     - the new request is dropped, and its counter is reset as if it had been reported
   * - a hot-target and a flip request arrive in the same cycle with none pending
     - the hot-target request is kept and the flip request is dropped (its counter is reset)
   * - ``dbthot`` is 0
     - hot-target counting is off
   * - ``dbtflip`` is 0
     - flip detection is off

Hot targets
^^^^^^^^^^^

Every conditional branch, JAL and JALR (calls and returns included) that
retires taken in guest mode counts one for its target. Trap entries, xRET and
micro-interrupt returns do not count. The count is made in the cycle after the
transfer retires and is skipped if firmware context or runahead is active in
that cycle.

The counters sit in a 64-entry direct-mapped table. A target uses entry
``target[6:1] ^ target[12:7]`` with tag ``target[30:7]``, so two targets that
agree in bits 30:1 share a counter. A target that finds its entry holding
another tag takes the entry over with a count of 1. Otherwise its count goes up
by one. When the new count is equal to or greater than ``dbthot``, a request is
raised with ``fwuintaddr`` set to the full target address, and the count goes
back to 0.

The comparison uses the value of ``dbthot`` at the moment of the count, so a
new threshold applies from the next count on. An entry whose count already
reaches the new threshold raises at its next count. With ``dbthot = 1`` every
counted transfer raises a request, and with ``dbthot = 0xFFFF`` the 65,535th
transfer to a target since its last report does. The counters are cleared only
by reset.

For example, with ``dbthot = 3`` a loop whose back edge jumps to
``0x8000_1040`` raises a request on its third taken back edge, its sixth, and
so on, as long as each request is taken before the next one is raised.

Prediction flips
^^^^^^^^^^^^^^^^

The flip detector watches the compare-and-branch micro-ops of native code
outside firmware context and runahead. It sees each branch when it resolves at
execution, which includes bundles that a rollback discards later. A resolution
whose prediction record has been reused (more than 32 fetch blocks between
fetch and execution, which the pipeline does not hold) is not seen. The
predicted direction of a resolution is taken when fetch predicted that branch
taken, and not taken otherwise, so a branch missing from the BTB counts as
predicted not taken.

Branches are tracked in a 32-entry direct-mapped table keyed by the native
address of the bundle that holds the branch: entry ``address[6:2] ^
address[11:7]``, tag ``address[30:7]``. Each entry holds the last predicted
direction and a resolution count. For each resolution:

1. If the entry holds another branch, the branch takes the entry over with its
   predicted direction and a count of 1, and nothing is reported.
2. Otherwise the count goes up by one, and saturates at 0xFFFF.
3. If the predicted direction differs from the stored one and the new count is
   equal to or greater than ``dbtflip``, a flip request is raised and the count
   goes back to 0.
4. The stored direction becomes this resolution's predicted direction.

So two reports for one branch are at least ``dbtflip`` resolutions apart, and
with ``dbtflip = 1`` every change of predicted direction is reported. As with
the hot-target threshold, ``dbtflip`` is read at each resolution.

The request gives the native address of the bundle that holds the branch in
``fwuintaddr``. It does not give the guest address. The firmware finds it from
its own record of the translation that contains that native address.

Runahead
--------

The miss timer counts the cycles that the oldest bundle in the pipe waits on
a cacheable data miss, after every older bundle has retired. The bundle may
wait at W, or earlier in a native bundle where one of its own micro-ops reads
the missing load. An episode starts when the count reaches ``dbtmisstimer``,
with the held bundle in the mode of the last retired bundle. A native held
bundle also needs a native checkpoint, so a region entered from guest code
waits for its miss until its first commit point.

A runahead episode runs in the mode of the bundle that waits on the miss, and
its exit returns to the checkpoint of that mode: the held instruction's guest
PC in guest mode, or the native address after the last commit point in native
mode. An exit caused by an interrupt returns to the checkpoint's guest PC
instead, where the interrupt is taken, or, when the checkpoint lies between two
parts of a vector instruction, after that instruction's last part (section
"Vector extension"). Nothing that passes W during the episode retires.

An episode that starts in guest mode does not enter translated code through
the lookup, because its checkpoint is a guest PC and a native commit point
inside it would have no meaning. From the cycle after the entry until the
exit, fetch takes no lookup hit. A guest redirect target that has an
entry is fetched and run as guest code, and a target without one still reads
its bucket, so its entry may be installed during the episode. After the exit
the lookup works as before. The checkpoint PC is not looked up until an
instruction there retires in guest mode, as after any rollback, and the next
guest redirect to another PC with an entry enters its translation.

Note that the rule covers lookups, not code already in flight. A lookup hit
taken before the entry, or in the entry cycle itself, has already sent fetch
to the native routine, and those native bundles pass W in the episode. For
example, when a loop head H has an entry and the loop's load misses, the
branch back to H is usually fetched while the load waits, so the episode runs
the translation of H. A branch to H that is fetched later in the episode runs
H as guest code.

An episode that starts in native mode looks up guest targets as usual, for
example after an EXIT resolves in the episode.

Stride prefetcher
-----------------

The data side has a stride prefetcher. It watches the addresses of loads,
finds loads that step through memory by a constant stride, and reads the line
that such a load will need a few iterations later into the D-cache, using the
same MSHRs, bus IDs and fill path as a demand miss. It is off after reset, and
while it is off the core behaves exactly as without it. Its control register
and counters are DBT CSRs, under the access and lock rules of "DBT CSRs".

.. list-table:: ``dbtprefetch`` (0x7CD)
   :header-rows: 1

   * - Bits
     - Field
     - Reset
     - Meaning
   * - 0
     - ``ENABLE``
     - 0
     - 1 turns the prefetcher on
   * - 7:4
     - ``DISTANCE``
     - 4
     - how many strides ahead of a training load a request points (0 to 15)
   * - 11:8
     - ``MSHRLIMIT``
     - 4
     - most data MSHRs that prefetches may hold at once (0 to 15; 0 stops every allocation)
   * - 63:12, 3:1
     -
     - 0
     - read 0, writes ignored

A new value applies to every training and request from the cycle after the
write's W. A CSR write flushes the pipeline, so no load older than the write
trains with the new value. Requests already made keep their line.

Training
^^^^^^^^

The prefetcher holds 32 entries, each tagged by the address of a load
instruction. In guest mode a load is named by its own guest PC. In native mode
it is named by the native address of its bundle together with its pipe (LS0 or
LS1). A guest and a native load never share a name. For a load named by
address ``pc`` with pipe bit ``s`` (0 in guest mode) and mode bit ``n``
(1 in native mode), the entry is

  ``index = pc[5:1] ^ pc[10:6] ^ {4'b0, s}`` and ``tag = {n, s, pc[16:6]}``.

Two loads whose ``pc`` agree in bits 16:1, with the same mode and pipe, share
an entry. Each entry holds a valid bit, the tag, the last address ``last``
(virtual address bits 15:0 of the last training load), the physical page
``page`` of that load (physical address bits 39:12), a signed stride
``stride`` in bytes (-4096 to 4095) and a count ``count`` (0 to 3).

A load trains the prefetcher in its first E3 decision cycle when it has a
physical address and no exception, in guest mode, native mode, firmware
context and runahead alike. LR, SC and AMOs do not train, and neither does an
access that an exception of the ``LS0`` access of its bundle stopped. A load
that is killed later (a mispredicted branch, a rollback or a runahead exit)
has already trained. Device loads train too, and their requests are then
dropped. With ``VA`` and ``PA`` the load's virtual and physical address, the
entry named by the load changes one cycle later as follows.

1. If the entry is invalid or holds another tag, the load takes it over:
   ``last = VA[15:0]``, ``page = PA[39:12]``, ``stride = 0``, ``count = 0``.
   No request is made.
2. Otherwise let ``d`` be ``VA[15:0] - last`` as a signed 16-bit number. The
   load is a replay when ``d`` is 0, or when the entry is marked (see below),
   ``stride`` is not 0 and ``d`` has the opposite sign of ``stride``. A
   replay leaves ``stride`` and ``count`` as they are and makes no request.
   Otherwise, if ``d`` lies in -4096 to 4095 and equals ``stride``, ``count``
   goes up by one and saturates at 3, and if not, ``count`` becomes 0 and
   ``stride`` becomes ``d`` when it lies in that range, else 0. In every case
   ``last`` becomes ``VA[15:0]`` and ``page`` becomes ``PA[39:12]``.
3. If the load is not a replay and the entry now has ``count >= 2`` and
   ``stride != 0``, the load makes one request, for the line that holds byte
   offset
   ``O = VA[11:0] + DISTANCE * stride`` of its own page. If ``O`` lies outside
   0 to 4095 the request is dropped (reason *page*). Otherwise the request is
   for the 64-byte line at physical address ``{PA[39:12], O[11:6], 6'b0}``,
   and it is placed in the D-cache set ``{VA[13:12], O[11:6]}``.

So the first request of a steady stream comes from its fourth load. For
example, with ``DISTANCE = 4`` a load that reads ``0x8001_0000``,
``0x8001_0040``, ``0x8001_0080`` and ``0x8001_00C0`` in four iterations makes
its first request at the fourth, for line ``0x8001_01C0``, and one more each
iteration until ``O`` passes the end of the page at the iteration that reads
``0x8001_0F00``, whose request is dropped for its page. A request never leaves
the 4 KB page of the load that made it, so it needs no translation, and it
keeps that load's virtual index bits 13:12, so the line can only be placed in
the set where that load's own virtual page would place it.

Every entry is marked while runahead is active and in the cycle after it
ends, and a load that trains an entry outside those cycles clears its mark.
The marks let the loads that a runahead exit replays go back over addresses
that the entry has already passed. For example, a load stepping by +256 with
``count = 3`` that missed at ``0x8001_0300`` may have moved ``last`` to
``0x8001_0900`` in the episode, by training or by the predictions of the next
section. The replay of the load at ``0x8001_0300`` then has ``d = -0x600``,
keeps the stride of +256 and moves ``last`` back, and the next load at
``0x8001_0400`` repeats the stride. A load that reads the address of the
previous training load again, as a load retried after a fault does, changes
only ``page``, marked or not. A stream that turns round, say from a stride of
+256 to one of -256, is relearnt in the usual three loads, except that its
first load after an episode counts as a replay.

When both pipes train entries with the same index in one cycle, only the
``LS0`` load is used. The ``LS1`` load changes nothing and makes no request.
The same holds for a runahead load of the next section.

Runahead loads without an address
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

In runahead a load whose access is invalid (an invalid base register, or a
DTLB miss whose walk had to go to memory) is normally dropped. When the
prefetcher is on and the entry of that load is valid, has its tag,
``count >= 2`` and ``stride != 0``, the load instead asks for its predicted
line. With ``O = last[11:0] + stride``:

* if ``O`` lies in 0 to 4095, the load makes a request for the line at
  ``{page, O[11:6], 6'b0}`` in set ``{last[13:12], O[11:6]}``, and ``last``
  becomes ``last + stride``, so the next such load asks for the line one
  stride further on;
* otherwise the request is dropped (reason *page*) and the entry is unchanged.

The load's result stays invalid either way, and a load without a confident
entry is dropped as before, without a request or a count. This is what lets
runahead reach a strided load whose address depends on another miss.

Requests
^^^^^^^^

Each request is counted exactly once, either as issued, when it allocates an
MSHR, or as dropped, with one of the reasons below. Once no request is waiting,
``dbtpfissued + dbtpfdropped`` therefore equals the number of requests made.

.. list-table::
   :header-rows: 1

   * - Reason
     - When
     - Dropped if
   * - *page*
     - when the request is made
     - ``O`` lies outside the page (training or runahead request)
   * - *device*
     - before it enters the queue
     - the line lies below ``0x8000_0000``
   * - *range*
     - before it enters the queue, and again when it allocates
     - the line overlaps the translation cache range ``[dbttcbase, dbttcbase | ~dbttcmask]`` in force in that cycle; a prefetch that has allocated its MSHR completes whatever range is written afterwards
   * - *duplicate*
     - when it enters the queue
     - its line equals that of a waiting request, or of the ``LS0`` request entering in the same cycle
   * - *full*
     - when it enters the queue
     - the queue's four places were all taken at the start of the cycle; when one place is free and two requests enter, the ``LS0`` request takes it
   * - *cached*
     - at its tag check
     - a valid way of its set holds its line
   * - *in flight*
     - when it allocates
     - an MSHR (data or walker) holds its line, or a pipe or the fill engine allocates one for it in the same cycle
   * - *cleared*
     - at a clear
     - it waits in the prefetcher when the prefetcher is turned off, at SFENCE.VMA or at a ``satp`` write

A request that survives its first checks waits in a four-place queue. Its
line is looked up in the D-cache tags through the tag port of a load/store
pipe in a cycle in which that pipe needs no array read. This is a cycle in
which neither the fill engine nor the write stage uses the port, no access
enters the pipe's E2 other than a plain store, and its E2 holds nothing, a
plain store, or an access that is held while the bundle in W waits for a
refill whose data has not all arrived. The ``LS1`` port is taken first. A
load held in E2 reads its row again in the next cycle, which is still inside
the wait, so a tag check costs a demand load no cycle. The one exception is a
runahead entry in the cycle after a check, which can add one cycle to the load
held in E2.

A request whose line is not cached then allocates a data MSHR, provided that
the prefetches hold fewer than ``MSHRLIMIT`` MSHRs at the start of that cycle,
and that at least three of the eight data MSHRs are still free after both
pipes and the fill engine have taken theirs in that cycle. After a prefetch
allocation at least two data MSHRs are therefore free at the start of the next
cycle, so the two misses of one bundle never wait for a prefetch. Otherwise
the request waits, and its tag check is repeated if a refill of its line
completes meanwhile. A waiting request can stay in the queue for any time; it
leaves only by being issued, dropped or cleared.

An issued prefetch is an ordinary refill without a waiting load: its MSHR
first probes the three other sets where the line could sit and evicts a copy
(with its writeback if dirty), it waits for the write response of a writeback
of the same line, it sends one AR with the MSHR's data refill ID, and its fill
chooses the same victim and writes back a dirty victim exactly as a demand
refill does. The line is installed clean and marked as prefetched.

Counters
^^^^^^^^

The three counters are 32 bits wide (bits 63:32 read 0) and wrap. Each counts
the events below. An event of cycle e is added to its counter at the end of
cycle e+1, so a CSR read at W in cycle r returns every event of cycle r-2 and
earlier. Software may write a counter. A write at W in cycle w sets bits 31:0,
the events of cycle w-1 are lost, and the events of cycle w and later are
added to the written value.

.. list-table::
   :header-rows: 1

   * - Counter
     - Adds one for each
   * - ``dbtpfissued``
     - request that allocates a data MSHR
   * - ``dbtpfdropped``
     - request dropped for any reason of the table above
   * - ``dbtpfused``
     - load with a physical address and no exception whose first E3 decision
       cycle finds its line valid in the D-cache and marked as prefetched,
       whatever then supplies its data; the load clears the mark, and when
       both pipes find the same marked line in one cycle it counts once. Also
       each MSHR holding a prefetch into which a load in E3 merges its miss
       (once per MSHR, because the merge turns it into a demand miss)

The loads counted by ``dbtpfused`` include runahead loads and loads that are
killed later, and they are counted whether or not ``ENABLE`` is set. A retried lookup of a pending load, a store drain and a walker
read that merge into a prefetch's MSHR turn it into a demand miss as a load
does, but are not counted. A mark is set only by a prefetch fill, and the next
fill of that way replaces it, so a line counts at most once per prefetch
fill.

Clears
^^^^^^

.. list-table::
   :header-rows: 1

   * - Event
     - Table
     - Waiting requests
     - Prefetches in MSHRs
   * - reset
     - invalid
     - none
     - none (the MSHRs are reset)
   * - ``ENABLE`` is 0 (every cycle it is 0)
     - invalid, no training
     - dropped (*cleared*)
     - completed as refills
   * - SFENCE.VMA (any form) or a ``satp`` write (any value), in the cycle commit performs it
     - invalid, no training in that cycle
     - dropped (*cleared*)
     - completed as refills
   * - runahead entry or exit, rollback, trap, interrupt, micro-interrupt, FENCE, FENCE.I, line clean
     - kept
     - kept
     - completed as refills

Runahead exit, rollback and interrupts leave the table and the queue alone,
because every request names a physical line that passed its checks, and its
fill installs memory's own data as a clean line through the ordinary fill
path. A line that runahead asked for still arrives after the exit, which is
the point of asking. Marks in the D-cache are cleared only by a load that
counts or by the next fill of the way.

Ordering
^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - a waiting request and a demand miss of the same line
     - the demand miss allocates its MSHR; the request is then dropped at its tag check (*cached*) or its allocation (*in flight*)
   * - a prefetch allocation and a pipe's or the fill engine's allocation of the same line in one cycle
     - the demand side gets the MSHR and the request is dropped (*in flight*)
   * - a demand access (load in E3, retried lookup, store drain, walker read, runahead load) merges into a prefetch's MSHR
     - the MSHR becomes a demand miss from then on: it no longer counts against ``MSHRLIMIT``, the waiting accesses get the line as from any refill, the line is installed without a mark, and an error response follows the demand rules of "Error responses" (a precise load access fault, a dropped store with ``BUSERR`` and interrupt 16, a walk access fault, an invalid runahead result)
   * - an error response on a prefetch that no demand access joined
     - nothing is installed, nothing is raised and no status bit is set; the MSHR is freed, and a later access to the line misses and refills it again
   * - a load merges its miss into a prefetch's MSHR in the cycle in which the MSHR's error response frees it
     - the load looks up the line again, as after a merge in the cycle of any refill's completion, misses and allocates a demand MSHR of its own; a second error response then follows the demand rules
   * - a prefetch refill and a committed store to the line waiting in the store buffer
     - the store drains into the installed line after the fill, as after a demand refill; a drain that misses while the prefetch is in flight merges into it
   * - a prefetch refill and a gated store to the line
     - no effect on the store; loads forward from the store buffer as before
   * - a prefetch and a dirty copy of its line in another set
     - the probe evicts the copy with its writeback, and the prefetch's read waits for that write response, so the line is never cached twice and never read stale
   * - a prefetch fill evicts a line that holds the LR reservation
     - the reservation is lost, as for any eviction
   * - a prefetch and a line clean or FENCE.I
     - a prefetch line is installed clean, so a clean writes nothing for it; a clean does not wait for a prefetch in flight
   * - SFENCE.VMA or a ``satp`` write with prefetches in flight
     - waiting requests are dropped (*cleared*); MSHRs complete their refill
   * - reset
     - every request, MSHR and mark is cleared; as for any transaction, ``rst_n`` must be asserted with the interconnect's reset
   * - a prefetch and device memory or the translation cache range
     - never: no request allocates an MSHR for a line in device memory or in the range in force in its allocation cycle. A range written after the allocation does not stop the refill, and its clean line is as harmless as a line cached before a range write


Vector extension
----------------

The core implements the RISC-V V extension, version 1.0, with VLEN = 128 and
ELEN = 64, so the guest ISA is RV64GCV (``Zvl128b`` and ``Zve64d`` are
included). All of V runs in hardware, in guest mode and through
native micro-ops, and none traps for emulation. The reference simulator is run
with ``--isa=rv64gcv_zvl128b``. Where V 1.0 leaves a choice, this section
states the one we made, and "Choices checked against the reference" lists the
runs that confirmed that the reference makes the same one.

This section specifies the extension ahead of its integration into the core.
Until the vector unit is wired in, the core is RV64GC: ``misa.V`` reads 0,
``mstatus.VS`` reads Off and cannot be written, and every vector instruction
and CSR is an illegal instruction, as in the first release.

Vector state
^^^^^^^^^^^^

``misa.V`` (bit 21) reads 1 and cannot be cleared. ``mstatus.VS`` (bits 10:9)
is Off after reset. ``sstatus`` shows ``VS`` at the same bits, and writes
through ``sstatus`` change it. ``mstatus.SD`` (bit 63, also seen in
``sstatus``) reads 1 while ``FS`` or ``VS`` is Dirty.

While ``VS`` is Off, every vector instruction (``vsetvl``, ``vsetvli`` and
``vsetivli`` included) and every access to a vector CSR raises an
illegal-instruction exception, and in native mode every vector micro-op makes
its bundle illegal. Otherwise ``VS`` becomes Dirty when a vector instruction
retires, when a vector load or store traps on any of its elements (element 0
included, so also when nothing was written), and when a CSR instruction writes
a vector CSR. Vector stores count, because each vector instruction writes
``vstart``. A CSR read leaves ``VS`` alone. In native mode ``VS`` becomes Dirty
when a bundle with a vector micro-op or a set-length micro-op passes W, and a
later rollback leaves it Dirty, as it does ``FS``.

A vector FP instruction needs ``FS`` not Off as well. It sets ``FS`` to Dirty
when it raises a flag, because that is when it writes ``fflags``, and
``vfmv.f.s`` sets it whenever it retires, because it writes an ``f``
register. Any other vector FP instruction that raises no flag leaves ``FS`` as
it was.

The vector CSRs are user-level CSRs, so any privilege mode can read them
while ``VS`` is not Off. The file ``v0`` to ``v31`` is not reset, like the
scalar files.

.. list-table::
   :header-rows: 1

   * - Number
     - Name
     - Bits
     - Access
     - Reset
     - Contents
   * - 0x008
     - ``vstart``
     - 6:0
     - read/write
     - 0
     - first element (for a segment access, the first segment) that the next
       load or store executes; bits 63:7 read 0 and ignore writes
   * - 0x009
     - ``vxsat``
     - 0
     - read/write
     - 0
     - fixed-point saturation flag, set by a saturating instruction, cleared
       only by a write
   * - 0x00A
     - ``vxrm``
     - 1:0
     - read/write
     - 0
     - fixed-point rounding mode: 0 ``rnu``, 1 ``rne``, 2 ``rdn``, 3 ``rod``
   * - 0x00F
     - ``vcsr``
     - 2:0
     - read/write
     - 0
     - bits 2:1 are ``vxrm`` and bit 0 is ``vxsat``
   * - 0xC20
     - ``vl``
     - 7:0
     - read-only
     - 0
     - vector length, 0 to 128
   * - 0xC21
     - ``vtype``
     - 63, 7:0
     - read-only
     - ``0x8000_0000_0000_0000``
     - bit 63 ``vill``, bit 7 ``vma``, bit 6 ``vta``, bits 5:3 ``vsew``, bits
       2:0 ``vlmul``
   * - 0xC22
     - ``vlenb``
     - 
     - read-only
     - 16
     - VLEN in bytes

A write of ``vl``, ``vtype`` or ``vlenb`` raises an illegal-instruction
exception, as for any read-only CSR number. A CSR write of ``vstart``,
``vxsat``, ``vxrm`` or ``vcsr`` flushes the pipeline like any CSR write, so
the next instruction is decoded with the new value. ``vxsat`` and ``vxrm`` are
the same bits in all views. After reset ``vtype`` holds ``vill`` alone and
``vl`` is 0, so a vector instruction other than a set-length instruction or a
whole-register load or store is illegal until software runs ``vsetvli``,
``vsetivli`` or ``vsetvl``.

vtype and vl
^^^^^^^^^^^^

``vsew`` 0 to 3 selects SEW = 8, 16, 32 or 64, and ``vlmul`` 5, 6, 7, 0, 1, 2
and 3 select LMUL = 1/8, 1/4, 1/2, 1, 2, 4 and 8. A ``vtype`` is supported when
LMUL ≥ SEW/64 and all other bits are zero, and VLMAX is then LMUL × 128 / SEW
(for example 16 at ``e8,m1``, 2 at ``e64,m1``, 128 at ``e8,m8`` and 2 at
``e8,mf8``). ``e16,mf8``, ``e32,mf8``, ``e32,mf4``, ``e64,mf8``, ``e64,mf4``
and ``e64,mf2`` are not supported, nor are ``vlmul = 4``, ``vsew`` of 4 or
more, and any bit of 62:8 set. A set-length instruction that asks for an
unsupported ``vtype`` writes ``vtype`` with ``vill`` alone and ``vl = 0``, and
writes 0 to its ``rd``.

A set-length instruction computes ``vl`` from the application vector length
(AVL) as follows, and writes the new ``vl`` to ``rd``.

.. list-table::
   :header-rows: 1

   * - Form
     - AVL
     - New ``vl``
   * - ``vsetvli``/``vsetvl`` with ``rs1`` not ``x0``
     - ``rs1`` value, unsigned
     - min(AVL, VLMAX)
   * - ``vsetivli``
     - the 5-bit immediate
     - min(AVL, VLMAX)
   * - ``rs1 = x0``, ``rd`` not ``x0``
     - infinite
     - VLMAX
   * - ``rs1 = x0``, ``rd = x0``
     - the current ``vl``
     - ``vl`` unchanged when the new SEW/LMUL ratio equals the old one;
       otherwise, and always while ``vill`` is set, ``vill`` is set and
       ``vl = 0``

So an AVL between VLMAX and 2 × VLMAX gives VLMAX (AVL 6 at ``e32,m1`` gives
4), never ceil(AVL / 2). The last row keeps ``vl`` only when VLMAX stays the
same, and V 1.0 reserves the other case. We set ``vill`` there. A set-length
instruction also sets ``vstart`` to 0, and it is legal while ``vstart`` is not
zero and while ``vill`` is set.

Element policies
^^^^^^^^^^^^^^^^

Elements are body, prestart, tail or masked off as V 1.0 defines them. Only
active body elements are computed, loaded or stored. We treat both agnostic
policies as undisturbed: a tail element, a masked-off element and a prestart
element keep the old value of the destination, whatever ``vta`` and ``vma``
say. A mask result also keeps its tail bits (bits ``vl`` and above) from the
old destination. With ``vl = 0``, or with ``vstart ≥ vl`` for a load or store,
an instruction writes no element, accesses no memory, raises no exception of an
element and sets ``vstart`` to 0. This includes a ``vstart`` past VLMAX (it can
hold up to 127), and for a whole-register access, which ignores ``vl``, a
``vstart`` at or past its element count (NF × 128 / EEW). Its scalar result
still follows V 1.0, so at ``vl = 0`` ``vcpop.m`` writes 0, ``vfirst.m`` writes
-1, a reduction writes nothing, and ``vmv.x.s`` and ``vfmv.f.s``, which do not
depend on ``vl``, write element 0. Whole-register loads, stores and moves do
not depend on ``vl`` or the mask either.

Vector FP instructions round with ``frm`` and accumulate ``fflags`` at W, and
fixed-point instructions round with ``vxrm`` and set ``vxsat`` at W. An FP
reduction, ordered or unordered, adds its elements in element order, starting
from element 0 of ``vs1``, so ``vfredusum`` gives the same result as
``vfredosum``.

Illegal instructions
^^^^^^^^^^^^^^^^^^^^

Each case below raises an illegal-instruction exception in guest mode with
``mtval`` (or ``stval``) holding the instruction, and changes nothing, so
``vstart`` keeps its value. In native mode the same case makes the bundle
illegal (see the native code contract). The decoder checks these cases before
the first part issues, so no part of an illegal instruction executes.

.. list-table::
   :header-rows: 1

   * - Case
     - Illegal instructions
   * - ``mstatus.VS`` Off
     - every vector instruction and vector CSR access
   * - ``mstatus.FS`` Off, or ``frm`` holding 5, 6 or 7
     - every vector FP instruction (``.vf`` forms, ``vfmv.f.s`` and
       ``vfmv.s.f`` included)
   * - ``vtype.vill`` set
     - every vector instruction except the set-length instructions and the
       whole-register loads and stores (``vl<n>re<eew>.v``, ``vs<n>r.v``),
       which do not depend on ``vtype`` (the whole-register moves are illegal)
   * - ``vstart`` not zero
     - every vector instruction except loads, stores and the set-length
       instructions: arithmetic, reductions, mask operations, permutations,
       ``vmv.x.s``, ``vmv.s.x``, ``vfmv.f.s``, ``vfmv.s.f`` and the
       whole-register moves, also when ``vstart ≥ vl``
   * - reserved encoding
     - a ``funct6`` that V 1.0 does not assign in its ``funct3`` group; a load
       or store with ``mew = 1`` or a reserved ``lumop`` or ``sumop``; a
       whole-register load, store or move of a register count other than 1,
       2, 4 or 8; the ``vm`` value that V 1.0 reserves for an instruction
       (``vadc.vvm`` with ``vm = 1``, or ``vm = 0`` on a mask-register logical
       instruction, ``vcompress.vm``, a whole-register move, ``vmv.x.s`` or
       ``vmv.s.x``)
   * - unsupported element width
     - an FP operand or result that is not single or double (every FP
       instruction at SEW 8 or 16, widening FP from SEW 16, ``vfwcvt.f.x.v``
       and ``vfwcvt.f.xu.v`` at SEW 8, ``vfncvt`` to half precision); an
       integer operand wider than 64 bits (widening and narrowing at SEW 64,
       ``vzext``/``vsext`` whose source EEW would be below 8); a load or store
       EEW above 64
   * - unsupported EMUL
     - an operand whose EMUL = (EEW / SEW) × LMUL lies outside 1/8 to 8
       (widening and narrowing at LMUL 8, ``vle64.v`` at ``e8,m2``, whose EMUL
       would be 16, ``vrgatherei16.vv`` at SEW 8 with LMUL 8); with the
       supported ``vtype`` values an EMUL below 1/8 cannot occur; a segment access with
       NF × EMUL above 8, counting a fractional EMUL as 1
   * - register group not aligned
     - a vector operand with EMUL 2, 4 or 8 whose register number is not a
       multiple of its EMUL; a whole-register access or move whose register is
       not a multiple of its register count; a segment access whose group
       would pass ``v31``
   * - destination overlapping ``v0``
     - a masked instruction (``vm = 0``) whose destination group holds ``v0``,
       unless the destination is the scalar of a reduction or a mask other
       than that of ``vmsbf``, ``vmsif`` and ``vmsof`` (so ``vadc``, ``vsbc``,
       ``vmerge`` and ``vfmerge`` with ``vd = v0`` too, and a masked
       ``vmsbf.m v0, v8, v0.t``)
   * - destination overlapping a source of another EEW
     - any overlap, except a narrower destination that lies in the
       lowest-numbered part of the source group, or a narrower source that
       lies in the highest-numbered part of the wider destination group when
       the source EMUL is at least 1. A part is as many registers as the
       narrower group holds, so ``vwadd.vv v4,v6,v10`` at ``e16,m2`` is legal
       (``v6`` and ``v7`` are the upper half of ``v4`` to ``v7``). A mask
       destination counts as the narrower one
   * - other reserved overlaps
     - ``vrgather``, ``vrgatherei16``, ``vslideup``, ``vslide1up``,
       ``vfslide1up``, ``vcompress``, ``viota``, ``vmsbf``, ``vmsif`` and
       ``vmsof`` whose destination overlaps a source group (``vs1`` and
       ``vs2`` where they are vectors); an indexed segment load whose
       destination overlaps its index group

Loads and stores
^^^^^^^^^^^^^^^^

All addressing modes of V 1.0 are supported: unit-stride, strided, indexed
ordered and unordered, segment of NF 2 to 8 in each of these, whole-register,
mask (``vlm.v``, ``vsm.v``) and fault-only-first. An element is accessed,
translated and checked like a scalar access of its width: privilege, ``SUM``,
``MXR``, translation cache protection, code modification of a translated page,
and the store buffer and alias rules of native regions. Only active body
elements access memory, so a tail or masked-off element never faults and never
reaches the bus. Indexed-unordered accesses are performed in element order,
which V 1.0 allows.

.. list-table::
   :header-rows: 1

   * - Element
     - Outcome
   * - address not a multiple of its EEW
     - load or store address-misaligned exception (cause 4 or 6), ``tval`` the
       element's virtual address
   * - any byte in device memory (below ``0x8000_0000``)
     - load or store access fault (cause 5 or 7) at that element; vector
       accesses never reach a device
   * - page fault, access fault or translation cache range
     - the scalar exception of that element, ``tval`` the address of the first
       faulting byte of the element
   * - guest-class store to a translated page
     - the code-modification micro-interrupt, see "Instruction boundaries"

A trap inside a load or store is precise. It is taken at the lowest element
that faults (for a segment access, the lowest segment), with ``vstart`` at that
element and ``mepc`` at the instruction. All active elements below ``vstart``
have completed: their loaded values are in the destination, or their stores
are performed. No store at or past ``vstart`` is performed. A load may have written
destination elements at or past ``vstart``, which V 1.0 allows, and the restart
writes them again. When the handler returns to the instruction, it resumes at
``vstart``, leaves the prestart elements undisturbed and clears ``vstart`` when
it completes.

Segment accesses are executed one range of segments at a time. For a load a
range is 128 / W segments, W being the wider of the data EEW and, for an
indexed access, the index EEW, so that the range's fields and indices each lie
in one register of their group. A store range is smaller still, at most 16 /
NF segments (the native code contract gives the exact rule). Within a
range every field of a load runs up to its own first faulting segment, and the
trap is taken after the range's last field with ``vstart`` at the lowest
faulting segment over all fields. For example, ``vlseg4e8.v v4,(a0)`` with ``vl
= 16`` and bytes from segment 8 on in an unmapped page traps with ``vstart =
8`` after all four fields have loaded segments 0 to 7, so the restart finds
``v4`` to ``v7`` complete below segment 8 (design review, row V1). A segment
store performs the stores of a range only when no field of the range faults,
and otherwise the stores of the segments below the lowest faulting one, so no
segment at or past ``vstart`` is stored. The segment at ``vstart`` is stored by
none of its fields before the trap, which V 1.0 allows.

A fault-only-first load (``vle8ff.v`` to ``vle64ff.v``, segment forms included)
that faults at element 0 traps like any load. When the first fault is at an
element above 0, it raises nothing and sets ``vl`` to the index of that
element, and the elements below it are loaded. The next guest instruction sees
the shorter ``vl``, also when it directly follows the load (design review, row
V2). The load sets ``vl`` only when it shortens it.

Instruction boundaries
^^^^^^^^^^^^^^^^^^^^^^

A vector instruction retires as a whole: ``minstret`` and ``instret`` count it
once, when its last element has completed, and not for a trap inside it.
Interrupts are taken between guest instructions only, never between two
elements of one instruction. An interrupt that becomes pending while a vector
instruction executes, in runahead included, is taken after that instruction has
completed or trapped (row V6). The same holds when the core goes back into the
middle of an instruction, after a runahead exit, a rollback or the return of a
micro-interrupt: a pending interrupt waits for the instruction's last part. A
return from a trap handler to a load or store with ``vstart`` not zero is an
instruction boundary, so an interrupt can be taken there before the restart, as
in the reference. A micro-interrupt is taken at the same boundaries. A code
modification by a vector store is taken at the bundle that holds the store,
before any of that bundle's elements is stored, with ``fwresumepc`` at the
instruction and ``vstart`` at the first element of the bundle (for a segment
store, the first segment of its range, whose earlier field parts are not stored
either).

The translation lookup is not used at the target of a return into a load or
store with ``vstart`` not zero (a trap return, a rollback, a runahead exit or a
micro-interrupt return), so a restarted load or store always runs in guest
mode. A region runs with the ``vtype`` in force when it was entered, and a
region that depends on it checks it with a ``vtype`` guard, which rolls the
region back when it differs. The native code contract gives the micro-ops.

Choices checked against the reference
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The choices above were run on the reference simulator (Spike from its Python
package, ``--isa=rv64gcv_zvl128b --priv=msu``) with a hand-written program and
its commit log, and it behaves as stated in each case below.

* With ``vstart = 1``, ``vadd.vv``, ``vmv.x.s``, ``vmv.s.x``, ``vmv1r.v``,
  ``vcpop.m``, ``vfmv.f.s``, ``vredsum.vs``, ``vid.v`` and ``vcompress.vm``
  raise an illegal instruction and leave ``vstart`` at 1, also with
  ``vstart ≥ vl``. ``vle32.v``, ``vse32.v``, ``vlse32.v``, ``vl1re32.v`` and
  ``vsetvli`` execute and clear ``vstart``.
* ``vfredusum.vs`` over single elements ``1e30, 1, -1e30, 1`` with a zero start
  gives 1.0, the element-order sum, where a pairwise tree gives 0 or 2.
* A masked ``vadd.vv`` with ``ta, ma`` at ``vl = 2`` leaves the masked-off
  element and the tail as they were, and ``vmseq.vv`` and ``vmand.mm`` keep
  the tail bits of their destination. At ``vl = 0`` ``vcpop.m`` writes 0 and
  ``vfirst.m`` writes -1.
* ``vstart`` keeps bits 6:0 of a write of all ones (0x7F). ``vtype`` reads
  ``vill`` alone after reset, with ``vl = 0``. AVL 6 at ``e32,m1`` gives
  ``vl = 4``.
* ``vsetvl`` with ``vlmul = 4``, ``vsew = 4``, bit 8 set, ``e64`` at ``mf8``,
  ``mf4`` and ``mf2``, and ``e32`` at ``mf8`` and ``mf4`` sets ``vill`` with
  ``vl = 0``, and ``e8,mf8`` is accepted with ``vl = 2``. ``vsetvli x0,x0``
  from ``e32,m1`` to ``e16,m1`` sets ``vill``, and so does ``vsetvli x0,x0``
  while ``vill`` is set.
* ``vle32.v`` at an address one byte past a word raises a load
  address-misaligned exception with ``vstart = 0``.
* ``vle8.v`` of 16 bytes whose last 8 lie past the end of memory takes a load
  access fault with ``vstart = 8`` and elements 0 to 7 loaded, ``vle8ff.v`` on
  the same bytes sets ``vl = 8`` and raises nothing, and ``vlseg2e8.v`` with
  its segment 6 past the end traps with ``vstart = 6``.
* With ``VS`` Off, ``vadd.vv`` and reads of ``vl`` and ``vlenb`` are illegal.
  ``vsetvli`` and ``vse32.v`` set ``VS`` to Dirty. A ``vfadd.vv`` that raises
  no flag leaves ``FS`` at Initial, and with ``FS`` Off or ``frm = 5`` it is
  illegal.
* ``vfmv.f.s`` sets ``FS`` from Initial to Dirty without raising a flag. A
  ``vle32.v`` that traps at element 0, misaligned or past the end of memory,
  sets ``VS`` from Initial to Dirty.
* With ``vtype`` holding ``vill`` after reset, ``vs1r.v`` and ``vl1re8.v``
  execute, and ``vmv1r.v``, ``vlm.v`` and ``vmv.x.s`` are illegal.
* With ``vl = 4`` at ``e32,m1`` and ``vstart = 5``, ``vle32.v`` and
  ``vse32.v`` access nothing and clear ``vstart``.
* ``vse8.v`` of 16 bytes whose last 8 lie past the end of memory stores the
  first 8 and traps with ``vstart = 8``. ``vsse32.v`` with ``vl = 4`` whose
  element 2 lies past the end stores elements 0 and 1 and traps with ``vstart
  = 2``.
* ``vredsum.vs v1,v2,v4`` at ``e32,m2`` with ``vl = 3``, ``v2`` counting up
  from 0 and ``v4[0] = 1``, writes 4 to element 0 of ``v1``, although the
  second register of ``vs2`` holds no body element.
* At ``e8,m2`` with ``vl = 32``, ``vslidedown.vi`` by 31 writes zero to
  elements 1 to 31, and ``vrgather.vv`` with every index 32 writes zero to
  every element.

The reference stores the fields of a faulting segment that precede the faulting
field, where we store none of that segment. The two differ in memory only in
the bytes of that segment, until the restart stores it. The reference also
stores a segment store segment by segment, where we store it field by field
within a range, so when fields of two segments overlap a different field's data
is left in memory. For example, ``vssseg2e8.v v4,(a0),a1`` with ``vl = 2``,
``a1 = 1``, ``v4 = {10, 11}`` and ``v5 = {0, 1}`` leaves 11 at ``a0 + 1`` in
the reference and 0 here. V 1.0 does not order the elements of a strided or
unordered indexed access. It does order the segments of an ordered indexed
segment store, and there we depart from it knowingly: the difference shows only
in the data left where fields of two segments overlap, because a vector access
never reaches a device. Overlapping segment stores are checked by self-checking
tests rather than against the reference. The reference also treats device
memory as memory, so a vector access to a device is checked by self-checking
tests rather than against the reference.

Memory ordering
---------------

The core keeps RISC-V's RVWMO order and is stronger in most places: loads and
stores to main memory are performed in program order as seen by this hart, and
no store becomes visible before it commits. The table gives the outcome
wherever two requests meet on one address or resource.

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - store, then a load of the same bytes, any distance
     - the load returns the store's data from the store buffer when the youngest older store covers every byte and no overlapping store was made through another virtual index (up to two cycles late while the store's data is on its way), otherwise after the overlapping stores have drained. In native mode a load that cannot forward from a gated store rolls the region back.
   * - store then load in one native bundle, overlapping
     - illegal bundle (rollback) whenever they overlap. The guest decoder never pairs a store with a later load.
   * - load then store in one bundle
     - the load returns the value from before the store
   * - protected load, then a checking store naming its entry, overlapping
     - alias fault on the store's bundle (rollback), whether the load is in the table or in flight between the store's bundle and W; a load in ``LS1`` over the ``LS0`` store of its own bundle makes the bundle illegal instead; an alias fault on the last store before a commit point rolls back to the previous commit point and no store of the region reaches the D-cache or the bus
   * - commit of region R, against alias entries
     - clears the entries of region R only; entries of younger regions stay; a rollback or runahead exit clears every entry
   * - two protected loads of one bundle with the same entry index
     - the ``LS1`` load's range is the entry's range
   * - guest-class access touching the translation cache range
     - load access fault (load, LR) or store access fault (store, AMO, SC), precise in guest mode, rollback and then the precise fault in native mode; native-class accesses are not checked
   * - guest-class store, AMO or SC to a page whose translated bit is set
     - code-modification event before the store is written to the store buffer: the micro-interrupt in guest mode, a rollback in native mode; not checked in firmware context
   * - native-class access in a guest bundle
     - illegal instruction exception
   * - load or store to device memory in a native region bundle
     - rollback, after which the guest code makes a guest-class access. A native-class device access is possible only in firmware context
   * - two loads in one bundle
     - independent; LS0 is older
   * - two stores in one bundle
     - LS0 is older and drains first
   * - store drain against a refill of its line
     - the drain waits until the line is allocated
   * - refill against a writeback of the same line
     - the refill is sent only after the writeback's write response has returned
   * - refill of a line already being refilled (data or walker)
     - merged into the refill in flight (loads, stores and page walks alike), so a line is never fetched twice
   * - store to a page table, then a walk
     - a walk reads through the D-cache and sees every store that has drained; SFENCE.VMA drains the store buffer first, so every walk after it sees every earlier store. A walk before the SFENCE.VMA may see the old or the new entry, as RISC-V permits
   * - walk in flight across SFENCE.VMA
     - its result is dropped and the walk restarts
   * - lookup refill queued or in flight across a TLC invalidate, L1 TLB flush, SFENCE.VMA or micro-interrupt entry
     - a refill whose bucket read has not been sent is dropped at once. A sent one keeps its queue slot until its last beat returns and then installs nothing, so misses right after the flush can find the queue full
   * - lookup miss for a target and privilege that is already queued, in flight or waiting to be installed
     - no second bucket read is sent
   * - lookup miss while all eight queue slots are taken
     - the miss is dropped and the target is looked up again at its next visit
   * - prefetch request or prefetch refill against a demand access, a store, an eviction, a clean, a flush or a reset
     - see the ordering table of "Stride prefetcher"
   * - device loads and stores
     - in program order with each other. Within one bundle the loads are performed before the stores, so a device load is read before a device store of its own bundle is written, whatever their slots. A store that must come first goes in an earlier bundle. A device load is sent only when it is the oldest operation and older stores have drained, and is performed exactly once. Once its read has been sent, the load completes (it retires, or takes the load access fault of an error response) before anything discards its bundle, so an interrupt that becomes pending meanwhile is taken after it and runahead does not start on its bundle. Runahead never reads a device. No read is sent for a device load that an exception of another access in its bundle already discards. In a native bundle (firmware context) the ``LS0`` device load is read only once the ``LS1`` load can no longer fault, so a refill error of ``LS1`` discards the bundle before any read. A native bundle with device loads in both ``LS0`` and ``LS1`` is illegal (cause 33, with the ``LS1`` load's address), and neither is read
   * - FENCE
     - completes when every older store has drained
   * - FENCE.I
     - drains the store buffer, writes back every dirty line, waits for the write responses, then invalidates the I-cache; later fetches see every earlier store
   * - atomic or LR/SC
     - performed in the D-cache after the store buffer has drained; one reservation, lost on a trap, an SC, or an eviction of its line; an atomic to device memory raises a store access fault
   * - misaligned load, store or atomic
     - raises the misaligned exception of its kind; there is no hardware misaligned access
   * - vector store, then a scalar or vector load of some of its bytes
     - the store buffer rule above, applied to each pass of a vector load: it
       forwards only when one older entry covers every active byte of the
       pass. A unit-stride vector store takes one entry per doubleword of its
       window, so a vector load of a whole window that a vector store has just
       written waits for the drain (guest mode) or rolls the region back while
       the store is gated (native mode)
   * - vector store and load in one native bundle, the load in ``LS1``,
       overlapping
     - illegal bundle, as for scalar accesses
   * - elements of one vector store to the same bytes (an indexed store with a
       repeated index, a stride of 0), not a segment store
     - performed in element order, so the highest active element's data is
       left in memory, for ordered and unordered indexed stores alike
   * - fields of a segment store to the same bytes (a stride or index step
       smaller than the segment)
     - performed range by range, within a range field by field, and within a
       field in segment order, so the field performed last is left in memory.
       This differs from the reference where fields of two segments overlap
       (see "Choices checked against the reference")
   * - parts of one vector instruction in ``LS0`` and ``LS1`` of one bundle
     - ``LS0`` holds the lower elements and is older in memory order
   * - vector store whose part meets a full store buffer
     - guest mode: the part waits in E3 for entries to drain; native mode: a
       part whose gated entries do not fit rolls the region back
   * - protected vector load, then a checking store that names its entry
     - the part holds its entry and the next one, one per pass, and a store
       that names the first is checked against both (design review, rows V3
       and V24), with the alias fault outcome of a scalar protected load; a
       store that names a scalar protected load's entry checks that entry
       alone
   * - vector store that faults, in either part of a bundle or in a segment
       store range
     - only the elements (for a segment store, the segments) below the lowest
       faulting one are stored, those of the other part of the bundle
       included; none at or past ``vstart`` reaches the cache or the bus
   * - fault-only-first load that shortens ``vl``, and younger instructions
     - every younger bundle is discarded and fetch restarts after the load, so
       no younger instruction runs with the old ``vl``; in native mode the
       region rolls back and the load runs again in guest mode
   * - vector access to device memory
     - access fault at the element; never performed
   * - vector store in runahead
     - written to the runahead store cache element by element; never reaches
       the store buffer, the cache or the bus
