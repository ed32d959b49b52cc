# Top-level tests: programs, reference runs, simulations and figures.
# Included by the project Makefile; run from the repository root.

ifndef sim_run
include tools/tools.mk
endif

TOP_BUILD ?= build/top
TOP_PROG := $(TOP_BUILD)/prog
TOP_RUN := $(TOP_BUILD)/run
TOP_CASES := dv/tests/cases
TOP_SCRIPTS := dv/scripts
# The design with its bound checkers, so that their assertions run too
TOP_CORE_LIST ?= rtl/lod_core.f
TOP_CHECKER_LIST ?= $(wildcard rtl/lod_checkers.f formal/lod_formal_checkers.f)
TOP_TB_LIST ?= dv/tb/tb.f
PYTHON ?= python3

RISCV_PREFIX ?= riscv64-unknown-elf-
RISCV_CC := $(RISCV_PREFIX)gcc
RISCV_NM := $(RISCV_PREFIX)nm
RISCV_CFLAGS := -march=rv64gc -mabi=lp64d -O2 -mcmodel=medany -nostdlib -ffreestanding \
  -fno-builtin -fno-tree-loop-distribute-patterns -Wall -I$(TOP_CASES) -Isw
RISCV_LDFLAGS := -T $(TOP_CASES)/link.ld -Wl,--no-warn-rwx-segments -lgcc
# PREFETCH=value builds every program to write it to dbtprefetch before main, for
# figure and self-checking runs in a build folder of their own, for example
# make TOP_BUILD=build/top_prefetch PREFETCH=0x441 runahead-figure
ifdef PREFETCH
RISCV_CFLAGS += -DLOD_PREFETCH=$(PREFETCH)
endif
TOP_RUNTIME := $(TOP_CASES)/crt0.S $(TOP_CASES)/lib.c $(TOP_CASES)/lib.h $(TOP_CASES)/link.ld $(TOP_CASES)/supervisor.h sw/lod_csr.h
TOP_SOURCES := $(wildcard rtl/*.sv rtl/*.f) $(wildcard dv/tb/*.sv dv/tb/*.f dv/model/*.sv)

# Test table: program, check, seed, start state and plusargs per test.
# A check is spike (commit log against the reference), self (the program's
# exit code) or a figure name for figures.py.
TOP_SPIKE_TESTS := hello sort crc matmul compressed memcpy atomics fp traps vm fencei \
  store_load miss_write miss_dep lockstep random_1 random_2 random_3 random_4 \
  sort_slow_memory memcpy_interleave hello_random_start random_1_random_start
TOP_SELF_TESTS := device interrupts axi_error reset_traffic dbt_csr pf_smoke
TOP_FIGURE_TESTS := ipc branch_nfp branch_btb runahead_64 runahead_4k

# Directed cases of the design review and of the ordering models
TOP_SPIKE_TESTS += held_drain held_drain_backpressure pte_store_walk sfence_walk synonym \
  forward_late writeback_refill trap_retry
TOP_SPIKE_TESTS += walk_asid_restart walk_handover
# Walks that end in a page or access fault at each level
TOP_SPIKE_TESTS += walk_faults
# Page-table reads that end in a bus error
TOP_SELF_TESTS += walk_bus_error
TOP_ARGS_walk_bus_error := +slverr_low=80c00000 +slverr_high=80c00fff
TOP_SPIKE_TESTS += mshr_full_pair
TOP_SELF_TESTS += device_runahead store_refill_error tc_range runahead_bundles
# Device counter reads under interrupts raised at every cycle offset over the
# loads (MEI, MTI, and SEI and STI in S-mode), the device load alone and in
# either place of a pair, at device latencies of 1 to 12 cycles
TOP_SELF_TESTS += device_irq device_irq_backpressure
TOP_ARGS_device_irq := +device_latency=1 +device_latency_high=12 +ready_percent=100 +valid_percent=100 \
  +time_divider=1
TOP_PROGRAM_device_irq_backpressure := device_irq
TOP_ARGS_device_irq_backpressure := +device_latency=1 +device_latency_high=12 +ready_percent=50 +valid_percent=50 \
  +time_divider=1
TOP_SEED_device_irq_backpressure := 2
# Guest device reads behind a FENCE, which go out from E4: under MEI and MTI
# swept over the cycles after arming, and beside missing loads with runahead on
TOP_SELF_TESTS += device_early_irq device_early_runahead
TOP_ARGS_device_early_irq := +device_latency=1 +device_latency_high=12 +ready_percent=100 +valid_percent=100 \
  +time_divider=1
TOP_ARGS_device_early_runahead := +l2_latency=150 +dram_latency=250 +device_latency=60
# Device counter loads paired with an illegal instruction, a misaligned or
# out-of-range load or store, a device read that ends in a bus error, ECALL or
# EBREAK, on either side of the pair
TOP_SELF_TESTS += device_pair_fault
TOP_ARGS_device_pair_fault := +device_latency=1 +device_latency_high=12 +ready_percent=60 +valid_percent=60

# Load/store unit smoke tests
TOP_SELF_TESTS += lsu_tc_edges
# Directed cases of the store checks, eviction, faults and bus errors
TOP_SPIKE_TESTS += dirty_evict dirty_evict_backpressure store_fault asid_walk vm_page0
TOP_SELF_TESTS += write_error tc_guest_paths
TOP_FIGURE_TESTS += btb_set btb_ways ipc_jalr ipc_jalr_pairs return_stack runahead_prefetch runahead_gather

# Feature tests: runahead corner cases, profiling, alias checks, code
# modification and translation cache protection
TOP_SELF_TESTS += runahead_interrupt runahead_mispredict runahead_mispredict_100 runahead_mispredict_returns
# Lookup refills of the front end in guest mode
TOP_SELF_TESTS += native_fetch_refill native_fetch_lookup_error
# Directed native smoke programs of the commit unit
TOP_SELF_TESTS += native_commit_smoke
# Return stack repair: wrong-path calls and returns, mispredicted returns and
# a call chain deeper than the stack
TOP_FIGURE_TESTS += return_wrong_path
TOP_SELF_TESTS += return_mispredict return_wrap
# Calls that only the decoder finds, then returns the predictor holds
TOP_SELF_TESTS += return_cold_call
# A direct call and a register jump with one target share a fetch block and
# the history before it, and neither may mispredict
TOP_SELF_TESTS += call_indirect_alias
# Prefetch fills against the memory ordering rules, one per race and per
# counterexample of the prefetch model (Memory ordering, section "Prefetch fills").
# The join tests read one failing line many times, so the bench's L2 is given
# the DRAM latency to keep each of its refills outstanding long enough to join.
PF_MODEL_TESTS := pf_model_error_silent pf_model_join_error pf_model_join_runahead \
  pf_model_stale_check pf_model_drain_race pf_model_dirty_victim pf_model_synonym \
  pf_model_reset pf_model_cap
TOP_SELF_TESTS += $(PF_MODEL_TESTS)

# A tag check takes no cycle from a load held in E2 outside a refill wait, so
# a dense load block behind store drains runs as fast with the prefetcher on
TOP_SELF_TESTS += pf_check_cost
TOP_ARGS_pf_check_cost := +ready_percent=100 +valid_percent=100

# Prefetch figure: the strided kernel with the prefetcher off and on, and
# runahead off and on, 150-cycle memory, the array watched line by line
PF_FIGURE_TESTS := pf_figure_base pf_figure_prefetch pf_figure_runahead pf_figure_both
TOP_FIGURE_TESTS += $(PF_FIGURE_TESTS)
PF_FIGURE_FLAGS_base := -DPREFETCH=0 -DRUNAHEAD=0
PF_FIGURE_FLAGS_prefetch := -DPREFETCH=1 -DRUNAHEAD=0
PF_FIGURE_FLAGS_runahead := -DPREFETCH=0 -DRUNAHEAD=1
PF_FIGURE_FLAGS_both := -DPREFETCH=1 -DRUNAHEAD=1
PF_MEMORY_150 := +l2_latency=150 +dram_latency=150 +ready_percent=100 +valid_percent=100
$(foreach t,$(PF_FIGURE_TESTS),$(eval TOP_ARGS_$(t) := $(PF_MEMORY_150) +watch_low=81000000 +watch_high=81007fff))
TOP_CHECK_pf_figure_base := prefetch-kernel
TOP_CHECK_pf_figure_runahead := prefetch-kernel
TOP_CHECK_pf_figure_prefetch := prefetch-kernel-used
TOP_CHECK_pf_figure_both := prefetch-kernel-used

# Runahead over a list at a 256-byte stride, where each load's address comes
# from the previous node: with the prefetcher the episodes request the
# predicted lines (the runahead prefetch figure, at least 4 in one episode),
# without it no line of the list is read in runahead
TOP_FIGURE_TESTS += pf_runahead_chase
TOP_SELF_TESTS += pf_runahead_chase_off
TOP_CHECK_pf_runahead_chase := prefetch
TOP_ARGS_pf_runahead_chase := $(PF_MEMORY_150)
# The same list with no node cached before the walk: the stride is learnt
# across the episodes' replays
TOP_FIGURE_TESTS += pf_runahead_chase_cold
TOP_CHECK_pf_runahead_chase_cold := prefetch
TOP_ARGS_pf_runahead_chase_cold := $(PF_MEMORY_150)
TOP_ARGS_pf_runahead_chase_off := $(PF_MEMORY_150)
TOP_EXPECT_pf_runahead_chase_off := lines: [0-9]* refills of [0-9]* lines in the watched range, 0 in runahead

# Reset of the core and the memory while prefetches are outstanding, with the
# memory's readies high through reset and the interrupt lines raised just
# after it
TOP_SELF_TESTS += pf_reset
TOP_ARGS_pf_reset := $(PF_MEMORY_150) +reset_pulse_at=20000 +reset_pulse_refills=5 +irq_after_reset=1
TOP_EXPECT_pf_reset := reset pulse at cycle

# The guest IPC and runahead figures with the prefetcher on
TOP_FIGURE_TESTS += pf_ipc pf_runahead_64 pf_runahead_4k
TOP_CHECK_pf_ipc := ipc
TOP_ARGS_pf_ipc := $(TOP_ARGS_ipc)
TOP_CHECK_pf_runahead_64 := runahead
TOP_CHECK_pf_runahead_4k := runahead
TOP_ARGS_pf_runahead_64 := $(TOP_ARGS_runahead_64)
TOP_ARGS_pf_runahead_4k := $(TOP_ARGS_runahead_64)
# Late register read: producers and consumers of every read stage swept over
# 0 to 15 filler instructions (review row 19), two writes of one register
# read behind them (the same register number in both files included), and
# the sweep again with missing loads dropped among the fillers and random
# memory timing, so that stages hold while their producers drain (row 20)
LATE_READ_TESTS := late_read_distance late_read_rewrite late_read_hold late_read_hold_slow
TOP_SPIKE_TESTS += $(LATE_READ_TESTS)
LATE_READ_OPTIONS_late_read_distance := --kind distance
LATE_READ_OPTIONS_late_read_rewrite := --kind rewrite --distances 11
LATE_READ_OPTIONS_late_read_hold := --kind hold --distances 13 --seed 3
TOP_ARGS_late_read_hold := +l2_latency=40 +dram_latency=90 +ready_percent=50 +valid_percent=60
TOP_PROGRAM_late_read_hold_slow := late_read_hold
TOP_ARGS_late_read_hold_slow := +l2_latency=120 +dram_latency=200 +ready_percent=25 +valid_percent=30
TOP_SEED_late_read_hold_slow := 7

# Boot address taken as reset ends: boot_address moves 1, 10 or 500 cycles
# after reset to a word that ends the test with exit code 0xb0, and the bench
# checks the first instruction read after each reset. boot_change_reset ends
# its mid-traffic reset with a third value, which holds a jump to the program,
# and boot_high boots a program linked above the memory base.
BOOT_CHANGE_TESTS := boot_change_1 boot_change_10 boot_change_500 boot_change_reset
TOP_SELF_TESTS += $(BOOT_CHANGE_TESTS) boot_high
$(foreach t,$(BOOT_CHANGE_TESTS),$(eval TOP_PROGRAM_$(t) := reset_traffic))
$(foreach t,$(BOOT_CHANGE_TESTS) boot_high,$(eval TOP_EXPECT_$(t) := tb: 1 first instruction reads after reset checked))
TOP_ARGS_boot_change_1 := +boot_address_later=80800000 +boot_change_after=1
TOP_ARGS_boot_change_10 := +boot_address_later=80800000 +boot_change_after=10
TOP_ARGS_boot_change_500 := +boot_address_later=80800000 +boot_change_after=500
TOP_ARGS_boot_change_reset := +reset_pulse_at=3000 +ready_percent=100 +valid_percent=100 +boot_address_pulse=80400040 \
  +boot_address_later=80800000 +boot_change_after=500
TOP_EXPECT_boot_change_reset := tb: 2 first instruction reads after reset checked
TOP_ARGS_boot_high := +boot_address=80200000 +boot_address_later=80000000 +boot_change_after=10

TOP_TESTS := $(TOP_SPIKE_TESTS) $(TOP_SELF_TESTS) $(TOP_FIGURE_TESTS)

TOP_PROGRAM_sort_slow_memory := sort
TOP_ARGS_sort_slow_memory := +l2_latency=40 +dram_latency=150 +ready_percent=30 +valid_percent=40
TOP_PROGRAM_memcpy_interleave := memcpy
TOP_ARGS_memcpy_interleave := +interleave=1 +ready_percent=50
TOP_PROGRAM_hello_random_start := hello
TOP_START_hello_random_start := random
TOP_SEED_hello_random_start := 11
TOP_PROGRAM_random_1_random_start := random_1
TOP_START_random_1_random_start := random
TOP_SEED_random_1_random_start := 12
TOP_ARGS_store_load := +dram_latency=100
TOP_ARGS_miss_write := +dram_latency=100
TOP_ARGS_miss_dep := +dram_latency=100 +ready_percent=90
TOP_ARGS_mshr_full_pair := +dram_latency=300 +hang_cycles=5000
TOP_ARGS_lockstep := +ready_percent=90 +valid_percent=95
TOP_SEED_random_2 := 2
TOP_SEED_random_3 := 3
TOP_SEED_random_4 := 4

TOP_ARGS_interrupts := +irq_period=300 +time_divider=4
TOP_ARGS_axi_error := +slverr_low=80800000 +slverr_high=808000ff +decerr_low=40000800 +decerr_high=40000fff
TOP_ARGS_reset_traffic := +reset_pulse_at=3000 +ready_percent=100 +valid_percent=100 +irq_after_reset=1
TOP_EXPECT_reset_traffic := reset pulse at cycle

TOP_ARGS_held_drain := +l2_latency=120 +dram_latency=200
TOP_PROGRAM_held_drain_backpressure := held_drain
TOP_ARGS_held_drain_backpressure := +l2_latency=200 +dram_latency=300 +ready_percent=30 +valid_percent=40
TOP_ARGS_pte_store_walk := +l2_latency=150 +dram_latency=250
TOP_ARGS_sfence_walk := +l2_latency=200 +dram_latency=300
TOP_ARGS_walk_asid_restart := +l2_latency=200 +dram_latency=300
TOP_ARGS_walk_handover := +l2_latency=100 +dram_latency=600
TOP_ARGS_synonym := +l2_latency=150 +dram_latency=250
TOP_ARGS_forward_late := +dram_latency=100
TOP_ARGS_writeback_refill := +dram_latency=150 +device_latency=120 +ready_percent=25 +valid_percent=20
TOP_ARGS_trap_retry := +l2_latency=100 +dram_latency=200
TOP_ARGS_device_runahead := +l2_latency=150 +dram_latency=250
TOP_ARGS_store_refill_error := +slverr_low=80900000 +slverr_high=809000ff +dram_latency=150
TOP_ARGS_native_fetch_refill := +l2_latency=60 +dram_latency=120
TOP_ARGS_native_fetch_lookup_error := +slverr_low=80700000 +slverr_high=807003ff
TOP_ARGS_runahead_bundles := +l2_latency=150 +dram_latency=150 +ready_percent=100 +valid_percent=100
TOP_ARGS_dirty_evict := +l2_latency=120 +dram_latency=200 +ready_percent=100 +valid_percent=100
TOP_PROGRAM_dirty_evict_backpressure := dirty_evict
TOP_ARGS_dirty_evict_backpressure := +l2_latency=60 +dram_latency=150 +ready_percent=40 +valid_percent=50
TOP_ARGS_write_error := +write_error_low=80b00000 +write_error_high=80b0ffff
TOP_ARGS_asid_walk := +l2_latency=150 +dram_latency=250
TOP_ARGS_tc_guest_paths := +hang_cycles=100000
TOP_CHECK_btb_set := bubble-btb
TOP_CHECK_btb_ways := bubble-btb
TOP_CHECK_ipc_jalr := ipc
TOP_ARGS_ipc_jalr := +ready_percent=100 +valid_percent=100
TOP_PROGRAM_ipc_jalr_pairs := ipc_jalr
TOP_CHECK_ipc_jalr_pairs := pairs
TOP_ARGS_ipc_jalr_pairs := $(TOP_ARGS_ipc_jalr)
TOP_CHECK_return_stack := returns
TOP_CHECK_return_wrong_path := returns
TOP_EXPECT_return_mispredict := return 20/[0-9]* mispredicted/resolved
TOP_EXPECT_return_wrap := branches: 0 return mispredicts outside
TOP_EXPECT_return_cold_call := return 0/[0-9]* mispredicted/resolved
TOP_EXPECT_call_indirect_alias := jalr 0/[1-9][0-9]* call 0/[1-9][0-9]* return
TOP_CHECK_runahead_prefetch := prefetch
TOP_PROGRAM_runahead_prefetch := runahead_64
TOP_ARGS_runahead_prefetch := +l2_latency=150 +dram_latency=150 +ready_percent=100 +valid_percent=100
TOP_CHECK_runahead_gather := prefetch
TOP_ARGS_runahead_gather := $(TOP_ARGS_runahead_prefetch)

TOP_ARGS_pf_model_error_silent := +slverr_low=81800200 +slverr_high=818003ff +dram_latency=200
TOP_ARGS_pf_model_join_error := +slverr_low=818101c0 +slverr_high=8181023f +l2_latency=300 +dram_latency=300
TOP_ARGS_pf_model_join_runahead := +slverr_low=818301c0 +slverr_high=818301ff +l2_latency=300 +dram_latency=300
TOP_ARGS_pf_model_stale_check := +l2_latency=40 +dram_latency=400
TOP_ARGS_pf_model_drain_race := +l2_latency=60 +dram_latency=150
TOP_ARGS_pf_model_dirty_victim := +l2_latency=60 +dram_latency=150 +ready_percent=30 +valid_percent=40
TOP_ARGS_pf_model_synonym := +l2_latency=100 +dram_latency=200 +ready_percent=40 +valid_percent=50
TOP_ARGS_pf_model_reset := +reset_pulse_at=150000 +l2_latency=60 +dram_latency=150 +ready_percent=100 +valid_percent=100
TOP_EXPECT_pf_model_reset := reset pulse at cycle
TOP_ARGS_pf_model_cap := +dram_latency=400 +ready_percent=100 +valid_percent=100
$(foreach t,$(PF_MODEL_TESTS),$(eval $(TOP_PROG)/$(t).elf: $(TOP_CASES)/pf_model.h))

TOP_ARGS_runahead_interrupt := +l2_latency=150 +dram_latency=150 +ready_percent=100 +valid_percent=100
TOP_ARGS_runahead_mispredict := $(TOP_ARGS_runahead_interrupt)
TOP_PROGRAM_runahead_mispredict_100 := runahead_mispredict
TOP_ARGS_runahead_mispredict_100 := +l2_latency=100 +dram_latency=100 +ready_percent=100 +valid_percent=100
TOP_EXPECT_runahead_interrupt := monitor: [1-9][0-9]* interrupts taken that ended runahead
# The same sweep, passing only with no return mispredicted after the episodes
TOP_PROGRAM_runahead_mispredict_returns := runahead_mispredict
TOP_ARGS_runahead_mispredict_returns := $(TOP_ARGS_runahead_interrupt)
TOP_EXPECT_runahead_mispredict_returns := return 0/[1-9][0-9]* mispredicted/resolved

TOP_CHECK_ipc := ipc
TOP_ARGS_ipc := +ready_percent=100 +valid_percent=100
TOP_CHECK_branch_nfp := bubble-nfp
TOP_CHECK_branch_btb := bubble-btb
TOP_CHECK_runahead_64 := runahead
TOP_CHECK_runahead_4k := runahead
TOP_ARGS_runahead_64 := +l2_latency=150 +dram_latency=150 +ready_percent=100 +valid_percent=100
TOP_ARGS_runahead_4k := $(TOP_ARGS_runahead_64)

top_program = $(or $(TOP_PROGRAM_$(1)),$(1))
top_check = $(or $(TOP_CHECK_$(1)),$(if $(filter $(1),$(TOP_SELF_TESTS)),self,spike))
top_seed = $(or $(TOP_SEED_$(1)),1)
# Design, checkers and bench of every core run, the warm-up's included, so
# that all of them compile to the same cache entry
TOP_SIM_FILES = -f $(TOP_CORE_LIST) $(addprefix -f ,$(TOP_CHECKER_LIST)) -f $(TOP_TB_LIST)
top_sim_args = $(TOP_SIM_FILES) +image=$(TOP_PROG)/$(call top_program,$(1)).hex \
  +commit_log=$(TOP_RUN)/$(1).commit +store_log=$(TOP_RUN)/$(1).stores $(TOP_ARGS_$(1)) $$(cat $(TOP_PROG)/$(call top_program,$(1)).window)
top_simulate = $(if $(filter random,$(TOP_START_$(1))),\
  $(call sim_run_random,$(call top_sim_args,$(1)),lod_tb_top,$(call top_seed,$(1)),lod_core),\
  $(call sim_run_shared,$(call top_sim_args,$(1)),lod_tb_top,$(call top_seed,$(1))))

.PHONY: test-top ipc runahead-figure prefetch-figure spike-logs mem-selftest compare-selftest top-programs

# Programs
$(TOP_PROG) $(TOP_RUN):
	mkdir -p $@

$(TOP_PROG)/%.elf: $(TOP_CASES)/%.c $(TOP_RUNTIME) | $(TOP_PROG)
	$(RISCV_CC) $(RISCV_CFLAGS) $(TOP_CASES)/crt0.S $(TOP_CASES)/lib.c $< -o $@ $(RISCV_LDFLAGS)

$(TOP_PROG)/%.elf: $(TOP_CASES)/%.S $(TOP_RUNTIME) | $(TOP_PROG)
	$(RISCV_CC) $(RISCV_CFLAGS) $(TOP_CASES)/crt0.S $(TOP_CASES)/lib.c $< -o $@ $(RISCV_LDFLAGS)

$(TOP_PROG)/runahead_64.elf: $(TOP_CASES)/runahead.S $(TOP_RUNTIME) | $(TOP_PROG)
	$(RISCV_CC) $(RISCV_CFLAGS) -DSTRIDE=64 $(TOP_CASES)/crt0.S $(TOP_CASES)/lib.c $< -o $@ $(RISCV_LDFLAGS)

$(TOP_PROG)/runahead_4k.elf: $(TOP_CASES)/runahead.S $(TOP_RUNTIME) | $(TOP_PROG)
	$(RISCV_CC) $(RISCV_CFLAGS) -DSTRIDE=4096 $(TOP_CASES)/crt0.S $(TOP_CASES)/lib.c $< -o $@ $(RISCV_LDFLAGS)

$(TOP_PROG)/pf_figure_%.elf: $(TOP_CASES)/prefetch_kernel.c $(TOP_CASES)/prefetch.h $(TOP_RUNTIME) | $(TOP_PROG)
	$(RISCV_CC) $(RISCV_CFLAGS) $(PF_FIGURE_FLAGS_$*) $(TOP_CASES)/crt0.S $(TOP_CASES)/lib.c $< -o $@ $(RISCV_LDFLAGS)

$(TOP_PROG)/pf_runahead_chase.elf: $(TOP_CASES)/prefetch_chase.S $(TOP_RUNTIME) | $(TOP_PROG)
	$(RISCV_CC) $(RISCV_CFLAGS) -DPREFETCH=1 $(TOP_CASES)/crt0.S $(TOP_CASES)/lib.c $< -o $@ $(RISCV_LDFLAGS)

$(TOP_PROG)/pf_runahead_chase_cold.elf: $(TOP_CASES)/prefetch_chase.S $(TOP_RUNTIME) | $(TOP_PROG)
	$(RISCV_CC) $(RISCV_CFLAGS) -DPREFETCH=1 -DWARM=0 $(TOP_CASES)/crt0.S $(TOP_CASES)/lib.c $< -o $@ $(RISCV_LDFLAGS)

$(TOP_PROG)/pf_runahead_chase_off.elf: $(TOP_CASES)/prefetch_chase.S $(TOP_RUNTIME) | $(TOP_PROG)
	$(RISCV_CC) $(RISCV_CFLAGS) -DPREFETCH=0 $(TOP_CASES)/crt0.S $(TOP_CASES)/lib.c $< -o $@ $(RISCV_LDFLAGS)

$(TOP_PROG)/pf_reset.elf: $(TOP_CASES)/prefetch.h $(TOP_CASES)/prefetch_stream.h

$(TOP_PROG)/boot_high.elf: $(TOP_CASES)/reset_traffic.c $(TOP_RUNTIME) | $(TOP_PROG)
	$(RISCV_CC) $(RISCV_CFLAGS) $(TOP_CASES)/crt0.S $(TOP_CASES)/lib.c $< -o $@ $(RISCV_LDFLAGS) \
	  -Wl,--section-start=.text.init=0x80200000

$(TOP_PROG)/pf_runahead_64.elf: $(TOP_CASES)/runahead.S $(TOP_RUNTIME) | $(TOP_PROG)
	$(RISCV_CC) $(RISCV_CFLAGS) -DSTRIDE=64 -DPREFETCH=1 $(TOP_CASES)/crt0.S $(TOP_CASES)/lib.c $< -o $@ $(RISCV_LDFLAGS)

$(TOP_PROG)/pf_runahead_4k.elf: $(TOP_CASES)/runahead.S $(TOP_RUNTIME) | $(TOP_PROG)
	$(RISCV_CC) $(RISCV_CFLAGS) -DSTRIDE=4096 -DPREFETCH=1 $(TOP_CASES)/crt0.S $(TOP_CASES)/lib.c $< -o $@ $(RISCV_LDFLAGS)

$(TOP_PROG)/pf_ipc.elf: $(TOP_CASES)/ipc.S

$(TOP_PROG)/random_%.S: $(TOP_CASES)/random_program.py | $(TOP_PROG)
	$(PYTHON) $< --seed $* $@

$(TOP_PROG)/random_%.elf: $(TOP_PROG)/random_%.S $(TOP_RUNTIME)
	$(RISCV_CC) $(RISCV_CFLAGS) $(TOP_CASES)/crt0.S $(TOP_CASES)/lib.c $< -o $@ $(RISCV_LDFLAGS)

$(TOP_PROG)/late_read_%.S $(TOP_PROG)/late_read_%.cases: $(TOP_CASES)/late_read.py | $(TOP_PROG)
	$(PYTHON) $< $(TOP_PROG)/late_read_$*.S --mode guest $(LATE_READ_OPTIONS_late_read_$*) \
	  --cases $(TOP_PROG)/late_read_$*.cases

$(TOP_PROG)/late_read_%.syms: $(TOP_PROG)/late_read_%.elf
	$(RISCV_NM) $< > $@

$(TOP_PROG)/late_read_%.elf: $(TOP_PROG)/late_read_%.S $(TOP_RUNTIME)
	$(RISCV_CC) $(RISCV_CFLAGS) $(TOP_CASES)/crt0.S $(TOP_CASES)/lib.c $< -o $@ $(RISCV_LDFLAGS)

$(TOP_PROG)/%.hex: $(TOP_PROG)/%.elf $(TOP_SCRIPTS)/elf2hex.py
	$(PYTHON) $(TOP_SCRIPTS)/elf2hex.py --objcopy $(RISCV_PREFIX)objcopy $< $@
	$(RISCV_NM) $< | awk '$$3 == "window_begin" { printf "+window_begin=%s ", $$1 } \
	  $$3 == "window_end" { printf "+window_end=%s ", $$1 } \
	  $$3 == "returns_low" { printf "+returns_low=%s ", $$1 } \
	  $$3 == "returns_high" { printf "+returns_high=%s ", $$1 } \
	  $$3 == "watch_low" { printf "+watch_low=%s ", $$1 } \
	  $$3 == "watch_high" { printf "+watch_high=%s ", $$1 }' > $(TOP_PROG)/$*.window

# Reference runs; the status file keeps the program's exit code
$(TOP_PROG)/%.spike: $(TOP_PROG)/%.elf $(TOP_SCRIPTS)/spike_run.py
	$(PYTHON) $(TOP_SCRIPTS)/spike_run.py $< $@ > $@.out 2>&1; echo $$? > $@.status

.PRECIOUS: $(TOP_PROG)/%.elf $(TOP_PROG)/%.hex $(TOP_PROG)/%.spike $(TOP_PROG)/random_%.S $(TOP_PROG)/late_read_%.S \
  $(TOP_PROG)/late_read_%.elf $(TOP_PROG)/late_read_%.cases $(TOP_PROG)/late_read_%.syms

# Simulations
define top_test_rule
$(TOP_RUN)/$(1).result: $(TOP_PROG)/$(call top_program,$(1)).hex \
  $(if $(filter spike,$(call top_check,$(1))),$(TOP_PROG)/$(call top_program,$(1)).spike) \
  $(TOP_SOURCES) | $(TOP_RUN)
endef
$(foreach test,$(TOP_TESTS),$(eval $(call top_test_rule,$(test))))

$(TOP_RUN)/%.result:
	@$(call top_simulate,$*) > $(TOP_RUN)/$*.log 2>&1; status=$$?; echo $$SECONDS > $(TOP_RUN)/$*.seconds; \
	case "$(call top_check,$*)" in \
	spike) $(PYTHON) $(TOP_SCRIPTS)/compare.py $(TOP_RUN)/$*.commit \
	         $(TOP_PROG)/$(call top_program,$*).spike --stores $(TOP_RUN)/$*.stores --sim-log $(TOP_RUN)/$*.log \
	         --sim-status $$status --reference-status $$(cat $(TOP_PROG)/$(call top_program,$*).spike.status) \
	         --name top.$* > $@ ;; \
	self) if [ $$status -eq 0 ] && grep -q '^TEST PASSED' $(TOP_RUN)/$*.log \
	         && { [ -z "$(TOP_EXPECT_$*)" ] || grep -q "$(TOP_EXPECT_$*)" $(TOP_RUN)/$*.log; }; \
	      then echo "TEST PASSED top.$*" > $@; \
	      else { grep -E 'ERROR|tb:|console:' $(TOP_RUN)/$*.log | head -20; \
	             echo "TEST FAILED top.$*"; } > $@; fi ;; \
	*) $(PYTHON) $(TOP_SCRIPTS)/figures.py $(call top_check,$*) $(TOP_RUN)/$*.log \
	     --sim-status $$status --name top.$* > $@ ;; \
	esac; cat $@; tail -n 1 $@ | grep -q "^TEST PASSED"

# Memory model and comparison self-tests
$(TOP_RUN)/mem_selftest.result: dv/tb/lod_tb_pkg.sv dv/tb/lod_tb_store_pkg.sv dv/tb/lod_tb_device.sv dv/tb/lod_tb_axi_mem.sv \
  dv/tb/lod_tb_mem_selftest.sv | $(TOP_RUN)
	@$(call sim_run,$(filter %.sv,$^) +slverr_low=90000000 +slverr_high=90000fff,lod_tb_mem_selftest,1) \
	  > $(TOP_RUN)/mem_selftest.log 2>&1; status=$$?; \
	if [ $$status -eq 0 ] && grep -q '^TEST PASSED' $(TOP_RUN)/mem_selftest.log; \
	then echo "TEST PASSED top.mem_selftest" > $@; \
	else { grep ERROR $(TOP_RUN)/mem_selftest.log | head; echo "TEST FAILED top.mem_selftest"; } > $@; fi; cat $@

# A log must pass against itself and fail with a changed register write, a
# changed store, a missing store or an early end
$(TOP_RUN)/compare_selftest.result: $(TOP_PROG)/sort.spike $(TOP_SCRIPTS)/compare.py | $(TOP_RUN)
	@sed '0,/x15 0x0000000000000000/s//x15 0x0000000000000001/' $< > $(TOP_RUN)/corrupt.spike; \
	sed -E '0,/(mem 0x[0-9a-f]+ 0x[0-9a-f]*)0$$/s//\11/' $< > $(TOP_RUN)/corrupt_store.spike; \
	sed -E '0,/ (mem 0x[0-9a-f]+) 0x[0-9a-f]+$$/s// \1/' $< > $(TOP_RUN)/missing_store.spike; \
	head -n 2000 $< > $(TOP_RUN)/short.spike; \
	if $(PYTHON) $(TOP_SCRIPTS)/compare.py $< $< > $(TOP_RUN)/compare_same.log \
	   && ! $(PYTHON) $(TOP_SCRIPTS)/compare.py $(TOP_RUN)/corrupt.spike $< > $(TOP_RUN)/compare_corrupt.log \
	   && ! $(PYTHON) $(TOP_SCRIPTS)/compare.py $(TOP_RUN)/corrupt_store.spike $< > $(TOP_RUN)/compare_store.log \
	   && ! $(PYTHON) $(TOP_SCRIPTS)/compare.py $(TOP_RUN)/missing_store.spike $< > $(TOP_RUN)/compare_missing.log \
	   && ! $(PYTHON) $(TOP_SCRIPTS)/compare.py $(TOP_RUN)/short.spike $< > $(TOP_RUN)/compare_short.log; \
	then echo "TEST PASSED top.compare_selftest" > $@; \
	else echo "TEST FAILED top.compare_selftest" > $@; fi; cat $@

# The longest runs, by their time in the coverage model, start first in a
# parallel run, so that the run does not end on one of them
TOP_LONG_TESTS := late_read_rewrite_native late_read_rewrite late_read_distance_native \
  synonym walk_handover runahead_bundles profile_hot native_commit_regions tc_guest_paths \
  asid_walk native_interrupt
TOP_RESULTS := $(addprefix $(TOP_RUN)/,$(addsuffix .result,$(TOP_LONG_TESTS) \
  $(filter-out $(TOP_LONG_TESTS),$(TOP_TESTS)) mem_selftest compare_selftest))

test-top: $(TOP_RESULTS)
	@cat $^ | grep -c '^TEST PASSED' | xargs printf 'top-level tests passed: %s\n'; \
	failed=$$(cat $^ | grep '^TEST FAILED' | sed 's/TEST FAILED //' | tr '\n' ' '); \
	if [ -n "$$failed" ]; then echo "top-level tests failed: $$failed"; exit 1; fi

ipc: $(addprefix $(TOP_RUN)/,ipc.result branch_nfp.result branch_btb.result pf_ipc.result)
	@grep -H '^figure' $^ | sed 's#^$(TOP_RUN)/##; s#\.result:# #'

runahead-figure: $(addprefix $(TOP_RUN)/,runahead_64.result runahead_4k.result \
  runahead_native_64.result runahead_native_4k.result pf_runahead_64.result pf_runahead_4k.result \
  pf_runahead_native_64.result pf_runahead_native_4k.result runahead_native_same_bundle.result \
  runahead_native_same_bundle_copy.result)
	@grep -H '^figure' $^ | sed 's#^$(TOP_RUN)/##; s#\.result:# #'

prefetch-figure: $(addprefix $(TOP_RUN)/,$(addsuffix .result,$(PF_FIGURE_TESTS)))
	@$(PYTHON) $(TOP_SCRIPTS)/prefetch_table.py $(addprefix $(TOP_RUN)/,$(addsuffix .log,$(PF_FIGURE_TESTS)))

top-programs: $(foreach test,$(TOP_TESTS),$(TOP_PROG)/$(call top_program,$(test)).hex)

spike-logs: $(foreach test,$(TOP_SPIKE_TESTS),$(TOP_PROG)/$(call top_program,$(test)).spike)
	@for status in $(addsuffix .status,$^); do echo "$$status: $$(cat $$status)"; done

mem-selftest: $(TOP_RUN)/mem_selftest.result

compare-selftest: $(TOP_RUN)/compare_selftest.result

# Native tests: a gcc-built guest program (without compressed instructions, which
# the translator leaves to guest mode), its translation laid into the translation
# cache range, and a check against the reference simulator at every commit point
# (nspike), or the program's own verdict (nself), or a figure.
NATIVE_PROG := $(TOP_PROG)/native
NATIVE_CFLAGS := $(subst -march=rv64gc,-march=rv64g,$(RISCV_CFLAGS))
NATIVE_LDFLAGS := $(subst $(TOP_CASES)/link.ld,$(TOP_CASES)/native_link.ld,$(RISCV_LDFLAGS))
NATIVE_SPIKE_TESTS := native_basic
NATIVE_SELF_TESTS :=
NATIVE_FIGURE_TESTS :=
NATIVE_TESTS = $(NATIVE_SPIKE_TESTS) $(NATIVE_SELF_TESTS) $(NATIVE_FIGURE_TESTS)

NATIVE_XLATE_native_basic := --function mix --function fill --function checksum --function move --function blend

# Rollback causes, each in the middle of a region and on its commit bundle
NATIVE_SPIKE_TESTS += native_device native_misaligned native_illegal native_no_forward native_sb_full \
  native_alias
NATIVE_EXPECT_native_device := --expect-rollback xlate_device_mid:36 --expect-rollback xlate_device_last:36 \
  --min-native-commits 0
NATIVE_XLATE_native_illegal := --illegal xlate_device_mid=2 --illegal xlate_device_last=-1
NATIVE_PROGRAM_native_illegal := native_device
NATIVE_EXPECT_native_illegal := --expect-rollback xlate_device_mid:33 --expect-rollback xlate_device_last:33 \
  --min-native-commits 0
NATIVE_EXPECT_native_misaligned := --expect-rollback xlate_misaligned_mid:4 --expect-rollback xlate_misaligned_last:6
NATIVE_EXPECT_native_no_forward := --expect-rollback xlate_forward_mid:35 --expect-rollback xlate_forward_last:35 \
  --min-native-commits 0
NATIVE_EXPECT_native_sb_full := --expect-rollback xlate_stores_mid:34 --expect-rollback xlate_stores_last:34 \
  --min-native-commits 0
NATIVE_XLATE_native_alias := --hoist-loads
NATIVE_EXPECT_native_alias := --expect-rollback xlate_alias_mid:32 --expect-rollback xlate_alias_last:32

# Corner cases and design-review rows in native mode
NATIVE_SPIKE_TESTS += native_page_fault native_store_load native_same_bundle native_remap
NATIVE_SELF_TESTS += native_interrupt native_commit_regions native_bus_error native_firmware
NATIVE_XLATE_native_page_fault := --default-priv S
NATIVE_EXPECT_native_page_fault := --expect-rollback xlate_fault_mid:13 --expect-rollback xlate_fault_last:15
NATIVE_XLATE_native_store_load := --mode single
# The checked rounds must run natively: each full-overlap routine ends in one
# commit point and each partial one rolls back once, four of each a round
NATIVE_EXPECT_native_store_load := --expect-rollback xlate_sl_partial_0:35 --expect-rollback xlate_sl_partial_3:35 \
  --checked checked_begin:checked_end --checked-commits 24 --checked-rollbacks 24
NATIVE_XLATE_native_same_bundle := --same-bundle
NATIVE_EXPECT_native_same_bundle := --expect-rollback xlate_pair_full:33 --expect-rollback xlate_pair_partial:33
NATIVE_XLATE_native_remap := --default-priv S --va xlate_remap_a=c0000ff0 --va xlate_remap_b1=c0001000
NATIVE_ARGS_native_interrupt := +time_divider=1
NATIVE_EXPECT_native_interrupt := --expect 'interrupt 1'
NATIVE_XLATE_native_commit_regions := --commit-every 1
NATIVE_ARGS_native_commit_regions := +time_divider=1
NATIVE_EXPECT_native_commit_regions := --expect 'interrupt 1'
NATIVE_ARGS_native_bus_error := +slverr_low=80800000 +slverr_high=808000ff
NATIVE_EXPECT_native_bus_error := --expect-rollback xlate_error_mid:5 --expect-rollback xlate_error_last:5
NATIVE_MIN_COMMITS_native_bus_error := 0
NATIVE_XLATE_native_firmware := --native $(TOP_CASES)/native_firmware.nat
NATIVE_MIN_COMMITS_native_firmware := 0

# A device counter load in LS0 of a firmware bundle beside an LS1 load whose
# refill fails, succeeds or is not needed, the loads swapped, a misaligned LS1
# load and device loads in both pipes, then the LS1 refill behind a store
# drain and a wait of 0 to 15 loop turns. The program counts the device reads
# of each case itself. Refills take 30 or 60 cycles (45 or 60 under
# backpressure) against device latencies of 1 to 12, 20 to 90 and 1 to 90.
DEVICE_FIRMWARE_TESTS := device_firmware_refill device_firmware_refill_slow_device \
  device_firmware_refill_backpressure
DEVICE_FIRMWARE_ERROR := +slverr_low=80103000 +slverr_high=80103fff
NATIVE_SELF_TESTS += $(DEVICE_FIRMWARE_TESTS)
$(foreach t,$(DEVICE_FIRMWARE_TESTS),$(eval NATIVE_PROGRAM_$(t) := device_firmware_refill))
$(foreach t,$(DEVICE_FIRMWARE_TESTS),$(eval NATIVE_XLATE_$(t) := --native $(TOP_CASES)/device_firmware_refill.nat))
$(foreach t,$(DEVICE_FIRMWARE_TESTS),$(eval NATIVE_MIN_COMMITS_$(t) := 0))
$(foreach t,$(DEVICE_FIRMWARE_TESTS),$(eval $(NATIVE_PROG)/$(t).tc.hex: $(TOP_CASES)/device_firmware_refill.nat))
NATIVE_ARGS_device_firmware_refill := $(DEVICE_FIRMWARE_ERROR) +l2_latency=30 +dram_latency=60 \
  +device_latency=1 +device_latency_high=12
NATIVE_ARGS_device_firmware_refill_slow_device := $(DEVICE_FIRMWARE_ERROR) +l2_latency=30 +dram_latency=60 \
  +device_latency=20 +device_latency_high=90
NATIVE_ARGS_device_firmware_refill_backpressure := $(DEVICE_FIRMWARE_ERROR) +l2_latency=45 +dram_latency=60 \
  +device_latency=1 +device_latency_high=90 +ready_percent=50 +valid_percent=60
NATIVE_SEED_device_firmware_refill_backpressure := 2

# Design-review row 22 in native mode: a native load joins a prefetch whose
# refill fails, and the region rolls back
NATIVE_SELF_TESTS += pf_model_join_native
NATIVE_ARGS_pf_model_join_native := +slverr_low=818701c0 +slverr_high=818701ff +l2_latency=300 +dram_latency=300
NATIVE_EXPECT_pf_model_join_native := --expect-rollback xlate_join:5
NATIVE_MIN_COMMITS_pf_model_join_native := 0
$(NATIVE_PROG)/pf_model_join_native.elf: $(TOP_CASES)/pf_model.h

# Random native streams on fixed seeds: random blocks with random illegal bundles,
# checked against the reference simulator, and with random interrupts, checked
# against a guest-mode run of the same program
NATIVE_RANDOM_SEEDS := 1 2 3 4
NATIVE_RANDOM_IRQ_SEEDS := 1 2
NATIVE_SPIKE_TESTS += $(addprefix native_random_,$(NATIVE_RANDOM_SEEDS))
NATIVE_SELF_TESTS += $(addprefix native_random_irq_,$(NATIVE_RANDOM_IRQ_SEEDS))
$(foreach seed,$(NATIVE_RANDOM_SEEDS),$(eval NATIVE_XLATE_native_random_$(seed) := @$(NATIVE_PROG)/native_random_$(seed).opts))
$(foreach seed,$(NATIVE_RANDOM_IRQ_SEEDS),$(eval NATIVE_XLATE_native_random_irq_$(seed) := @$(NATIVE_PROG)/native_random_irq_$(seed).opts))
$(foreach seed,$(NATIVE_RANDOM_IRQ_SEEDS),$(eval NATIVE_ARGS_native_random_irq_$(seed) := +irq_period=150))
# The same streams with their accesses packed into 32 bytes and the loads
# hoisted above stores as protected loads, so that checking stores meet
# stores, loads and empty slots in LS1
NATIVE_RANDOM_ALIAS_SEEDS := 1 2
NATIVE_SPIKE_TESTS += $(addprefix native_random_alias_,$(NATIVE_RANDOM_ALIAS_SEEDS))
$(foreach seed,$(NATIVE_RANDOM_ALIAS_SEEDS),$(eval NATIVE_XLATE_native_random_alias_$(seed) := \
  @$(NATIVE_PROG)/native_random_alias_$(seed).opts))

# Figures: micro-ops per cycle on the seven-slot loop, its head placed after 0 to
# 7 words of padding so that every 4-byte alignment is tried (design-review row
# 14), and the bubbles on a lookup hit
NATIVE_LOOP_ALIGNMENTS := 0 1 2 3 4 5 6 7
NATIVE_FIGURE_TESTS += $(addprefix native_loop_a,$(NATIVE_LOOP_ALIGNMENTS)) native_lookup
$(foreach a,$(NATIVE_LOOP_ALIGNMENTS),$(eval NATIVE_PROGRAM_native_loop_a$(a) := native_loop))
$(foreach a,$(NATIVE_LOOP_ALIGNMENTS),$(eval NATIVE_XLATE_native_loop_a$(a) := --prologue-words xlate_figure_loop=$(a)))
$(foreach a,$(NATIVE_LOOP_ALIGNMENTS),$(eval NATIVE_CHECK_native_loop_a$(a) := native-uops))
$(foreach a,$(NATIVE_LOOP_ALIGNMENTS),$(eval NATIVE_ARGS_native_loop_a$(a) := +ready_percent=100 +valid_percent=100))
NATIVE_CHECK_native_lookup := lookup-bubbles
NATIVE_ARGS_native_lookup := +ready_percent=100 +valid_percent=100

# Figures: bubbles on a predicted EXIT into another translation and on a
# predicted EXIT x1 back to guest code, over the exits of the measured rounds
EXIT_FIGURE_TESTS := exit_to_native exit_to_guest
NATIVE_FIGURE_TESTS += $(EXIT_FIGURE_TESTS)
$(foreach t,$(EXIT_FIGURE_TESTS),$(eval NATIVE_PROGRAM_$(t) := exit_figure))
$(foreach t,$(EXIT_FIGURE_TESTS),$(eval NATIVE_XLATE_$(t) := --native $(TOP_CASES)/exit_figure.nat))
$(foreach t,$(EXIT_FIGURE_TESTS),$(eval NATIVE_ARGS_$(t) = +ready_percent=100 +valid_percent=100 +window_skip=64 \
  +window_begin=$$(call native_symbol,exit_figure,window_begin) +window_end=$$(call native_symbol,exit_figure,window_end)))
$(foreach t,$(EXIT_FIGURE_TESTS),$(eval $(NATIVE_PROG)/$(t).tc.hex: $(TOP_CASES)/exit_figure.nat))
NATIVE_CHECK_exit_to_native := exit-native
NATIVE_CHECK_exit_to_guest := exit-guest

# Figure: bubbles on an EXIT x1 into a translated return site when the exit's
# next-fetch entry holds the other call site's return address
NATIVE_FIGURE_TESTS += exit_to_native_btb
NATIVE_PROGRAM_exit_to_native_btb := exit_btb
NATIVE_XLATE_exit_to_native_btb := --native $(TOP_CASES)/exit_btb.nat
NATIVE_ARGS_exit_to_native_btb = +ready_percent=100 +valid_percent=100 +window_skip=64 \
  +window_begin=$(call native_symbol,exit_btb,window_begin) +window_end=$(call native_symbol,exit_btb,window_end)
NATIVE_CHECK_exit_to_native_btb := exit-native-btb
$(NATIVE_PROG)/exit_to_native_btb.tc.hex: $(TOP_CASES)/exit_btb.nat

# The micro-ops, lookup and native runahead figures with the prefetcher on
PF_NATIVE_LOOP_TESTS := $(addprefix pf_native_loop_a,$(NATIVE_LOOP_ALIGNMENTS))
NATIVE_FIGURE_TESTS += $(PF_NATIVE_LOOP_TESTS) pf_native_lookup pf_runahead_native_64 pf_runahead_native_4k
$(foreach a,$(NATIVE_LOOP_ALIGNMENTS),$(eval NATIVE_PROGRAM_pf_native_loop_a$(a) := pf_native_loop))
$(foreach a,$(NATIVE_LOOP_ALIGNMENTS),$(eval NATIVE_XLATE_pf_native_loop_a$(a) := --prologue-words xlate_figure_loop=$(a)))
$(foreach a,$(NATIVE_LOOP_ALIGNMENTS),$(eval NATIVE_CHECK_pf_native_loop_a$(a) := native-uops))
$(foreach a,$(NATIVE_LOOP_ALIGNMENTS),$(eval NATIVE_ARGS_pf_native_loop_a$(a) := +ready_percent=100 +valid_percent=100))
NATIVE_CHECK_pf_native_lookup := lookup-bubbles
NATIVE_ARGS_pf_native_lookup := $(NATIVE_ARGS_native_lookup)
$(foreach t,pf_runahead_native_64 pf_runahead_native_4k,$(eval NATIVE_CHECK_$(t) := runahead-native))
$(foreach t,pf_runahead_native_64 pf_runahead_native_4k,$(eval NATIVE_ARGS_$(t) := $(TOP_ARGS_runahead_64)))
$(NATIVE_PROG)/pf_native_loop.elf: $(TOP_CASES)/native_loop.c $(TOP_CASES)/prefetch.h
$(NATIVE_PROG)/pf_native_lookup.elf: $(TOP_CASES)/native_lookup.c $(TOP_CASES)/prefetch.h
$(NATIVE_PROG)/pf_runahead_native_64.elf $(NATIVE_PROG)/pf_runahead_native_4k.elf: \
  $(TOP_CASES)/runahead_native_kernel.h $(TOP_CASES)/prefetch.h
# The same exit with the fetch queue forced empty: a CSR write before each
# call flushes and refetches it, so the exit's bubbles reach W (review row D1)
NATIVE_FIGURE_TESTS += exit_to_native_btb_empty
NATIVE_XLATE_exit_to_native_btb_empty := --native $(TOP_CASES)/exit_btb.nat
NATIVE_ARGS_exit_to_native_btb_empty = +ready_percent=100 +valid_percent=100 +window_skip=64 \
  +window_begin=$(call native_symbol,exit_to_native_btb_empty,window_begin) \
  +window_end=$(call native_symbol,exit_to_native_btb_empty,window_end)
NATIVE_CHECK_exit_to_native_btb_empty := exit-native-btb-empty
$(NATIVE_PROG)/exit_to_native_btb_empty.tc.hex: $(TOP_CASES)/exit_btb.nat

native-figure: $(addprefix $(TOP_RUN)/,$(addsuffix .result,$(addprefix native_loop_a,$(NATIVE_LOOP_ALIGNMENTS)) \
  $(PF_NATIVE_LOOP_TESTS)))
	@grep -H '^figure: micro' $^ | sed 's#^$(TOP_RUN)/##; s#\.result:# #'

lookup-figure: $(TOP_RUN)/native_lookup.result $(TOP_RUN)/pf_native_lookup.result
	@grep -H '^figure' $^ | sed 's#^$(TOP_RUN)/##; s#\.result:# #'

exit-native-figure: $(TOP_RUN)/exit_to_native.result
	@grep -h '^figure' $^

exit-guest-figure: $(TOP_RUN)/exit_to_guest.result
	@grep -h '^figure' $^

exit-btb-figure: $(TOP_RUN)/exit_to_native_btb.result
	@grep -h '^figure' $^

exit-btb-empty-figure: $(TOP_RUN)/exit_to_native_btb_empty.result
	@grep -h '^figure' $^

$(NATIVE_PROG)/native_random_irq_%.c: $(TOP_CASES)/native_random.py | $(NATIVE_PROG)
	$(PYTHON) $< --seed 1$* --interrupts $@ $(NATIVE_PROG)/native_random_irq_$*.opts

$(NATIVE_PROG)/native_random_alias_%.c: $(TOP_CASES)/native_random.py | $(NATIVE_PROG)
	$(PYTHON) $< --seed 2$* --alias $@ $(NATIVE_PROG)/native_random_alias_$*.opts

$(NATIVE_PROG)/native_random_%.c: $(TOP_CASES)/native_random.py | $(NATIVE_PROG)
	$(PYTHON) $< --seed $* $@ $(NATIVE_PROG)/native_random_$*.opts

$(NATIVE_PROG)/native_random_%.elf: $(NATIVE_PROG)/native_random_%.c $(TOP_RUNTIME) $(TOP_CASES)/native.h $(TOP_CASES)/native_link.ld
	$(RISCV_CC) $(NATIVE_CFLAGS) $(TOP_CASES)/crt0.S $(TOP_CASES)/lib.c $< -o $@ $(NATIVE_LDFLAGS)

# Profiling in guest mode, with the logging firmware routine at the
# micro-interrupt vector
FIRMWARE_LOG_TESTS := profile_hot profile_lock profile_flip profile_stores codemod_guest
NATIVE_SELF_TESTS += $(FIRMWARE_LOG_TESTS)
$(foreach t,$(FIRMWARE_LOG_TESTS),$(eval NATIVE_XLATE_$(t) := --native $(TOP_CASES)/firmware_log.nat))
$(foreach t,$(FIRMWARE_LOG_TESTS),$(eval NATIVE_EXPECT_$(t) := --min-native-commits 0))
$(foreach t,$(FIRMWARE_LOG_TESTS),$(eval $(NATIVE_PROG)/$(t).tc.hex: $(TOP_CASES)/firmware_log.nat))
$(foreach t,$(FIRMWARE_LOG_TESTS),$(eval $(NATIVE_PROG)/$(t).elf: $(TOP_CASES)/profile.h))

# Privilege across micro-interrupts, and firmware context as M-mode for
# the TVM and counter-enable checks
FIRMWARE_PRIVILEGE_TESTS := uint_privilege firmware_tvm
NATIVE_SELF_TESTS += $(FIRMWARE_PRIVILEGE_TESTS)
$(foreach t,$(FIRMWARE_PRIVILEGE_TESTS),$(eval NATIVE_XLATE_$(t) := --native $(TOP_CASES)/firmware_privilege.nat))
$(foreach t,$(FIRMWARE_PRIVILEGE_TESTS),$(eval NATIVE_MIN_COMMITS_$(t) := 0))
$(foreach t,$(FIRMWARE_PRIVILEGE_TESTS),$(eval $(NATIVE_PROG)/$(t).tc.hex: $(TOP_CASES)/firmware_privilege.nat))
$(foreach t,$(FIRMWARE_PRIVILEGE_TESTS),$(eval $(NATIVE_PROG)/$(t).elf: $(TOP_CASES)/firmware_privilege.h))

# Return stack: native calls and returns behind a mispredicted native branch,
# entered by a guest jump from the bottom of guest call chains, and the same
# entered by a guest call and left by an exit to ra
RETURN_NATIVE_TESTS := return_native return_native_exit
NATIVE_SELF_TESTS += $(RETURN_NATIVE_TESTS)
$(foreach t,$(RETURN_NATIVE_TESTS),$(eval NATIVE_XLATE_$(t) := --native $(TOP_CASES)/$(t).nat))
$(foreach t,$(RETURN_NATIVE_TESTS),$(eval NATIVE_ARGS_$(t) = +window_begin=$$(call native_symbol,$(t),window_begin) \
  +window_end=$$(call native_symbol,$(t),window_end)))
$(foreach t,$(RETURN_NATIVE_TESTS),$(eval NATIVE_EXPECT_$(t) := \
  --expect "^branches: branch .* return 0/[0-9]+ mispredicted/resolved" \
  --expect "native return 0/[1-9][0-9]* mispredicted/resolved"))
$(foreach t,$(RETURN_NATIVE_TESTS),$(eval $(NATIVE_PROG)/$(t).tc.hex: $(TOP_CASES)/$(t).nat))
$(NATIVE_PROG)/return_native_exit.elf: $(TOP_CASES)/return_native.c

# A region that reaches a guest call exits to the call instruction, which
# pushes in guest mode; the callee's translation returns with EXIT x1
NATIVE_SPIKE_TESTS += exit_call_site
NATIVE_XLATE_exit_call_site := --native $(TOP_CASES)/exit_call_site.nat
NATIVE_ARGS_exit_call_site = +window_begin=$(call native_symbol,exit_call_site,window_begin) \
  +window_end=$(call native_symbol,exit_call_site,window_end)
NATIVE_EXPECT_exit_call_site := --expect "^branches: branch .* return 0/[1-9][0-9]* mispredicted/resolved" \
  --expect "^branches: exit 0/48 exit return 0/48 mispredicted/resolved" \
  --expect "^exits: 0 to native code with 0 bubbles, 96 to guest code"
$(NATIVE_PROG)/exit_call_site.tc.hex: $(TOP_CASES)/exit_call_site.nat

# Decoder hand-over at predicted exits back to guest code: return sites that
# start with a jump the guest decoder redirects on its first bundle, and an
# exit predicted to the wrong site, whose early guest bundles are dropped;
# then the same under random interrupts against a run in guest mode
HANDOVER_TESTS := exit_handover exit_handover_irq
NATIVE_SPIKE_TESTS += exit_handover
NATIVE_SELF_TESTS += exit_handover_irq
$(foreach t,$(HANDOVER_TESTS),$(eval NATIVE_XLATE_$(t) := --native $(TOP_CASES)/exit_handover.nat))
$(foreach t,$(HANDOVER_TESTS),$(eval $(NATIVE_PROG)/$(t).tc.hex: $(TOP_CASES)/exit_handover.nat))
$(foreach t,$(HANDOVER_TESTS),$(eval $(NATIVE_PROG)/$(t).elf: $(TOP_CASES)/exit_handover.h))
NATIVE_EXPECT_exit_handover := --expect "^decoders: [1-9][0-9]* predicted exits issued, [1-9][0-9]* guest bundles right behind one, [0-9]+ guest flushes by the native decoder, [1-9][0-9]* guest redirects on the first guest bundle"
NATIVE_ARGS_exit_handover_irq := +irq_period=150
NATIVE_EXPECT_exit_handover_irq := --expect "^decoders: .* [1-9][0-9]* flushes with both decoders busy"
# The late register read sweeps in native mode, one guest instruction a bundle
# so that the filler count is the bundle distance, with a commit point every
# 16 instructions. No instruction of the routines may retire in guest mode in
# the checked rounds, so every checked call ran its translation.
LATE_READ_NATIVE_TESTS := late_read_distance_native late_read_rewrite_native late_read_hold_native
NATIVE_SPIKE_TESTS += $(LATE_READ_NATIVE_TESTS)
LATE_READ_OPTIONS_late_read_distance_native := $(LATE_READ_OPTIONS_late_read_distance)
# Four warm-up calls: with the lookup refill queue, two no longer left a
# checked round that meets every producer and port pair at the write register
LATE_READ_OPTIONS_late_read_rewrite_native := $(LATE_READ_OPTIONS_late_read_rewrite) --rounds 1 --warm-calls 4
LATE_READ_OPTIONS_late_read_hold_native := $(LATE_READ_OPTIONS_late_read_hold)
NATIVE_ARGS_late_read_hold_native := $(TOP_ARGS_late_read_hold)
$(foreach t,$(LATE_READ_NATIVE_TESTS),$(eval NATIVE_XLATE_$(t) := --mode single --commit-every 16))
$(foreach t,$(LATE_READ_NATIVE_TESTS),$(eval NATIVE_EXPECT_$(t) := --checked checked_begin:checked_end \
  --checked-native lr_routines_begin:lr_routines_end))

# Stages that hold while a producer drains (review row 20), in hand-laid
# bundles that the generator writes beside their guest code
NATIVE_SPIKE_TESTS += late_read_held_native
LATE_READ_OPTIONS_late_read_held_native := --kind held --rounds 3 --nat $(NATIVE_PROG)/late_read_held_native.nat
NATIVE_XLATE_late_read_held_native := --native $(NATIVE_PROG)/late_read_held_native.nat
NATIVE_ARGS_late_read_held_native := +l2_latency=60 +dram_latency=120
NATIVE_EXPECT_late_read_held_native := --checked checked_begin:checked_end \
  --checked-native lr_routines_begin:lr_routines_end
$(NATIVE_PROG)/late_read_held_native.nat: $(NATIVE_PROG)/late_read_held_native.S ;
$(NATIVE_PROG)/late_read_held_native.tc.hex: $(NATIVE_PROG)/late_read_held_native.nat

# Writes in the bundle before a commit bundle and in the commit bundle, then
# a rollback in the next region (review row 21): an alias fault, an illegal
# bundle, a device access and an access fault against the reference, a
# runahead episode swept over the miss timer against the reference, and
# interrupts swept over the region against a run in guest mode
LATE_READ_COMMIT_TESTS := late_read_commit_native late_read_commit_runahead late_read_commit_interrupt
NATIVE_SPIKE_TESTS += late_read_commit_native late_read_commit_runahead
NATIVE_SELF_TESTS += late_read_commit_interrupt
LATE_READ_CAUSES_late_read_commit_native := alias,illegal,device,fault
LATE_READ_CAUSES_late_read_commit_runahead := miss
LATE_READ_CAUSES_late_read_commit_interrupt := none
LATE_READ_ROUNDS_late_read_commit_native := 4
LATE_READ_ROUNDS_late_read_commit_runahead := 16
LATE_READ_ROUNDS_late_read_commit_interrupt := 24
NATIVE_ARGS_late_read_commit_runahead := $(TOP_ARGS_runahead_64)
$(foreach t,$(LATE_READ_COMMIT_TESTS),$(eval NATIVE_XLATE_$(t) := --native $(NATIVE_PROG)/$(t).nat))
$(foreach t,$(LATE_READ_COMMIT_TESTS),$(eval NATIVE_EXPECT_$(t) := @$(NATIVE_PROG)/$(t).expect))
$(foreach t,$(LATE_READ_COMMIT_TESTS),$(eval $(NATIVE_PROG)/$(t).nat $(NATIVE_PROG)/$(t).expect: $(NATIVE_PROG)/$(t).c ;))
$(foreach t,$(LATE_READ_COMMIT_TESTS),$(eval $(NATIVE_PROG)/$(t).tc.hex: $(NATIVE_PROG)/$(t).nat))
$(foreach t,$(LATE_READ_COMMIT_TESTS),$(eval $(TOP_RUN)/$(t).result: $(NATIVE_PROG)/$(t).expect))

$(NATIVE_PROG)/late_read_commit_%.c: $(TOP_CASES)/late_read.py | $(NATIVE_PROG)
	$(PYTHON) $< $@ --kind commit --causes $(LATE_READ_CAUSES_late_read_commit_$*) --distances 3 \
	  --rounds $(LATE_READ_ROUNDS_late_read_commit_$*) --nat $(NATIVE_PROG)/late_read_commit_$*.nat \
	  --expect $(NATIVE_PROG)/late_read_commit_$*.expect

$(NATIVE_PROG)/late_read_commit_%.elf: $(NATIVE_PROG)/late_read_commit_%.c $(TOP_RUNTIME) $(TOP_CASES)/native.h \
  $(TOP_CASES)/native_runahead.h $(TOP_CASES)/native_link.ld
	$(RISCV_CC) $(NATIVE_CFLAGS) $(TOP_CASES)/crt0.S $(TOP_CASES)/lib.c $< -o $@ $(NATIVE_LDFLAGS)

$(NATIVE_PROG)/late_read_%.S $(NATIVE_PROG)/late_read_%.cases: $(TOP_CASES)/late_read.py | $(NATIVE_PROG)
	$(PYTHON) $< $(NATIVE_PROG)/late_read_$*.S --mode native $(LATE_READ_OPTIONS_late_read_$*) \
	  --cases $(NATIVE_PROG)/late_read_$*.cases

# Distance check of the sweeps without missing loads: from the cycles in
# which bundles leave W, some case of every producer and port pair must have
# had its consumer's read port meet the producer in the write register
LATE_READ_COVER_GUEST := late_read_distance late_read_rewrite
LATE_READ_COVER_NATIVE := late_read_distance_native late_read_rewrite_native
$(foreach t,$(LATE_READ_COVER_GUEST),$(eval TOP_ARGS_$(t) += +w_trace=$(TOP_RUN)/$(t).wtrace))
$(foreach t,$(LATE_READ_COVER_NATIVE),$(eval NATIVE_ARGS_$(t) += +w_trace=$(TOP_RUN)/$(t).wtrace))
define late_read_cover_rule
$(TOP_RUN)/$(1)_cover.result: $(TOP_RUN)/$(1).result $(2).syms $(2).cases $(TOP_SCRIPTS)/late_read_cover.py
	@$(PYTHON) $(TOP_SCRIPTS)/late_read_cover.py $(TOP_RUN)/$(1).wtrace --symbols $(2).syms --cases $(2).cases \
	  $(3) --name top.$(1)_cover > $$@; cat $$@; tail -n 1 $$@ | grep -q "^TEST PASSED"
endef
$(foreach t,$(LATE_READ_COVER_GUEST),$(eval $(call late_read_cover_rule,$(t),$(TOP_PROG)/$(t))))
$(foreach t,$(LATE_READ_COVER_NATIVE),$(eval $(call late_read_cover_rule,$(t),$(NATIVE_PROG)/$(t),--map $(NATIVE_PROG)/$(t).map)))
test-top: $(addprefix $(TOP_RUN)/,$(addsuffix _cover.result,$(LATE_READ_COVER_GUEST) $(LATE_READ_COVER_NATIVE)))

$(NATIVE_PROG)/late_read_%.elf: $(NATIVE_PROG)/late_read_%.S $(TOP_RUNTIME) $(TOP_CASES)/native.h $(TOP_CASES)/native_link.ld
	$(RISCV_CC) $(NATIVE_CFLAGS) $(TOP_CASES)/crt0.S $(TOP_CASES)/lib.c $< -o $@ $(NATIVE_LDFLAGS)

# A reused translation cache slot puts a direct JAL where the old routine's
# EXIT was predicted, with the JAL's native target equal to the exit's guest
# target. The new routine must run, no native JAL may mispredict at
# resolution, and the line of the old exit target must be read a second time
# after the I-cache invalidate, which only a fetch down the stale exit does.
NATIVE_SPIKE_TESTS += exit_stale_jal
NATIVE_XLATE_exit_stale_jal := --native $(TOP_CASES)/exit_stale_jal.nat
NATIVE_ARGS_exit_stale_jal = +read_trace +window_begin=$(call native_symbol,exit_stale_jal,window_begin) \
  +window_end=$(call native_symbol,exit_stale_jal,window_end)
NATIVE_EXPECT_exit_stale_jal = --expect "^branches: branch .* jal 0/[1-9][0-9]* jalr" \
  --expect "^\# native commit 0x0000000080380020 " \
  --expect "(?s)address $(stale_line) .*address $(stale_line) " \
  --expect "^decoders: .* [1-9][0-9]* guest flushes by the native decoder"
stale_line = $$(shell grep -w stale_page $(NATIVE_PROG)/exit_stale_jal.syms | cut -c7-16)
$(NATIVE_PROG)/exit_stale_jal.tc.hex: $(TOP_CASES)/exit_stale_jal.nat

# Alias-table corner cases. A store in LS0 over a protected load in LS1 of
# its bundle is both an alias fault and an illegal bundle, so either cause is
# accepted there.
NATIVE_SPIKE_TESTS += alias_cases
NATIVE_XLATE_alias_cases := --native $(TOP_CASES)/alias_cases.nat
native_symbol = $$(shell grep -w $(2) $(NATIVE_PROG)/$(1).syms | cut -d' ' -f1)
NATIVE_EXPECT_alias_cases = --expect "rollback to 0x$(call native_symbol,alias_cases,alias_same) cause 3[23] " \
  --expect-rollback alias_cross:32 --expect-rollback alias_young_store:32 \
  --expect-rollback alias_last_ls0_same:32 --expect-rollback alias_last_ls1_same:32 \
  --expect-rollback alias_last_ls0_next:32 --expect-rollback alias_last_ls1_next:32
$(NATIVE_PROG)/alias_cases.tc.hex: $(TOP_CASES)/alias_cases.nat

# A checking store in LS0 beside an LS1 store to the same doubleword, a store
# or load elsewhere, or nothing, at every store size and offset against a
# protected load of the store's size and of the doubleword (pairs); and with
# LS1 empty but an access to the same bytes one to six bundles earlier, or
# just before the lookup hit in guest mode (stale)
ALIAS_LS1_TESTS := alias_ls1_pairs alias_ls1_stale
NATIVE_SPIKE_TESTS += $(ALIAS_LS1_TESTS)
$(foreach t,$(ALIAS_LS1_TESTS),$(eval NATIVE_XLATE_$(t) := --native $(NATIVE_PROG)/$(t).nat))
$(foreach t,$(ALIAS_LS1_TESTS),$(eval NATIVE_EXPECT_$(t) := @$(NATIVE_PROG)/$(t).expect))
$(foreach t,$(ALIAS_LS1_TESTS),$(eval $(NATIVE_PROG)/$(t).nat $(NATIVE_PROG)/$(t).expect: $(NATIVE_PROG)/$(t).c ;))
$(foreach t,$(ALIAS_LS1_TESTS),$(eval $(NATIVE_PROG)/$(t).tc.hex: $(NATIVE_PROG)/$(t).nat))
$(foreach t,$(ALIAS_LS1_TESTS),$(eval $(TOP_RUN)/$(t).result: $(NATIVE_PROG)/$(t).expect))

$(NATIVE_PROG)/alias_ls1_%.c: $(TOP_CASES)/alias_ls1.py | $(NATIVE_PROG)
	$(PYTHON) $< $@ --kind $* --nat $(NATIVE_PROG)/alias_ls1_$*.nat --expect $(NATIVE_PROG)/alias_ls1_$*.expect

$(NATIVE_PROG)/alias_ls1_%.elf: $(NATIVE_PROG)/alias_ls1_%.c $(TOP_RUNTIME) $(TOP_CASES)/native.h $(TOP_CASES)/native_link.ld
	$(RISCV_CC) $(NATIVE_CFLAGS) $(TOP_CASES)/crt0.S $(TOP_CASES)/lib.c $< -o $@ $(NATIVE_LDFLAGS)

# Seeded random firmware streams: device loads beside loads that hit, miss,
# end in a bus error or are misaligned, and beside cacheable and device
# stores, one memory timing a seed. The program checks the registers, stores
# and firmware exceptions of every case against the generator's model, and
# the bench's device reads must match the model's list in bus order. The
# _later runs are the same streams except that in a bundle with a device load
# no micro-op reads a load result of its own bundle.
DEVICE_FIRMWARE_SEEDS := 1 2 3
DEVICE_FIRMWARE_RANDOM_TESTS := $(addprefix device_firmware_random_,$(DEVICE_FIRMWARE_SEEDS)) \
  $(addprefix device_firmware_random_later_,$(DEVICE_FIRMWARE_SEEDS))
NATIVE_SELF_TESTS += $(DEVICE_FIRMWARE_RANDOM_TESTS)
DEVICE_FIRMWARE_ERRORS := +slverr_low=80a00400 +slverr_high=80a005ff +decerr_low=80a00600 +decerr_high=80a007ff \
  +read_trace
DEVICE_FIRMWARE_MEMORY_1 := +l2_latency=20 +dram_latency=80 +device_latency=4 +ready_percent=100 +valid_percent=100
DEVICE_FIRMWARE_MEMORY_2 := +l2_latency=60 +dram_latency=200 +device_latency=1 +device_latency_high=30 \
  +ready_percent=50 +valid_percent=60
DEVICE_FIRMWARE_MEMORY_3 := +l2_latency=150 +dram_latency=400 +device_latency=20 +ready_percent=30 +valid_percent=40
$(foreach s,$(DEVICE_FIRMWARE_SEEDS),$(foreach t,device_firmware_random_$(s) device_firmware_random_later_$(s),\
  $(eval NATIVE_ARGS_$(t) := $(DEVICE_FIRMWARE_ERRORS) $(DEVICE_FIRMWARE_MEMORY_$(s)))\
  $(eval NATIVE_SEED_$(t) := $(s))))
$(foreach t,$(DEVICE_FIRMWARE_RANDOM_TESTS),$(eval NATIVE_XLATE_$(t) := --native $(NATIVE_PROG)/$(t).nat))
$(foreach t,$(DEVICE_FIRMWARE_RANDOM_TESTS),$(eval NATIVE_EXPECT_$(t) := @$(NATIVE_PROG)/$(t).expect))
$(foreach t,$(DEVICE_FIRMWARE_RANDOM_TESTS),$(eval NATIVE_MIN_COMMITS_$(t) := 0))
$(foreach t,$(DEVICE_FIRMWARE_RANDOM_TESTS),$(eval \
  $(NATIVE_PROG)/$(t).nat $(NATIVE_PROG)/$(t).expect $(NATIVE_PROG)/$(t).reads: $(NATIVE_PROG)/$(t).c ;))
$(foreach t,$(DEVICE_FIRMWARE_RANDOM_TESTS),$(eval $(NATIVE_PROG)/$(t).tc.hex: $(NATIVE_PROG)/$(t).nat))
$(foreach t,$(DEVICE_FIRMWARE_RANDOM_TESTS),$(eval \
  $(TOP_RUN)/$(t).result: $(NATIVE_PROG)/$(t).expect $(NATIVE_PROG)/$(t).reads))

device_firmware_files = --nat $(NATIVE_PROG)/$(1).nat --expect $(NATIVE_PROG)/$(1).expect \
  --reads $(NATIVE_PROG)/$(1).reads

$(NATIVE_PROG)/device_firmware_random_later_%.c: $(TOP_CASES)/device_firmware_random.py | $(NATIVE_PROG)
	$(PYTHON) $< $@ --seed $* --device-results-later $(call device_firmware_files,device_firmware_random_later_$*)

$(NATIVE_PROG)/device_firmware_random_%.c: $(TOP_CASES)/device_firmware_random.py | $(NATIVE_PROG)
	$(PYTHON) $< $@ --seed $* $(call device_firmware_files,device_firmware_random_$*)

$(NATIVE_PROG)/device_firmware_random_%.elf: $(NATIVE_PROG)/device_firmware_random_%.c $(TOP_RUNTIME) \
  $(TOP_CASES)/native.h $(TOP_CASES)/native_link.ld
	$(RISCV_CC) $(NATIVE_CFLAGS) $(TOP_CASES)/crt0.S $(TOP_CASES)/lib.c $< -o $@ $(NATIVE_LDFLAGS)

# Seeds 4 to 6 of the streams with --consumers: in most bundles ALU, MD and
# FP operations and the store data of either slot read the bundle's own device
# load or the load beside it, with FP loads and stores, and device reads that
# answer with an error. Each seed has its own memory and device timing and
# backpressure. The generator's device error range at 0x4000_0700 answers
# DECERR or SLVERR, and its memory error lines the other code.
DEVICE_FIRMWARE_CONSUMER_SEEDS := 4 5 6
DEVICE_FIRMWARE_CONSUMER_TESTS := $(addprefix device_firmware_random_consumer_,$(DEVICE_FIRMWARE_CONSUMER_SEEDS))
NATIVE_SELF_TESTS += $(DEVICE_FIRMWARE_CONSUMER_TESTS)
DEVICE_FIRMWARE_CONSUMER_4 := +slverr_low=80a00400 +slverr_high=80a007ff +decerr_low=40000700 +decerr_high=400007ff \
  +l2_latency=30 +dram_latency=60 +device_latency=1 +device_latency_high=8 +ready_percent=100 +valid_percent=100
DEVICE_FIRMWARE_CONSUMER_5 := +slverr_low=40000700 +slverr_high=400007ff +decerr_low=80a00400 +decerr_high=80a007ff \
  +l2_latency=80 +dram_latency=250 +device_latency=1 +device_latency_high=120 +ready_percent=40 +valid_percent=50
DEVICE_FIRMWARE_CONSUMER_6 := +slverr_low=80a00400 +slverr_high=80a007ff +decerr_low=40000700 +decerr_high=400007ff \
  +l2_latency=10 +dram_latency=400 +device_latency=40 +device_latency_high=200 +ready_percent=70 +valid_percent=25
$(foreach s,$(DEVICE_FIRMWARE_CONSUMER_SEEDS),\
  $(eval NATIVE_ARGS_device_firmware_random_consumer_$(s) := +read_trace $(DEVICE_FIRMWARE_CONSUMER_$(s)))\
  $(eval NATIVE_SEED_device_firmware_random_consumer_$(s) := $(s)))
$(foreach t,$(DEVICE_FIRMWARE_CONSUMER_TESTS),$(eval NATIVE_XLATE_$(t) := --native $(NATIVE_PROG)/$(t).nat))
$(foreach t,$(DEVICE_FIRMWARE_CONSUMER_TESTS),$(eval NATIVE_EXPECT_$(t) := @$(NATIVE_PROG)/$(t).expect))
$(foreach t,$(DEVICE_FIRMWARE_CONSUMER_TESTS),$(eval NATIVE_MIN_COMMITS_$(t) := 0))
$(foreach t,$(DEVICE_FIRMWARE_CONSUMER_TESTS),$(eval \
  $(NATIVE_PROG)/$(t).nat $(NATIVE_PROG)/$(t).expect $(NATIVE_PROG)/$(t).reads: $(NATIVE_PROG)/$(t).c ;))
$(foreach t,$(DEVICE_FIRMWARE_CONSUMER_TESTS),$(eval $(NATIVE_PROG)/$(t).tc.hex: $(NATIVE_PROG)/$(t).nat))
$(foreach t,$(DEVICE_FIRMWARE_CONSUMER_TESTS),$(eval \
  $(TOP_RUN)/$(t).result: $(NATIVE_PROG)/$(t).expect $(NATIVE_PROG)/$(t).reads))

$(NATIVE_PROG)/device_firmware_random_consumer_%.c: $(TOP_CASES)/device_firmware_random.py | $(NATIVE_PROG)
	$(PYTHON) $< $@ --seed $* --consumers $(call device_firmware_files,device_firmware_random_consumer_$*)

# Alias check cost: loop bodies timed by the difference of a short and a long
# call, with every conditional branch in the timed rounds predicted
NATIVE_SELF_TESTS += alias_throughput
NATIVE_XLATE_alias_throughput := --native $(TOP_CASES)/alias_throughput.nat
NATIVE_ARGS_alias_throughput = +ready_percent=100 +valid_percent=100 \
  +window_begin=$(call native_symbol,alias_throughput,window_begin) \
  +window_end=$(call native_symbol,alias_throughput,window_end)
NATIVE_EXPECT_alias_throughput := --expect "^branches: branch 0/[1-9]"
$(NATIVE_PROG)/alias_throughput.tc.hex: $(TOP_CASES)/alias_throughput.nat

# Lookup hits, a changed bucket entry and TLC invalidates by the firmware
NATIVE_SELF_TESTS += native_fetch_invalidate
NATIVE_XLATE_native_fetch_invalidate := --native $(TOP_CASES)/native_fetch_invalidate.nat
NATIVE_ARGS_native_fetch_invalidate := +l2_latency=200 +dram_latency=300
$(NATIVE_PROG)/native_fetch_invalidate.tc.hex: $(TOP_CASES)/native_fetch_invalidate.nat
# An exit return predicted by the BTB and return stack, whose return site's
# lookup entry the firmware switches and invalidates; the old translation must
# not run again (design review row D1)
NATIVE_SELF_TESTS += exit_probe_stale
NATIVE_XLATE_exit_probe_stale := --native $(TOP_CASES)/exit_probe_stale.nat
$(NATIVE_PROG)/exit_probe_stale.tc.hex: $(TOP_CASES)/exit_probe_stale.nat
# The same kind of exit return into a return site whose page is remapped
NATIVE_SPIKE_TESTS += exit_probe_remap
NATIVE_XLATE_exit_probe_remap := --default-priv S --va xlate_remap2_b1=c0001000 \
  --native $(TOP_CASES)/exit_probe_remap.nat
$(NATIVE_PROG)/exit_probe_remap.tc.hex: $(TOP_CASES)/exit_probe_remap.nat
# Code modification in native mode: the store rolls back, then enters the
# firmware in guest mode; no stale translation runs afterwards
NATIVE_SPIKE_TESTS += codemod_native
NATIVE_XLATE_codemod_native := --native $(TOP_CASES)/firmware_log.nat \
  --priv xlate_patch_value=S --priv xlate_patch_store=S
NATIVE_EXPECT_codemod_native := --expect-rollback xlate_patch_store:37
$(NATIVE_PROG)/codemod_native.tc.hex: $(TOP_CASES)/firmware_log.nat
$(NATIVE_PROG)/codemod_native.elf: $(TOP_CASES)/native_firmware.h
# A device counter load paired with a guest store to a translated page: the
# micro-interrupt is taken at the store, behind the load, which reads once
NATIVE_SELF_TESTS += device_codemod
NATIVE_XLATE_device_codemod := --native $(TOP_CASES)/firmware_log.nat
NATIVE_ARGS_device_codemod := +device_latency=1 +device_latency_high=12
NATIVE_MIN_COMMITS_device_codemod := 0
$(NATIVE_PROG)/device_codemod.tc.hex: $(TOP_CASES)/firmware_log.nat
$(NATIVE_PROG)/device_codemod.elf: $(TOP_CASES)/profile.h
# Firmware bundles that read their own device load's result, against the
# device row of the memory ordering table: stores of older bundles (two lines
# that miss, and a device store) written before the read and the bundle's own
# device store after it, for ALU, store data, multiply and FP consumers; no
# read beside an LS1 load that is misaligned, outside memory or fails its
# refill; the read after the other load's refill, in either pipe; MEI and MTI
# swept over the wait; and runahead with the miss timer swept. A translation
# with the same bundle must roll back, and the guest code reads the device
# once. The runs differ in memory, device latency and readiness, the last with
# the 150-cycle memory of the runahead figures.
DEVICE_CONSUMER_TESTS := device_firmware_consumer_order device_firmware_consumer_order_slow_device \
  device_firmware_consumer_order_backpressure device_firmware_consumer_order_runahead
DEVICE_CONSUMER_COMMON = +slverr_low=$(call native_symbol,device_firmware_consumer_order,order_error_lines) \
  +slverr_high=$(call native_symbol,device_firmware_consumer_order,order_error_last) +time_divider=1
NATIVE_SELF_TESTS += $(DEVICE_CONSUMER_TESTS)
$(foreach t,$(DEVICE_CONSUMER_TESTS),$(eval NATIVE_PROGRAM_$(t) := device_firmware_consumer_order))
$(foreach t,$(DEVICE_CONSUMER_TESTS),$(eval \
  NATIVE_XLATE_$(t) := --native $(TOP_CASES)/device_firmware_consumer_order.nat))
$(foreach t,$(DEVICE_CONSUMER_TESTS),$(eval NATIVE_MIN_COMMITS_$(t) := 0))
$(foreach t,$(DEVICE_CONSUMER_TESTS),$(eval NATIVE_EXPECT_$(t) := \
  --expect "^console: device_firmware_consumer_order: 0 failed" \
  --expect-rollback order_xlate_guest:36 --expect-rollback order_xlate_native:36))
$(foreach t,$(DEVICE_CONSUMER_TESTS),$(eval \
  $(NATIVE_PROG)/$(t).tc.hex: $(TOP_CASES)/device_firmware_consumer_order.nat))
NATIVE_ARGS_device_firmware_consumer_order = $(DEVICE_CONSUMER_COMMON) +l2_latency=200 +dram_latency=300 \
  +ready_percent=100 +valid_percent=100 +device_latency=1 +device_latency_high=12
NATIVE_ARGS_device_firmware_consumer_order_slow_device = $(DEVICE_CONSUMER_COMMON) +l2_latency=60 \
  +dram_latency=150 +ready_percent=100 +valid_percent=100 +device_latency=40 +device_latency_high=150
NATIVE_ARGS_device_firmware_consumer_order_backpressure = $(DEVICE_CONSUMER_COMMON) +l2_latency=100 \
  +dram_latency=200 +ready_percent=40 +valid_percent=50 +device_latency=1 +device_latency_high=30
NATIVE_SEED_device_firmware_consumer_order_backpressure := 2
NATIVE_ARGS_device_firmware_consumer_order_runahead = $(DEVICE_CONSUMER_COMMON) +l2_latency=150 \
  +dram_latency=150 +ready_percent=100 +valid_percent=100 +device_latency=60 +device_latency_high=120

# Device loads in firmware bundles: device loads in both LS0 and LS1 make the
# bundle illegal and read nothing, while in two bundles or a guest pair both
# are read in order; the LS0 device load waits for an LS1 load that waits for
# a store drain, or for its refill while MEI or MTI rises; and a device load
# beside an LS1 store is read once. Every line takes 200 cycles, and the error
# lines answer with SLVERR.
NATIVE_SELF_TESTS += device_firmware_pair
NATIVE_XLATE_device_firmware_pair := --native $(TOP_CASES)/device_firmware_pair.nat
NATIVE_ARGS_device_firmware_pair = +l2_latency=200 +dram_latency=200 +ready_percent=100 +valid_percent=100 \
  +device_latency=1 +device_latency_high=12 +time_divider=1 \
  +slverr_low=$(call native_symbol,device_firmware_pair,pair_error_lines) \
  +slverr_high=$(call native_symbol,device_firmware_pair,pair_error_last)
NATIVE_MIN_COMMITS_device_firmware_pair := 0
NATIVE_EXPECT_device_firmware_pair := --expect "^console: device_firmware_pair: 0 failed"

# Translation cache protection in native mode, and review row 12 there
NATIVE_SELF_TESTS += tcprot_native
NATIVE_XLATE_tcprot_native := --native $(TOP_CASES)/tcprot_native.nat --priv xlate_tc_walk_load=S
NATIVE_EXPECT_tcprot_native := --expect-rollback xlate_tc_load:5 --expect-rollback xlate_tc_store:7 \
  --expect-rollback xlate_tc_walk_load:5
$(NATIVE_PROG)/tcprot_native.tc.hex: $(TOP_CASES)/tcprot_native.nat

# Native runahead: the figure at two strides with a 150-cycle memory
NATIVE_FIGURE_TESTS += runahead_native_64 runahead_native_4k
$(foreach t,runahead_native_64 runahead_native_4k,$(eval NATIVE_CHECK_$(t) := runahead-native))
$(foreach t,runahead_native_64 runahead_native_4k,$(eval NATIVE_ARGS_$(t) := $(TOP_ARGS_runahead_64)))
$(NATIVE_PROG)/runahead_native_64.elf $(NATIVE_PROG)/runahead_native_4k.elf: $(TOP_CASES)/runahead_native_kernel.h

# Native runahead exit: gated store before the miss (row 7), store and
# loads in runahead (row 18)
NATIVE_SPIKE_TESTS += runahead_native_exit
NATIVE_XLATE_runahead_native_exit := --native $(TOP_CASES)/runahead_native_exit.nat
NATIVE_ARGS_runahead_native_exit := $(TOP_ARGS_runahead_64)
NATIVE_EXPECT_runahead_native_exit := --expect "runahead: native episodes [1-9]"
$(NATIVE_PROG)/runahead_native_exit.tc.hex: $(TOP_CASES)/runahead_native_exit.nat
$(NATIVE_PROG)/runahead_native_exit.elf: $(TOP_CASES)/native_runahead.h

# Interrupts during native runahead (row 7): rollback to the last commit,
# interrupt taken at its guest PC
NATIVE_SELF_TESTS += runahead_native_interrupt
NATIVE_XLATE_runahead_native_interrupt := --native $(TOP_CASES)/runahead_native_interrupt.nat
NATIVE_ARGS_runahead_native_interrupt := $(TOP_ARGS_runahead_64)
NATIVE_EXPECT_runahead_native_interrupt = \
  --expect "rollback to 0x$(call native_symbol,runahead_native_interrupt,ra_irq_checkpoint) cause" \
  --expect "runahead: native episodes [1-9]" --expect "monitor: [1-9][0-9]* interrupts taken that ended runahead"
$(NATIVE_PROG)/runahead_native_interrupt.tc.hex: $(TOP_CASES)/runahead_native_interrupt.nat
$(NATIVE_PROG)/runahead_native_interrupt.elf: $(TOP_CASES)/native_runahead.h

# The same with the load and its consumer in one bundle, which holds in E4
NATIVE_SELF_TESTS += runahead_held_interrupt
NATIVE_PROGRAM_runahead_held_interrupt := runahead_native_interrupt
NATIVE_XLATE_runahead_held_interrupt := --native $(TOP_CASES)/runahead_held_interrupt.nat
NATIVE_ARGS_runahead_held_interrupt := $(TOP_ARGS_runahead_64)
NATIVE_EXPECT_runahead_held_interrupt = \
  --expect "rollback to 0x$(call native_symbol,runahead_native_interrupt,ra_irq_checkpoint) cause" \
  --expect "runahead: native episodes [1-9]" --expect "monitor: [1-9][0-9]* interrupts taken that ended runahead"
$(NATIVE_PROG)/runahead_held_interrupt.tc.hex: $(TOP_CASES)/runahead_held_interrupt.nat

# A bus error on the refill that started runahead from a bundle held in E4:
# the episode ends, the region replays and the fault is taken in guest mode
NATIVE_SELF_TESTS += runahead_held_bus_error
NATIVE_XLATE_runahead_held_bus_error := --native $(TOP_CASES)/runahead_held_bus_error.nat
NATIVE_ARGS_runahead_held_bus_error := $(TOP_ARGS_runahead_64) +slverr_low=80800000 +slverr_high=808000ff
NATIVE_MIN_COMMITS_runahead_held_bus_error := 0
NATIVE_EXPECT_runahead_held_bus_error := --expect-rollback ra_error_region:5 \
  --expect "^\# runahead enter at cycle [0-9]+\n\# rollback to [^\n]* cause 0 [^\n]*\n\# rollback to [^\n]* cause 5 "
$(NATIVE_PROG)/runahead_held_bus_error.tc.hex: $(TOP_CASES)/runahead_held_bus_error.nat
$(NATIVE_PROG)/runahead_held_bus_error.elf: $(TOP_CASES)/native_runahead.h

# A miss returning while native runahead resolves a mispredicted branch, the
# timer swept so the return falls on every cycle around the branch; returns
# after the exit must find the return stack of the checkpoint
NATIVE_SPIKE_TESTS += runahead_mispredict_native
NATIVE_XLATE_runahead_mispredict_native := --native $(TOP_CASES)/runahead_mispredict_native.nat
NATIVE_ARGS_runahead_mispredict_native = $(TOP_ARGS_runahead_64) $$$$(cat $(NATIVE_PROG)/runahead_mispredict_native.window)
NATIVE_EXPECT_runahead_mispredict_native := --expect "runahead: native episodes [1-9][0-9]" \
  --expect "return 0/[1-9][0-9]* mispredicted/resolved"
$(NATIVE_PROG)/runahead_mispredict_native.elf: $(TOP_CASES)/native_runahead.h

# Runahead invalid bits of ALU1 beside a load in LS1: of two probe loads in
# each episode exactly the one with a valid address is sent
NATIVE_SPIKE_TESTS += runahead_alu1_native
NATIVE_XLATE_runahead_alu1_native := --native $(TOP_CASES)/runahead_alu1_native.nat
NATIVE_ARGS_runahead_alu1_native := $(TOP_ARGS_runahead_64)
NATIVE_EXPECT_runahead_alu1_native := --expect "runahead: native episodes 12," \
  --expect "most sent in one episode 1," --expect "prefetch: 12 lines sent in runahead,"
$(NATIVE_PROG)/runahead_alu1_native.elf: $(TOP_CASES)/native_runahead.h

# A guest-mode episode runs over a call to a translated routine: no probe
# line of the native version is sent in runahead (each is used after the
# exit, so a sent one counts as used), and every call after an exit runs the
# native version (15 native commits at least)
NATIVE_SPIKE_TESTS += runahead_lookup_guest
NATIVE_XLATE_runahead_lookup_guest := --native $(TOP_CASES)/runahead_lookup_guest.nat
NATIVE_ARGS_runahead_lookup_guest := $(TOP_ARGS_runahead_64)
NATIVE_EXPECT_runahead_lookup_guest := --expect "runahead: episodes 12," \
  --expect "lines sent in runahead, 0 of them used by the program" --min-native-commits 15
$(NATIVE_PROG)/runahead_lookup_guest.elf: $(TOP_CASES)/native_runahead.h

# A native loop whose ALU or store-data micro-op reads the missing load of
# its own bundle: the bundle holds in E4 or E5 while W drains, and runahead
# starts from there
RA_SAME_BUNDLE_TESTS := runahead_native_same_bundle runahead_native_same_bundle_copy
NATIVE_FIGURE_TESTS += $(RA_SAME_BUNDLE_TESTS)
$(foreach t,$(RA_SAME_BUNDLE_TESTS),$(eval NATIVE_CHECK_$(t) := runahead-native))
$(foreach t,$(RA_SAME_BUNDLE_TESTS),$(eval NATIVE_ARGS_$(t) := $(TOP_ARGS_runahead_64)))
$(foreach t,$(RA_SAME_BUNDLE_TESTS),$(eval NATIVE_XLATE_$(t) := --native $(TOP_CASES)/$(t).nat))
$(NATIVE_PROG)/runahead_native_same_bundle_copy.elf: $(TOP_CASES)/runahead_native_same_bundle.c $(TOP_RUNTIME) \
  $(TOP_CASES)/native.h $(TOP_CASES)/native_link.ld | $(NATIVE_PROG)
	$(RISCV_CC) $(NATIVE_CFLAGS) -DCOPY $(TOP_CASES)/crt0.S $(TOP_CASES)/lib.c $< -o $@ $(NATIVE_LDFLAGS)

# Runahead entered from a native bundle held in E4 or E5 on its own load: a
# gated store before it, two misses with the ALU reading the second, store
# data into the runahead store cache and an FP consumer, over a miss timer
# sweep that makes the trigger return in the entry cycle
NATIVE_SPIKE_TESTS += runahead_held_native
NATIVE_XLATE_runahead_held_native := --native $(TOP_CASES)/runahead_held_native.nat
NATIVE_ARGS_runahead_held_native := $(TOP_ARGS_runahead_64)
NATIVE_EXPECT_runahead_held_native := --expect "runahead: native episodes [1-9][0-9]" \
  --expect "runahead: [1-9][0-9]* episodes ended two cycles after entry"
$(NATIVE_PROG)/runahead_held_native.tc.hex: $(TOP_CASES)/runahead_held_native.nat
$(NATIVE_PROG)/runahead_held_native.elf: $(TOP_CASES)/native_runahead.h

# The same sum with the add one bundle later, which must meet the figure
NATIVE_FIGURE_TESTS += runahead_native_next_bundle
NATIVE_PROGRAM_runahead_native_next_bundle := runahead_native_same_bundle
NATIVE_CHECK_runahead_native_next_bundle := runahead-native
NATIVE_ARGS_runahead_native_next_bundle := $(TOP_ARGS_runahead_64)
NATIVE_XLATE_runahead_native_next_bundle := --native $(TOP_CASES)/runahead_native_next_bundle.nat

# Runahead entry from a bundle that holds in E3 to E5 on its own missing load.
# The load is read in its bundle by an FMA, by store data (directly and
# through an ALU) and by an ALU behind a second miss, each checked against
# the reference at every commit point with at least 4 refills outstanding in
# one native episode. Then the trigger returning in the entry cycle, an
# interrupt in the entry cycle, a bus error on the trigger, a gated store
# ahead of the held bundle and runahead turned off around the wait. The
# younger-miss loop misses in the held bundle and again in the next one, and
# its store variant stores that value and reads it back in the bundle after.
RA_ENTRY_FIGURE_TESTS := runahead_entry_fma runahead_entry_store runahead_entry_two_misses \
  runahead_entry_younger_miss
RA_ENTRY_SPIKE_TESTS := $(RA_ENTRY_FIGURE_TESTS) runahead_entry_return runahead_entry_gated \
  runahead_entry_younger_store
RA_ENTRY_SELF_TESTS := runahead_entry_interrupt runahead_entry_error runahead_entry_off
RA_ENTRY_TESTS := $(RA_ENTRY_SPIKE_TESTS) $(RA_ENTRY_SELF_TESTS)
NATIVE_SPIKE_TESTS += $(RA_ENTRY_SPIKE_TESTS)
NATIVE_SELF_TESTS += $(RA_ENTRY_SELF_TESTS)
$(foreach t,$(RA_ENTRY_TESTS),$(eval NATIVE_XLATE_$(t) := --native $(TOP_CASES)/$(t).nat))
$(foreach t,$(RA_ENTRY_TESTS),$(eval NATIVE_ARGS_$(t) := $(TOP_ARGS_runahead_64)))
$(foreach t,$(RA_ENTRY_TESTS),$(eval $(NATIVE_PROG)/$(t).elf: $(TOP_CASES)/native_runahead.h))
RA_ENTRY_FOUR := --expect "runahead: native episodes [1-9][0-9]*, most refills outstanding in one native episode ([4-9]|[1-9][0-9]+)"
$(foreach t,$(RA_ENTRY_FIGURE_TESTS),$(eval NATIVE_EXPECT_$(t) := $(RA_ENTRY_FOUR)))
NATIVE_ARGS_runahead_entry_return += +entry_trace
NATIVE_EXPECT_runahead_entry_return := --expect "runahead: native episodes [1-9]" \
  --expect "lines: [0-9]+ runahead entries traced to their trigger.s fill, [1-9][0-9]* in a cycle that wrote its rows"
NATIVE_EXPECT_runahead_entry_gated := --expect "runahead: native episodes [1-9]"
# A load that waits for store data taken as invalid into the store buffer
NATIVE_EXPECT_runahead_entry_younger_store := $(RA_ENTRY_FOUR) \
  --expect "runahead: [1-9][0-9]* invalid store data in the store buffer, [0-9]+ from younger bundles, [1-9][0-9]* loads waited for it"
NATIVE_EXPECT_runahead_entry_interrupt := --expect "monitor: [1-9][0-9]* interrupts taken that ended runahead" \
  --expect "monitor: [0-9]+ runahead entries with an interrupt pending, [0-9]+ in the cycle it became pending, earliest rise [01] cycles after an entry"
NATIVE_ARGS_runahead_entry_error += +slverr_low=80800000 +slverr_high=80800fff
NATIVE_EXPECT_runahead_entry_error := --expect-rollback ra_error_load:5 --expect "runahead: native episodes [1-9]"
# The episode whose runahead path passes the write sends the four loads behind it
NATIVE_EXPECT_runahead_entry_off := --expect "most refills outstanding in one native episode ([5-9]|[1-9][0-9]+)"
# The two-miss loop and the gated store again under random memory timing
RA_ENTRY_RANDOM_TESTS := runahead_entry_two_misses_random runahead_entry_gated_random
NATIVE_SPIKE_TESTS += $(RA_ENTRY_RANDOM_TESTS)
$(foreach t,$(RA_ENTRY_RANDOM_TESTS),$(eval NATIVE_PROGRAM_$(t) := $(t:_random=)))
$(foreach t,$(RA_ENTRY_RANDOM_TESTS),$(eval NATIVE_XLATE_$(t) := --native $(TOP_CASES)/$(t:_random=).nat))
$(foreach t,$(RA_ENTRY_RANDOM_TESTS),$(eval $(NATIVE_PROG)/$(t).tc.hex: $(TOP_CASES)/$(t:_random=).nat))
$(foreach t,$(RA_ENTRY_RANDOM_TESTS),$(eval NATIVE_ARGS_$(t) := +l2_latency=131 +dram_latency=150 \
  +ready_percent=70 +valid_percent=60))
$(foreach t,$(RA_ENTRY_RANDOM_TESTS),$(eval NATIVE_SEED_$(t) := 5))
NATIVE_EXPECT_runahead_entry_two_misses_random := --expect "runahead: native episodes [1-9]"
NATIVE_EXPECT_runahead_entry_gated_random := --expect "runahead: native episodes [1-9]"

.PHONY: runahead-entry-figure
runahead-entry-figure: $(addprefix $(TOP_RUN)/,$(addsuffix .result,$(RA_ENTRY_FIGURE_TESTS)))
	@for t in $(RA_ENTRY_FIGURE_TESTS); do echo "$$t: $$(grep -h '^runahead: native episodes' $(TOP_RUN)/$$t.log)"; done

# Runahead exits while bundles that write every checkpointed register pass
# W, the miss timer swept over 96 rounds so that the exit meets each part of
# the stream, at three memory timings, in native and in guest mode
RA_RESTORE_NATIVE_TESTS := runahead_restore_write runahead_restore_write_slow runahead_restore_write_random
RA_RESTORE_GUEST_TESTS := runahead_restore_write_guest runahead_restore_write_guest_random
NATIVE_SPIKE_TESTS += $(RA_RESTORE_NATIVE_TESTS) $(RA_RESTORE_GUEST_TESTS)
$(foreach t,$(RA_RESTORE_NATIVE_TESTS) $(RA_RESTORE_GUEST_TESTS),$(eval NATIVE_PROGRAM_$(t) := runahead_restore_write))
RA_RESTORE_EXPECT := --expect "runahead exit restores, [1-9][0-9]* with a bundle complete in W that writes registers"
$(foreach t,$(RA_RESTORE_NATIVE_TESTS),$(eval NATIVE_EXPECT_$(t) := --expect "runahead: native episodes [1-9][0-9]" \
  $(RA_RESTORE_EXPECT)))
$(foreach t,$(RA_RESTORE_NATIVE_TESTS),$(eval NATIVE_XLATE_$(t) := --native $(TOP_CASES)/runahead_restore_write.nat))
$(foreach t,$(RA_RESTORE_NATIVE_TESTS),$(eval $(NATIVE_PROG)/$(t).tc.hex: $(TOP_CASES)/runahead_restore_write.nat))
$(foreach t,$(RA_RESTORE_GUEST_TESTS),$(eval NATIVE_EXPECT_$(t) := --min-native-commits 0 \
  --expect "runahead: episodes [1-9][0-9]" $(RA_RESTORE_EXPECT)))
NATIVE_ARGS_runahead_restore_write := $(TOP_ARGS_runahead_64)
NATIVE_ARGS_runahead_restore_write_slow := +l2_latency=97 +dram_latency=263 +ready_percent=100 +valid_percent=100
NATIVE_ARGS_runahead_restore_write_random := +l2_latency=131 +dram_latency=150 +ready_percent=70 +valid_percent=60
NATIVE_SEED_runahead_restore_write_random := 5
NATIVE_ARGS_runahead_restore_write_guest := $(TOP_ARGS_runahead_64)
NATIVE_ARGS_runahead_restore_write_guest_random := $(NATIVE_ARGS_runahead_restore_write_random)
NATIVE_SEED_runahead_restore_write_guest_random := 6
$(NATIVE_PROG)/runahead_restore_write.elf: $(TOP_CASES)/native_runahead.h

# A micro-interrupt whose firmware leaves a native call through its exception
# handler: the guest returns around it must still be predicted
NATIVE_SELF_TESTS += return_firmware_abort
NATIVE_XLATE_return_firmware_abort := --native $(TOP_CASES)/return_firmware_abort.nat
NATIVE_ARGS_return_firmware_abort = $$$$(cat $(NATIVE_PROG)/return_firmware_abort.window)
NATIVE_MIN_COMMITS_return_firmware_abort := 0
NATIVE_EXPECT_return_firmware_abort := --expect "return 0/[1-9][0-9]* mispredicted/resolved"

# Micro-interrupts taken at native commit points: at an EXIT, resuming in
# guest mode at the exit target, and inside a region, resuming native code at
# a privilege the firmware writes
UINT_RESUME_TESTS := uint_exit_commit uint_native_privilege
NATIVE_SELF_TESTS += $(UINT_RESUME_TESTS)
$(foreach t,$(UINT_RESUME_TESTS),$(eval NATIVE_XLATE_$(t) := --native $(TOP_CASES)/uint_resume.nat \
  --native $(TOP_CASES)/$(t).nat))
$(foreach t,$(UINT_RESUME_TESTS),$(eval $(NATIVE_PROG)/$(t).tc.hex: $(TOP_CASES)/uint_resume.nat))
$(foreach t,$(UINT_RESUME_TESTS),$(eval $(NATIVE_PROG)/$(t).elf: $(TOP_CASES)/uint_resume.h \
  $(TOP_CASES)/firmware_privilege.h))
NATIVE_MIN_COMMITS_uint_exit_commit := 4
NATIVE_EXPECT_uint_exit_commit = --expect "^\# micro-interrupt return at cycle [0-9]+\n(\# firmware commit [^\n]*\n)?core +0: 3 0x$(call native_symbol,uint_exit_commit,exit_return) "
NATIVE_MIN_COMMITS_uint_native_privilege := 4
NATIVE_EXPECT_uint_native_privilege := --expect-rollback privilege_rollback_next:33

# fwckptnative read by the first instructions after a rollback to guest mode,
# and by the trap vector when the cause traps: alias fault, exception, illegal
# bundle, device access, interrupt and a native runahead exit on an interrupt
NATIVE_SELF_TESTS += fwckpt_rollback
NATIVE_XLATE_fwckpt_rollback := --native $(TOP_CASES)/fwckpt_rollback.nat
NATIVE_ARGS_fwckpt_rollback := $(TOP_ARGS_runahead_64)
NATIVE_EXPECT_fwckpt_rollback = --expect-rollback ckpt_alias_resume:32 --expect-rollback ckpt_fault_resume:5 \
  --expect-rollback ckpt_illegal_resume:33 --expect-rollback ckpt_device_resume:36 \
  --expect-rollback ckpt_interrupt_resume:3 \
  --expect "rollback to 0x$(call native_symbol,fwckpt_rollback,ckpt_runahead_resume) cause" \
  --expect "runahead: native episodes [1-9]" --expect "monitor: [1-9][0-9]* interrupts taken that ended runahead"
$(NATIVE_PROG)/fwckpt_rollback.tc.hex: $(TOP_CASES)/fwckpt_rollback.nat

# Stride prefetcher. Each data page set sits between two pages that no
# access touches (pf_guard_low and pf_guard_high), and a data refill there
# fails the run; the data pages themselves are watched line by line.
pf_guards = +forbid0_low=$(call native_symbol,$(1),pf_guard_low) +forbid0_high=$(call native_symbol,$(1),pf_guard_low_last) \
  +forbid1_low=$(call native_symbol,$(1),pf_guard_high) +forbid1_high=$(call native_symbol,$(1),pf_guard_high_last) \
  +watch_low=$(call native_symbol,$(1),pf_data) +watch_high=$(call native_symbol,$(1),pf_data_last)
PF_HEADERS := $(TOP_CASES)/prefetch.h $(TOP_CASES)/prefetch_stream.h

# Strided loops at 64 B, 256 B and 4 KB and downwards, against the reference,
# with the counters checked by the program against the training rule
PF_STRIDE_TESTS := pf_stride_64 pf_stride_256 pf_stride_4k pf_stride_negative
NATIVE_SPIKE_TESTS += $(PF_STRIDE_TESTS)
$(foreach t,$(PF_STRIDE_TESTS),$(eval NATIVE_ARGS_$(t) = $$(call pf_guards,$(t)) +page_rule=1 +prefetch_limit=4 \
  +expect_prefetched_used=$(if $(filter pf_stride_4k,$(t)),0,1)))
$(foreach t,$(PF_STRIDE_TESTS),$(eval NATIVE_EXPECT_$(t) := --min-native-commits 0 --expect "^console: prefetch: issued"))
$(foreach t,$(PF_STRIDE_TESTS),$(eval $(NATIVE_PROG)/$(t).elf: $(PF_HEADERS) $(TOP_CASES)/prefetch_stride.h))
NATIVE_EXPECT_pf_stride_4k := --min-native-commits 0 --expect "^console: prefetch: issued 0 dropped 0 used 0" \
  --expect "^lines: 16 refills of 16 lines"

# Streams up to the end and down to the start of a page, and a byte stream:
# nothing read outside the guard pages or ahead of the first load of a page
NATIVE_SPIKE_TESTS += pf_page_end
NATIVE_ARGS_pf_page_end = $(call pf_guards,pf_page_end) +page_rule=1 +prefetch_limit=4
NATIVE_EXPECT_pf_page_end := --min-native-commits 0 --expect "^console: prefetch: issued [1-9]"
$(NATIVE_PROG)/pf_page_end.elf: $(PF_HEADERS)

# Strided loads over device memory: every request dropped, no data refill in
# the device region, each of the 92 device loads performed once
NATIVE_SELF_TESTS += pf_device
NATIVE_ARGS_pf_device := +forbid2_low=40000000 +forbid2_high=40000fff
NATIVE_MIN_COMMITS_pf_device := 0
NATIVE_EXPECT_pf_device := --expect "^lines: 0 forbidden refills, 92 device reads" \
  --expect "^console: prefetch: issued 0 dropped 57 used 0" --expect "^console: prefetch: issued 0 dropped 29 used 0"
$(NATIVE_PROG)/pf_device.elf: $(PF_HEADERS)

# Loads below a two-line translation cache range, guest loads into it and
# native-class loads through the native range: no refill of a range line that
# no load asked for
NATIVE_SELF_TESTS += pf_tc_range
NATIVE_XLATE_pf_tc_range := --native $(TOP_CASES)/pf_tc_range.nat
NATIVE_ARGS_pf_tc_range = $(call pf_guards,pf_tc_range) +page_rule=1 +prefetch_limit=4 \
  +forbid2_low=$(call native_symbol,pf_tc_range,pf_data) +forbid2_high=$(call native_symbol,pf_tc_range,pf_range_last) \
  +forbid3_low=803f0400 +forbid3_high=803f0fff
NATIVE_EXPECT_pf_tc_range := --expect "^console: pf_tc_range: 8 faults, 2 requests into the range"
$(NATIVE_PROG)/pf_tc_range.elf: $(PF_HEADERS)
$(NATIVE_PROG)/pf_tc_range.tc.hex: $(TOP_CASES)/pf_tc_range.nat

# Bus errors on prefetch reads (design review row 22). The data pages answer
# the first read of each line with SLVERR and later reads with data, so the
# bench can tell from the bus whether a load met the failed read: it must
# fault exactly when it sent or joined that read.
pf_once_errors = +slverr_low=$(call native_symbol,$(1),pf_data) +slverr_high=$(call native_symbol,$(1),pf_data_last) \
  +slverr_once=1 +error_rule=1
PF_MEMORY_300 := +l2_latency=300 +dram_latency=300 +ready_percent=100 +valid_percent=100
PF_ERROR_TESTS := pf_error_alone pf_join_error pf_join_error_runahead
NATIVE_SELF_TESTS += $(PF_ERROR_TESTS)
$(foreach t,$(PF_ERROR_TESTS),$(eval NATIVE_MIN_COMMITS_$(t) := 0))
$(foreach t,$(PF_ERROR_TESTS),$(eval $(NATIVE_PROG)/$(t).elf: $(PF_HEADERS) $(TOP_CASES)/prefetch_error.h))
NATIVE_ARGS_pf_error_alone = $(call pf_guards,pf_error_alone) $(call pf_once_errors,pf_error_alone) \
  +decerr_low=81000000 +decerr_high=81003fff +expect_early_errors=1 +page_rule=1 +prefetch_limit=4
NATIVE_ARGS_pf_join_error = $(call pf_guards,pf_join_error) $(call pf_once_errors,pf_join_error) $(PF_MEMORY_300) \
  +expect_joined_errors=1 +page_rule=1 +prefetch_limit=4
NATIVE_ARGS_pf_join_error_runahead = $(call pf_guards,pf_join_error_runahead) \
  $(call pf_once_errors,pf_join_error_runahead) $(PF_MEMORY_150) +expect_runahead_joined=1
NATIVE_EXPECT_pf_join_error_runahead := --expect "runahead: episodes [1-9]"

# The same in a native loop: the joining load rolls the region back, and the
# replay in guest mode gets the data, checked against the reference
NATIVE_SPIKE_TESTS += pf_join_error_native
NATIVE_ARGS_pf_join_error_native = $(call pf_guards,pf_join_error_native) $(call pf_once_errors,pf_join_error_native) \
  $(PF_MEMORY_300) +expect_joined_errors=1 +prefetch_limit=4
NATIVE_EXPECT_pf_join_error_native := --expect-rollback xlate_pf_slow_loop:5
$(NATIVE_PROG)/pf_join_error_native.elf: $(PF_HEADERS) $(TOP_CASES)/prefetch_native.h

# The MSHR share of prefetches (design review row 23): six streams with
# their requests in flight and a bundle of two misses each iteration, both
# misses read within 40 cycles of each other, never more prefetches in
# flight than MSHRLIMIT or, at 15, than the six that the rule of three free
# MSHRs allows, and some pairs sent with that many in flight
PF_MSHR_TESTS := pf_mshr_cap pf_mshr_cap_full pf_mshr_cap_native
NATIVE_SPIKE_TESTS += $(PF_MSHR_TESTS)
pf_pairs = +pair_low=$(call native_symbol,$(1),pf_pairs_begin) +pair_high=$(call native_symbol,$(1),pf_data_last) \
  +pair_gap=40 +expect_pairs=64 +expect_pairs_at_limit=1 +prefetch_limit=$(2)
NATIVE_ARGS_pf_mshr_cap = $(call pf_guards,pf_mshr_cap) $(call pf_pairs,pf_mshr_cap,4) $(PF_MEMORY_150) +page_rule=1
NATIVE_ARGS_pf_mshr_cap_full = $(call pf_guards,pf_mshr_cap_full) $(call pf_pairs,pf_mshr_cap_full,6) $(PF_MEMORY_150) \
  +page_rule=1
NATIVE_ARGS_pf_mshr_cap_native = $(call pf_guards,pf_mshr_cap_native) $(call pf_pairs,pf_mshr_cap_native,6) \
  $(PF_MEMORY_150)
$(foreach t,$(PF_MSHR_TESTS),$(eval NATIVE_EXPECT_$(t) := --min-native-commits 0 --expect "^console: prefetch: issued [1-9]"))
NATIVE_EXPECT_pf_mshr_cap_native := --expect "^console: prefetch: issued [1-9]"
$(foreach t,$(PF_MSHR_TESTS),$(eval $(NATIVE_PROG)/$(t).elf: $(PF_HEADERS) $(TOP_CASES)/prefetch_pairs.h))

# SFENCE.VMA and a satp write in mid-stream: the stream without a clear must
# read line 4 of its second page, and the two after a clear nothing of
# theirs beyond line 0
NATIVE_SPIKE_TESTS += pf_clear
NATIVE_ARGS_pf_clear = $(call pf_guards,pf_clear) +page_rule=1 +prefetch_limit=4 \
  +expect_read0=$(call native_symbol,pf_clear,pf_clear_expected) \
  +forbid2_low=$(call native_symbol,pf_clear,pf_clear_sfence_low) \
  +forbid2_high=$(call native_symbol,pf_clear,pf_clear_sfence_high) \
  +forbid3_low=$(call native_symbol,pf_clear,pf_clear_satp_low) \
  +forbid3_high=$(call native_symbol,pf_clear,pf_clear_satp_high)
NATIVE_EXPECT_pf_clear := --min-native-commits 0 --expect "^console: prefetch: issued [1-9]"
$(NATIVE_PROG)/pf_clear.elf: $(PF_HEADERS)

# Stores racing the prefetches of their lines, and prefetch fills with dirty
# victims, against the reference
NATIVE_SPIKE_TESTS += pf_store_race pf_dirty_victim
NATIVE_ARGS_pf_store_race = $(call pf_guards,pf_store_race) +prefetch_limit=4 +expect_prefetched_used=1
NATIVE_ARGS_pf_dirty_victim = $(call pf_guards,pf_dirty_victim) +page_rule=1 +prefetch_limit=4 \
  +expect_prefetched_used=1
NATIVE_EXPECT_pf_store_race := --min-native-commits 0 --expect "^console: prefetch: issued [1-9]"
NATIVE_EXPECT_pf_dirty_victim := $(NATIVE_EXPECT_pf_store_race)
$(NATIVE_PROG)/pf_store_race.elf $(NATIVE_PROG)/pf_dirty_victim.elf: $(PF_HEADERS)

# The prefetcher and runahead together, in guest and in native mode
NATIVE_SPIKE_TESTS += pf_runahead_guest pf_runahead_native
NATIVE_ARGS_pf_runahead_guest = $(call pf_guards,pf_runahead_guest) $(PF_MEMORY_150)
NATIVE_ARGS_pf_runahead_native = $(call pf_guards,pf_runahead_native) $(PF_MEMORY_150)
NATIVE_EXPECT_pf_runahead_guest := --min-native-commits 0 --expect "runahead: episodes [1-9]" \
  --expect "^console: prefetch: issued [1-9]"
NATIVE_EXPECT_pf_runahead_native := --expect "runahead: native episodes [1-9]" --expect "^console: prefetch: issued [1-9]"
$(NATIVE_PROG)/pf_runahead_guest.elf: $(PF_HEADERS)
$(NATIVE_PROG)/pf_runahead_native.elf: $(PF_HEADERS) $(TOP_CASES)/prefetch_native.h

# Drops for a duplicate line, a full queue, a cached line, a line in flight
# and a clear, with exact counts, against the reference
NATIVE_SPIKE_TESTS += pf_drop_reasons
NATIVE_ARGS_pf_drop_reasons = $(call pf_guards,pf_drop_reasons) +page_rule=1 +prefetch_limit=4
NATIVE_EXPECT_pf_drop_reasons := --min-native-commits 0 --expect "^console: prefetch: issued 0 dropped [1-9]"
$(NATIVE_PROG)/pf_drop_reasons.elf: $(PF_HEADERS)

# A dense native stream whose counters must grow with the loop (row 25), a
# range written over a prefetch in flight (row 26) and counter writes (row 27)
NATIVE_SPIKE_TESTS += pf_stream_native
NATIVE_ARGS_pf_stream_native = $(call pf_guards,pf_stream_native) $(PF_MEMORY_150)
NATIVE_EXPECT_pf_stream_native := --expect "^console: prefetch: issued [1-9]"
$(NATIVE_PROG)/pf_stream_native.elf: $(PF_HEADERS) $(TOP_CASES)/prefetch_native.h $(TOP_CASES)/prefetch_triad.h
# The same stream in native runahead episodes
NATIVE_SPIKE_TESTS += pf_stream_native_runahead
NATIVE_ARGS_pf_stream_native_runahead = $(call pf_guards,pf_stream_native_runahead) $(PF_MEMORY_150)
NATIVE_EXPECT_pf_stream_native_runahead := --expect "runahead: native episodes [1-9]" \
  --expect "^console: prefetch: issued [1-9]"
$(NATIVE_PROG)/pf_stream_native_runahead.elf: $(PF_HEADERS) $(TOP_CASES)/prefetch_native.h \
  $(TOP_CASES)/prefetch_triad.h
NATIVE_SELF_TESTS += pf_range_late pf_counter_write pf_range_wait
NATIVE_MIN_COMMITS_pf_range_late := 0
NATIVE_MIN_COMMITS_pf_counter_write := 0
NATIVE_ARGS_pf_range_late = $(call pf_guards,pf_range_late) $(PF_MEMORY_300) \
  +expect_read0=$(call native_symbol,pf_range_late,pf_range_line)
NATIVE_ARGS_pf_counter_write = $(call pf_guards,pf_counter_write)
$(NATIVE_PROG)/pf_range_late.elf $(NATIVE_PROG)/pf_counter_write.elf: $(PF_HEADERS)
# The same range written while the prefetch waits for the write response of
# its line's writeback
NATIVE_MIN_COMMITS_pf_range_wait := 0
NATIVE_ARGS_pf_range_wait = $(call pf_guards,pf_range_wait) +l2_latency=1500 +dram_latency=40 \
  +ready_percent=100 +valid_percent=100 +range_wait_line=$(call native_symbol,pf_range_wait,pf_wait_line)
$(NATIVE_PROG)/pf_range_wait.elf: $(PF_HEADERS)

# Tag checks may take a pipe's port from a held load only while W waits on a
# refill: dense loads, a divide holding W, and the reference on every value
NATIVE_SPIKE_TESTS += pf_held_check
NATIVE_ARGS_pf_held_check = $(call pf_guards,pf_held_check)
NATIVE_EXPECT_pf_held_check := --min-native-commits 0 --expect "^console: prefetch: issued"
$(NATIVE_PROG)/pf_held_check.elf: $(PF_HEADERS)

# Requests dropped after waiting: cleared when the prefetcher is turned off,
# and by a range written before their allocation, with no read of them
NATIVE_SELF_TESTS += pf_drop_late
NATIVE_MIN_COMMITS_pf_drop_late := 0
NATIVE_ARGS_pf_drop_late = $(call pf_guards,pf_drop_late) +page_rule=1 \
  +forbid2_low=$(call native_symbol,pf_drop_late,pf_late_low) +forbid2_high=$(call native_symbol,pf_drop_late,pf_late_high)
NATIVE_EXPECT_pf_drop_late := --expect "^console: pf_drop_late: done"
$(NATIVE_PROG)/pf_drop_late.elf: $(PF_HEADERS)

# Lookup refill queue: the visits a translated routine called late in a round
# of untranslated calls runs in guest mode, and a full queue of bucket reads in
# flight across a TLC invalidate and across an SFENCE.VMA. The bucket reads of
# the flush tests take the data of their AR handshake and return long after
# the flush (3,000 cycles, and 10,000 behind the FENCE.I that the SFENCE.VMA
# test needs), so a stale fill would bring back the old translation.
LOOKUP_QUEUE_MEMORY := +ready_percent=100 +valid_percent=100
NATIVE_SELF_TESTS += lookup_queue_visits
NATIVE_XLATE_lookup_queue_visits := --native $(TOP_CASES)/lookup_queue_visits.nat
NATIVE_ARGS_lookup_queue_visits := +l2_latency=150 +dram_latency=150 $(LOOKUP_QUEUE_MEMORY)
$(NATIVE_PROG)/lookup_queue_visits.tc.hex: $(TOP_CASES)/lookup_queue_visits.nat
# The visits program again, with a reset of the core and the memory as soon as
# eight bucket reads are out; the program then runs again from the start
NATIVE_SELF_TESTS += lookup_queue_reset
NATIVE_PROGRAM_lookup_queue_reset := lookup_queue_visits
NATIVE_XLATE_lookup_queue_reset := $(NATIVE_XLATE_lookup_queue_visits)
NATIVE_ARGS_lookup_queue_reset := $(NATIVE_ARGS_lookup_queue_visits) +reset_pulse_at=1 +reset_pulse_lookups=8
NATIVE_EXPECT_lookup_queue_reset := --expect "reset pulse at cycle [0-9]+ with [0-9]+ data refills and 8 lookup reads"
$(NATIVE_PROG)/lookup_queue_reset.tc.hex: $(TOP_CASES)/lookup_queue_visits.nat
LOOKUP_FLUSH_TESTS := lookup_queue_invalidate lookup_queue_sfence
NATIVE_SELF_TESTS += $(LOOKUP_FLUSH_TESTS)
$(foreach t,$(LOOKUP_FLUSH_TESTS),$(eval NATIVE_XLATE_$(t) := --native $(TOP_CASES)/lookup_queue_flush.nat))
NATIVE_ARGS_lookup_queue_invalidate := +lookup_latency=3000 +read_early
NATIVE_ARGS_lookup_queue_sfence := +lookup_latency=10000 +read_early
$(foreach t,$(LOOKUP_FLUSH_TESTS),$(eval $(NATIVE_PROG)/$(t).tc.hex: $(TOP_CASES)/lookup_queue_flush.nat))
$(foreach t,$(LOOKUP_FLUSH_TESTS),$(eval $(NATIVE_PROG)/$(t).elf: $(TOP_CASES)/lookup_queue_flush.h))
NATIVE_EXPECT_lookup_queue_invalidate := --expect "^lookup: [0-9]+ flushes, ([2-9]|[1-9][0-9]+) with the queue full, ([2-9]|[1-9][0-9]+) with reads in flight"
NATIVE_EXPECT_lookup_queue_sfence := --expect "^lookup: [0-9]+ flushes, [1-9][0-9]* with the queue full, [1-9][0-9]* with reads in flight"

# A stream over the ends of four virtual pages in S-mode and then in U-mode
# under Sv39, the pages mapped out of order: every request inside the page of
# its load, and some of them used
NATIVE_SPIKE_TESTS += pf_sv39_stream
NATIVE_ARGS_pf_sv39_stream = $(call pf_guards,pf_sv39_stream) +page_rule=1 +prefetch_limit=4 \
  +expect_prefetched_used=1
NATIVE_EXPECT_pf_sv39_stream := --min-native-commits 0 --expect "^console: prefetch: issued [1-9]"
$(NATIVE_PROG)/pf_sv39_stream.elf: $(PF_HEADERS) $(TOP_CASES)/supervisor.h

# Device reads in firmware context: a read followed by a bundle whose LS1 load
# fails its refill, and a device load in LS1 behind a device store in LS0
NATIVE_SELF_TESTS += firmware_device_younger_fault firmware_device_store_order
NATIVE_XLATE_firmware_device_younger_fault := --native $(TOP_CASES)/firmware_device_younger_fault.nat
NATIVE_ARGS_firmware_device_younger_fault := +device_latency=150 +slverr_low=80800000 +slverr_high=808000ff \
  +l2_latency=10 +dram_latency=20
NATIVE_MIN_COMMITS_firmware_device_younger_fault := 0
NATIVE_XLATE_firmware_device_store_order := --native $(TOP_CASES)/firmware_device_store_order.nat
NATIVE_ARGS_firmware_device_store_order := +device_latency=1
NATIVE_MIN_COMMITS_firmware_device_store_order := 0

# Firmware bundles whose own ALU, MD, FP or store micro-ops read the result
# of their device load, or of the load beside it, with refills that succeed,
# hit or fail beside the device load, a device read answered with SLVERR, and
# the load with its reader in the routine's first bundle. The refill of a
# missing load in the other pipe must return before the device is read, and
# the SLVERR register is read once in each of the two rounds. A hang ends at
# the bench's watchdog, and a run past the cycle limit fails.
DEVICE_CONSUMER_TESTS := device_firmware_consumer device_firmware_consumer_slow_device \
  device_firmware_consumer_slow_memory device_firmware_consumer_backpressure
NATIVE_SELF_TESTS += $(DEVICE_CONSUMER_TESTS)
$(foreach t,$(DEVICE_CONSUMER_TESTS),$(eval NATIVE_PROGRAM_$(t) := device_firmware_consumer))
$(foreach t,$(DEVICE_CONSUMER_TESTS),$(eval NATIVE_XLATE_$(t) := --native $(TOP_CASES)/device_firmware_consumer.nat))
$(foreach t,$(DEVICE_CONSUMER_TESTS),$(eval NATIVE_MIN_COMMITS_$(t) := 0))
$(foreach t,$(DEVICE_CONSUMER_TESTS),$(eval $(NATIVE_PROG)/$(t).tc.hex: $(TOP_CASES)/device_firmware_consumer.nat))
$(foreach t,$(DEVICE_CONSUMER_TESTS),$(eval NATIVE_EXPECT_$(t) = $$(DEVICE_CONSUMER_EXPECT)))
consumer_symbol = $(call native_symbol,device_firmware_consumer,$(1))
consumer_line = $$(shell grep -w $(1) $(NATIVE_PROG)/device_firmware_consumer.syms | cut -c7-16)
consumer_first = "(?s)\A(?:(?!read id 13 address $(2) |response $(call consumer_line,$(1))).)*+response $(call consumer_line,$(1))"
DEVICE_CONSUMER_SLVERR := read id 13 address 00400001f8
DEVICE_CONSUMER_BENCH = +slverr_low=400001f8 +slverr_high=400001ff \
  +decerr_low=$(call consumer_symbol,consumer_error_lines) +decerr_high=$(call consumer_symbol,consumer_error_last) \
  +read_trace +line_trace +watch_low=$(call consumer_symbol,consumer_lines) \
  +watch_high=$(call consumer_symbol,consumer_lines_last) +timeout=400000
DEVICE_CONSUMER_EXPECT = --expect "^console: device_firmware_consumer: [0-9]+ cases in each of 2 rounds, 0 failed, 0 guest traps" \
  --expect $(call consumer_first,consumer_order_ls1,0040000150) \
  --expect $(call consumer_first,consumer_order_ls0,0040000158) \
  --expect "(?s)\A(?:(?:(?!$(DEVICE_CONSUMER_SLVERR) ).)*+$(DEVICE_CONSUMER_SLVERR) ){2}(?:(?!$(DEVICE_CONSUMER_SLVERR) ).)*+\Z"
NATIVE_ARGS_device_firmware_consumer = $(DEVICE_CONSUMER_BENCH) +l2_latency=30 +dram_latency=60 \
  +device_latency=1 +device_latency_high=12
NATIVE_ARGS_device_firmware_consumer_slow_device = $(DEVICE_CONSUMER_BENCH) +l2_latency=30 +dram_latency=60 \
  +device_latency=20 +device_latency_high=90
NATIVE_ARGS_device_firmware_consumer_slow_memory = $(DEVICE_CONSUMER_BENCH) +l2_latency=150 +dram_latency=300 \
  +device_latency=1 +device_latency_high=30
NATIVE_ARGS_device_firmware_consumer_backpressure = $(DEVICE_CONSUMER_BENCH) +l2_latency=45 +dram_latency=60 \
  +device_latency=1 +device_latency_high=90 +ready_percent=50 +valid_percent=60
NATIVE_SEED_device_firmware_consumer_backpressure := 2

native_program = $(or $(NATIVE_PROGRAM_$(1)),$(1))
native_check = $(or $(NATIVE_CHECK_$(1)),$(if $(filter $(1),$(NATIVE_SELF_TESTS)),nself,nspike))
native_sim_args = $(TOP_SIM_FILES) \
  +image=$(NATIVE_PROG)/$(call native_program,$(1)).hex +native_image=$(NATIVE_PROG)/$(1).tc.hex \
  +commit_log=$(TOP_RUN)/$(1).commit $(NATIVE_ARGS_$(1)) $$$$(cat $(NATIVE_PROG)/$(1).tc.window)

$(NATIVE_PROG):
	mkdir -p $@

$(NATIVE_PROG)/%.elf: $(TOP_CASES)/%.c $(TOP_RUNTIME) $(TOP_CASES)/native.h $(TOP_CASES)/native_link.ld | $(NATIVE_PROG)
	$(RISCV_CC) $(NATIVE_CFLAGS) $(TOP_CASES)/crt0.S $(TOP_CASES)/lib.c $< -o $@ $(NATIVE_LDFLAGS)

$(NATIVE_PROG)/%.elf: $(TOP_CASES)/%.S $(TOP_RUNTIME) $(TOP_CASES)/native.h $(TOP_CASES)/native_link.ld | $(NATIVE_PROG)
	$(RISCV_CC) $(NATIVE_CFLAGS) $(TOP_CASES)/crt0.S $(TOP_CASES)/lib.c $< -o $@ $(NATIVE_LDFLAGS)

$(NATIVE_PROG)/%.syms: $(NATIVE_PROG)/%.elf
	$(RISCV_NM) $< > $@

# PC ranges of the DBT CSR setup (native_setup, native_setup_* and native_off),
# which the reference simulator does not have
$(NATIVE_PROG)/%.skip: $(NATIVE_PROG)/%.elf
	$(RISCV_NM) -S $< | $(PYTHON) -c 'import sys; print(" ".join("--skip %x:%x" % (int(f[0], 16), \
	  int(f[0], 16) + int(f[1], 16)) for f in (l.split() for l in sys.stdin) \
	  if len(f) == 4 and (f[3].startswith("native_setup") or f[3] == "native_off")))' > $@

define native_test_rule
$(NATIVE_PROG)/$(1).tc.hex: $(NATIVE_PROG)/$(call native_program,$(1)).elf $(TOP_SCRIPTS)/translate.py \
  $(wildcard $(TOP_CASES)/$(1).nat)
	$(PYTHON) $(TOP_SCRIPTS)/translate.py $$< $$@ --map $(NATIVE_PROG)/$(1).map $(NATIVE_XLATE_$(1)) > /dev/null

$(TOP_RUN)/$(1).result: $(NATIVE_PROG)/$(call native_program,$(1)).hex $(NATIVE_PROG)/$(1).tc.hex \
  $(NATIVE_PROG)/$(call native_program,$(1)).skip $(NATIVE_PROG)/$(call native_program,$(1)).syms \
  $(if $(filter nspike,$(call native_check,$(1))),$(NATIVE_PROG)/$(call native_program,$(1)).spike) \
  $(TOP_SOURCES) $(TOP_SCRIPTS)/native_compare.py | $(TOP_RUN)
	@$$(call sim_run_shared,$(call native_sim_args,$(1)),lod_tb_top,$(or $(NATIVE_SEED_$(1)),1)) > $(TOP_RUN)/$(1).log 2>&1; \
	status=$$$$?; echo $$$$SECONDS > $(TOP_RUN)/$(1).seconds; \
	case "$(call native_check,$(1))" in \
	nspike) $(PYTHON) $(TOP_SCRIPTS)/native_compare.py $(TOP_RUN)/$(1).commit \
	          $(NATIVE_PROG)/$(call native_program,$(1)).spike $$$$(cat $(NATIVE_PROG)/$(call native_program,$(1)).skip) \
	          --sim-log $(TOP_RUN)/$(1).log --sim-status $$$$status \
	          --reference-status $$$$(cat $(NATIVE_PROG)/$(call native_program,$(1)).spike.status) \
	          --symbols $(NATIVE_PROG)/$(call native_program,$(1)).syms \
	          $(NATIVE_EXPECT_$(1)) --name top.$(1) > $$@ ;; \
	nself) $(PYTHON) $(TOP_SCRIPTS)/native_compare.py $(TOP_RUN)/$(1).commit /dev/null \
	          --sim-log $(TOP_RUN)/$(1).log --sim-status $$$$status --self-checked \
	          --min-native-commits $(or $(NATIVE_MIN_COMMITS_$(1)),1) \
	          --symbols $(NATIVE_PROG)/$(call native_program,$(1)).syms \
	          $(NATIVE_EXPECT_$(1)) --name top.$(1) > $$@ ;; \
	*) $(PYTHON) $(TOP_SCRIPTS)/figures.py $(call native_check,$(1)) $(TOP_RUN)/$(1).log \
	     --sim-status $$$$status --name top.$(1) > $$@ ;; \
	esac; cat $$@; tail -n 1 $$@ | grep -q "^TEST PASSED"
endef
$(foreach test,$(NATIVE_TESTS),$(eval $(call native_test_rule,$(test))))

# Compile cache warm-up: a guest, a virtual memory and a native program run
# one after another, and every core run starts from what they compiled
# (tools/README.rst). Their verdicts are the tests' own business.
TOP_WARM_ARGS = $(TOP_SIM_FILES) +commit_log=$(SIM_CACHE)/warm.commit +store_log=$(SIM_CACHE)/warm.stores

$(SIM_CACHE)/warm.done: $(TOP_PROG)/sort.hex $(TOP_PROG)/vm.hex $(NATIVE_PROG)/native_basic.hex \
  $(NATIVE_PROG)/native_basic.tc.hex $(TOP_SOURCES)
	@mkdir -p $(SIM_CACHE); for images in "+image=$(word 1,$^)" "+image=$(word 2,$^)" \
	  "+image=$(word 3,$^) +native_image=$(word 4,$^)"; do \
	  $(call sim_warm,$(TOP_WARM_ARGS) $$images,lod_tb_top,1); \
	done > $(SIM_CACHE)/warm.log 2>&1; touch $@

$(addprefix $(TOP_RUN)/,$(addsuffix .result,$(TOP_TESTS) $(NATIVE_TESTS))): | $(SIM_CACHE_WARM)

.PRECIOUS: $(NATIVE_PROG)/%.c $(NATIVE_PROG)/late_read_%.S $(NATIVE_PROG)/late_read_%.cases $(NATIVE_PROG)/%.nat $(NATIVE_PROG)/%.expect $(NATIVE_PROG)/%.elf $(NATIVE_PROG)/%.hex $(NATIVE_PROG)/%.spike $(NATIVE_PROG)/%.skip $(NATIVE_PROG)/%.syms \
  $(NATIVE_PROG)/%.tc.hex

.PHONY: test-native native-figure lookup-figure exit-native-figure exit-guest-figure exit-btb-figure \
  exit-btb-empty-figure
test-top: $(addprefix $(TOP_RUN)/,$(addsuffix .result,$(NATIVE_TESTS)))

test-native: $(addprefix $(TOP_RUN)/,$(addsuffix .result,$(NATIVE_TESTS)))
	@cat $^ | grep -c '^TEST PASSED' | xargs printf 'native tests passed: %s\n'; \
	failed=$$(cat $^ | grep '^TEST FAILED' | sed 's/TEST FAILED //' | tr '\n' ' '); \
	if [ -n "$$failed" ]; then echo "native tests failed: $$failed"; exit 1; fi

# Every native test's translation against the reference decoder and the
# package's lookup functions
NATIVE_IMAGES = $(foreach test,$(NATIVE_TESTS),$(NATIVE_PROG)/$(test).tc.hex)
$(TOP_RUN)/native_image_selftest.result: $(NATIVE_IMAGES) dv/tb/lod_tb_native_image.sv \
  dv/model/lod_native_pkg.sv | $(TOP_RUN)
	@for image in $(NATIVE_IMAGES); do echo "$$image $${image%.tc.hex}.map"; done > $(TOP_RUN)/native_images.txt; \
	$(PYTHON) $(TOP_SCRIPTS)/translate.py --selftest > $(TOP_RUN)/native_image_selftest.log 2>&1; status=$$?; \
	$(call sim_run,rtl/lod_pkg.sv dv/model/lod_native_pkg.sv dv/tb/lod_tb_native_image.sv \
	  +native_list=$(TOP_RUN)/native_images.txt,lod_tb_native_image,1) \
	  >> $(TOP_RUN)/native_image_selftest.log 2>&1 && [ $$status -eq 0 ] \
	  && grep -q '^TEST PASSED' $(TOP_RUN)/native_image_selftest.log \
	  && echo "TEST PASSED top.native_image_selftest" > $@ \
	  || { grep -E 'ERROR|image:|translate:' $(TOP_RUN)/native_image_selftest.log | head; \
	       echo "TEST FAILED top.native_image_selftest"; } > $@; cat $@; tail -n 1 $@ | grep -q "^TEST PASSED"

test-top: $(TOP_RUN)/native_image_selftest.result

