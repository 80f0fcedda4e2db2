# Grenoble-FIB build and test targets

SHELL := /bin/bash
BUILD ?= build
JOBS ?= 2
VERILATOR ?= verilator
ROUTE_F := rtl/gr_fib_route.f
RUMUR_CFLAGS := -O2 -mcx16

RESULTS := $(BUILD)/results
UNIT_TESTS := cmd nhop_upd lookup walk alloc build build_model build_lat ram ram_tree prim cnt csr aclupd_smoke acl aclupd \
	aclupd_lat1 aclupd_lat5
TOP_TESTS := registers smoke lookup route errors ecmp barrier reset random1 random2 random3 fill fanout dense \
	blocks_v4 blocks_v6 blocks_cover ecmp_race hash_change ipv4_upper ready_valid init_time unsupported \
	field_limits reset_values held_beats group_limits reset_command churn_worst
ACL_TOP_TESTS := smoke lookup random1 reset registers actions priority ranges tuple stash commit \
	discard generation stage counters reset_traffic fill edges exact counter_ids limits order \
	stash_race stash_moves commit_race
ALL_TESTS := $(UNIT_TESTS) $(addprefix top_,$(TOP_TESTS)) perf
ACL_TOP_ALL := $(addprefix top_acl_,$(ACL_TOP_TESTS)) perf_acl
ALL_TESTS += $(ACL_TOP_ALL)
COVER_TOP_TESTS := cover_v6 cover_v4 cover_stall cover_reset
ALL_TESTS += $(addprefix top_,$(COVER_TOP_TESTS))
POOL_TOP_TESTS := exhaust limbo churn refill drain v6_path split32 drain_level2
ALL_TESTS += $(addprefix top_pool_,$(POOL_TOP_TESTS))
TILE_TOP_TESTS := lookup random acl_commit churn ecmp_race node_group
ALL_TESTS += $(addprefix tiles_,$(TILE_TOP_TESTS))
MUTANT_UNITS := alloc cmd lkfe nhop pool walk build acl cnt prim

.PHONY: all ci lint elab test perf perf_loaded mutants formal synth place-unit model encoding clean acl_load acl_top

all: lint elab test

# Verilator build slots
# Every Verilator run waits for one of VERILATOR_SLOTS slots in .ci/bin, so
# that parallel model builds stay within the memory of the machine. A
# top-level testbench build peaks at about 2.5 GB. A job that waits for a
# slot lends its make job to another step until it holds the slot.
#
# Jobs and build slots of make ci
# CI_CORES is taken from nproc and CI_MEM_GB from MemAvailable in
# /proc/meminfo, and each can be set on the command line, as can the three
# figures that follow from them:
#   CI_JOBS          one make job per core, at least 1
#   CI_TOP_JOBS      C++ compile jobs of each top-level testbench build, half the cores, at least 2
#   VERILATOR_SLOTS  one model build per 3 GB, at most one per core, at least 1
# A top-level build heads one of the longest chains, and a unit test build
# compiles with JOBS (2) jobs, so on two cores a top-level build with a
# single job would get the smaller share of the machine.
ifeq ($(origin CI_CORES),undefined)
CI_CORES := $(shell nproc)
endif
ifeq ($(origin CI_MEM_GB),undefined)
CI_MEM_GB := $(shell awk '/^MemAvailable:/ { printf "%d", $$2 / 1048576 }' /proc/meminfo)
endif
at_least_one = $(if $(filter-out 0,$(1)),$(1),1)
ifeq ($(origin CI_JOBS),undefined)
CI_JOBS := $(call at_least_one,$(CI_CORES))
endif
ifeq ($(origin CI_TOP_JOBS),undefined)
CI_TOP_JOBS := $(shell echo $$(( $(CI_CORES) / 2 > 2 ? $(CI_CORES) / 2 : 2 )))
endif
ifeq ($(origin VERILATOR_SLOTS),undefined)
VERILATOR_SLOTS := $(call at_least_one,$(shell m=$$(( $(CI_MEM_GB) / 3 )); echo $$(( m < $(CI_CORES) ? m : $(CI_CORES) ))))
endif
export VERILATOR_SLOTS
export VERILATOR_SLOT_DIR := $(abspath $(BUILD))/slots
export VERILATOR_OPT_FAST ?= -O1
export PATH := $(CURDIR)/.ci/bin:$(PATH)

# Compiler cache of the model C++
# The cache paths are taken relative to the checkout, so that a mutant copy
# under build/mutants finds the objects of its unit test build.
OBJCACHE ?= $(if $(shell command -v ccache),ccache)
export OBJCACHE
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR := $(CURDIR)
export CCACHE_MAXSIZE ?= 10G

# Write the wall and CPU seconds of a step to $(1).time
# The CPU time is the user and system time of the recipe's finished children,
# which bash reports through times. It must run in the recipe shell itself,
# because a subshell starts with no child time.
CPU_SECONDS := awk 'NR == 2 { split($$1, user, /[ms]/); split($$2, kernel, /[ms]/); \
	printf "%d", user[1] * 60 + user[2] + kernel[1] * 60 + kernel[2] + 0.5 }'
clock_step = times > $(1).times; echo "$$(( $$(date +%s) - start )) $$($(CPU_SECONDS) $(1).times)" > $(1).time; rm -f $(1).times
wall_time = $$(cut -d ' ' -f 1 $(RESULTS)/$(1).time)

# Run one step, keep its log, status and time, and fail with its status
define run_step
	@mkdir -p $(RESULTS)
	@echo "$(1): started"
	@start=$$(date +%s); set -o pipefail; ( $(2) ) > $(RESULTS)/$(1).log 2>&1; status=$$?; \
	  echo $$status > $(RESULTS)/$(1).status; $(call clock_step,$(RESULTS)/$(1)); \
	  if [ $$status -eq 0 ]; then echo "$(1): passed in $(call wall_time,$(1)) s"; \
	  else tail -n 20 $(RESULTS)/$(1).log; echo "$(1): FAILED, exit $$status, log in $(RESULTS)/$(1).log"; fi; \
	  exit $$status
endef

# Every step runs, and the run fails if any step failed
# Tests, proofs and mutants share one job pool. A step that cannot start
# because what it needs failed to build has no status and counts as failed.
#
# Each model with its tests, and each unit test with its mutants, is one
# chain, run by a make of its own on the shared job server. A single make
# would pass over a step whose build is still running and come back to it
# only after it had started every later goal, so a long test or a mutant
# step could start last. The chains start longest first, the short steps
# fill the cores that remain, and the coverage step only merges the data
# of the test steps, so it runs once every chain has ended.
longest_first = $(1) $(filter-out $(1),$(2))
CI_CHAIN_top_tiles = $(addprefix test-tiles_,$(call longest_first,lookup churn acl_commit,$(TILE_TOP_TESTS)))
CI_CHAIN_top_acl = test-perf_acl $(addprefix test-top_acl_,$(call longest_first,lookup random1 fill commit counters,$(ACL_TOP_TESTS)))
CI_CHAIN_top = $(addprefix test-top_,$(COVER_TOP_TESTS) blocks_v6 blocks_v4) test-perf \
	$(addprefix test-top_,$(filter-out blocks_v6 blocks_v4,$(TOP_TESTS)))
CI_CHAIN_top_pool = $(addprefix test-top_pool_,$(call longest_first,churn drain_level2 drain split32,$(POOL_TOP_TESTS)))
ci_chain = $(if $(filter unit_%,$(1)),$(call mutant_baselines,$(1:unit_%=%)) mutants-$(1:unit_%=%),$(CI_CHAIN_$(1)))
CI_UNIT_CHAINS = $(addprefix unit_,build ram alloc walk acl cmd lookup aclupd prim nhop_upd cnt)
CI_CHAINS = top_tiles top_acl top $(CI_UNIT_CHAINS) top_pool
CI_CHAINED = $(foreach chain,$(CI_CHAINS),$(call ci_chain,$(chain)))
CI_LONG = $(addprefix ci-chain-,top_tiles top_acl top unit_build) test-build_model test-build_lat \
	formal-gr_alloc.cover formal-gr_alloc.prove
CI_GOALS = $(CI_LONG) $(filter-out $(CI_LONG),$(addprefix ci-chain-,$(CI_CHAINS))) elab \
	$(filter-out $(CI_LONG) $(CI_CHAINED),$(addprefix test-,$(ALL_TESTS)) $(FORMAL_STEPS)) lint
CI_NAMES = lint elab $(ALL_TESTS) $(FORMAL_STEPS) $(MUTANT_STEPS) coverage

ci:
	@mkdir -p $(RESULTS)
	@rm -f $(RESULTS)/*.status $(RESULTS)/*.time
	@echo "ci: $(words $(CI_NAMES)) steps, $(CI_JOBS) jobs, $(VERILATOR_SLOTS) Verilator builds at a time ($(CI_CORES) cores, $(CI_MEM_GB) GB available)"
	@$(MAKE) --no-print-directory $(TABLES)/done $(TILE_TABLES)/done > /dev/null
	@start=$$(date +%s); VERILATOR_PRUNE=1 $(MAKE) --no-print-directory -k -j$(CI_JOBS) TOP_JOBS=$(CI_TOP_JOBS) \
	  $(CI_GOALS) || true; $(MAKE) --no-print-directory ci-coverage || true; \
	  echo "ci: all steps ended after $$(( $$(date +%s) - start )) s, $$(du -sh $(BUILD) | cut -f 1) in $(BUILD)"
	@python3 dv/summary.py --title ci --times $(RESULTS) dv/known_failures.txt $(CI_NAMES)

# One chain of make ci
ci-chain-%:
	+@$(MAKE) --no-print-directory -k $(call ci_chain,$*)

# Verilator -Wall and slang on each shipped build
LINT_COMMANDS = \
	echo "lint: verilator route build" && \
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(ROUTE_F) --top-module gr_fib -GACL_EN=0 && \
	echo "lint: slang route build" && \
	slang -q -f $(ROUTE_F) --top gr_fib -G ACL_EN=0 && \
	echo "lint: slang formal parameter set" && \
	slang -q -DGR_FORMAL_CFG -f $(ROUTE_F) --top gr_fib && \
	echo "lint: verilator route-ACL build" && \
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(ACL_F) --top-module gr_fib -GACL_EN=1 && \
	echo "lint: slang route-ACL build" && \
	slang -q -f $(ACL_F) --top gr_fib -G ACL_EN=1 && \
	echo "lint: slang formal parameter set of the route-ACL build" && \
	slang -q -DGR_FORMAL_CFG -f $(ACL_F) --top gr_fib -G ACL_EN=1

lint:
	$(call run_step,lint,$(LINT_COMMANDS))

# Latches, loops, undriven and multiply driven nets
elab:
	$(call run_step,elab,mkdir -p $(BUILD)/elab && \
	  echo "elab: route build" && \
	  TMPDIR=/tmp yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys > /dev/null && \
	  grep -E "Found and reported 0 problems" $(BUILD)/elab/yosys.log && \
	  echo "elab: route-ACL build" && \
	  TMPDIR=/tmp yosys -q -l $(BUILD)/elab/yosys_acl.log -s syn/elab_acl.ys > /dev/null && \
	  grep -E "Found and reported 0 problems" $(BUILD)/elab/yosys_acl.log)

# Unit and top-level tests
# Each test leaves its log and its exit status in $(RESULTS). A test listed in
# dv/known_failures.txt is reported but does not fail the run. A test that
# runs longer than TEST_TIMEOUT seconds is stopped and fails.
# The limit is set for make ci on two cores, where a unit test's time
# includes its wait for a Verilator build slot while the top-level
# testbenches compile, and a long coverage run shares its core with the
# mutant builds. Every testbench also stops on its own cycle watchdog.
TEST_TIMEOUT ?= 7200

test:
	@mkdir -p $(RESULTS)
	@rm -f $(foreach name,$(ALL_TESTS),$(RESULTS)/$(name).status)
	@$(MAKE) --no-print-directory -k $(addprefix test-,$(ALL_TESTS)) || true
	@python3 dv/summary.py $(RESULTS) dv/known_failures.txt $(ALL_TESTS)

define run_test
	@mkdir -p $(RESULTS) $(BUILD)/$(2)
	@echo "test $(1): started"
	@start=$$(date +%s); set -o pipefail; \
	  ( timeout -k 30 $(TEST_TIMEOUT) bash -c '$(subst ','\'',$(3))' ) > $(RESULTS)/$(1).log 2>&1; \
	  echo $$? > $(RESULTS)/$(1).status; $(call clock_step,$(RESULTS)/$(1))
	@echo "test $(1): $$(grep -E '^[0-9]+ passed, [0-9]+ failed' $(RESULTS)/$(1).log | tail -n 1), exit $$(cat $(RESULTS)/$(1).status), $(call wall_time,$(1)) s"
endef

test-cmd:
	$(call run_test,cmd,cmd,$(MAKE) -C dv/unit/cmd test BUILD=$(abspath $(BUILD))/cmd)

test-nhop_upd:
	$(call run_test,nhop_upd,nhopupd,$(MAKE) -C dv/unit/nhop_upd test BUILD=$(abspath $(BUILD))/nhopupd)

# A mutant of one lookup unit runs only its own testbench (LOOKUP_TESTS)
test-lookup:
	$(call run_test,lookup,lookup,BUILD_DIR=$(abspath $(BUILD))/lookup dv/unit/lookup/run.sh $(LOOKUP_TESTS))

test-walk:
	$(call run_test,walk,walk,BUILD_DIR=$(abspath $(BUILD))/walk JOBS=$(JOBS) dv/unit/walk/run.sh)

test-alloc:
	$(call run_test,alloc,alloc,$(VERILATOR) --binary --timing --assert -Wall --x-assign unique --x-initial unique -j $(JOBS) --Mdir $(BUILD)/alloc/obj --top-module gr_alloc_tb -f dv/unit/alloc/gr_alloc_tb.f -o gr_alloc_tb && $(BUILD)/alloc/obj/gr_alloc_tb +verilator+rand+reset+2 +verilator+error+limit+1000000)

test-cnt:
	$(call run_test,cnt,cnt,$(VERILATOR) --binary --timing --assert -Wall --x-assign unique --x-initial unique -j $(JOBS) --Mdir $(BUILD)/cnt/obj --top-module gr_cnt_tb -f dv/unit/cnt/gr_cnt_tb.f -o gr_cnt_tb && $(BUILD)/cnt/obj/gr_cnt_tb +verilator+rand+reset+2)

# ERR_COUNT near its limit, placed in the count register by the testbench
test-csr:
	$(call run_test,csr,csr,$(VERILATOR) --binary --timing --assert -Wall --x-assign unique --x-initial unique -j $(JOBS) --Mdir $(BUILD)/csr/obj --top-module gr_csr_tb -f dv/unit/csr/gr_csr_tb.f -o gr_csr_tb && $(BUILD)/csr/obj/gr_csr_tb +verilator+rand+reset+2)

# The rule engine's generated C++ is large, so its smoke test builds with light optimization
test-aclupd_smoke:
	$(call run_test,aclupd_smoke,aclupd_smoke,$(VERILATOR) --binary --timing --assert -Wall --x-assign unique --x-initial unique -j $(JOBS) -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" --Mdir $(BUILD)/aclupd_smoke/obj --top-module gr_aclupd_smoke_tb -f dv/unit/aclupd_smoke/gr_aclupd_smoke_tb.f -o gr_aclupd_smoke_tb && $(BUILD)/aclupd_smoke/obj/gr_aclupd_smoke_tb +verilator+rand+reset+2)

test-aclupd:
	$(call run_test,aclupd,h_aclupd_tb,$(MAKE) -C dv/unit/aclupd test BUILD=$(abspath $(BUILD))/h_aclupd_tb)

# The rule engine at bucket latencies of 1 and 5, around the shipped 2
test-aclupd_lat1 test-aclupd_lat5: test-aclupd_lat%:
	$(call run_test,aclupd_lat$*,h_aclupd_lat$*_tb,$(MAKE) -C dv/unit/aclupd test ACL_LAT=$* BUILD=$(abspath $(BUILD))/h_aclupd_lat$*_tb)

# The classifier's generated C++ is large, so its slow code builds without optimization
# Keep OPT_SLOW different from OPT_FAST. With equal levels the two precompiled
# headers share one ccache entry, and a mutant then misses on every object.
test-acl:
	$(call run_test,acl,acl,$(VERILATOR) --binary --timing --assert -Wall --x-assign unique --x-initial unique -j $(JOBS) --timescale 1ns/1ps -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0" -Idv/unit/acl --Mdir $(BUILD)/acl/obj --top-module gr_acl_tb -f dv/unit/acl/gr_acl_tb.f -o gr_acl_tb && $(BUILD)/acl/obj/gr_acl_tb +verilator+rand+reset+2)

# Build the rebuilder testbench into folder $(1) with defines $(2), then run it
# Eager inlining of its tasks makes the model 129 MB of C++. Without it
# (-fno-inline-funcs-eager) the model is 75 MB and compiles in about two
# thirds of the CPU time.
rebuilder_test = $(VERILATOR) --binary --timing --assert -Wall --x-assign unique --x-initial unique \
	-fno-inline-funcs-eager -j $(JOBS) $(2) --Mdir $(BUILD)/build/$(1) --top-module tb_build -Idv/unit/build \
	-f dv/unit/build/tb_build.f -o tb_build && $(BUILD)/build/$(1)/tb_build +verilator+rand+reset+2

test-build:
	$(call run_test,build,build,$(call rebuilder_test,obj))

# The rebuilder with unequal RAM latencies per level and pool
test-build_lat:
	$(call run_test,build_lat,build,$(call rebuilder_test,obj_lat,-DGR_TB_LAT))

# Top-level testbench with every bound checker and cover point
# The testbench build does not stop on warnings: the backdoor narrows the
# image words on purpose, and the RTL is linted on its own by make lint.
# It is built with line and user coverage, so that each test run also gives
# the coverage data of make coverage and no test runs twice. Coverage adds
# counters and cover properties only. The assertions, checkers and the exit
# status of every run are those of a build without it.
TOP_DIR := $(BUILD)/top
ACL_CHECKERS := $(wildcard dv/chk/gr_acl*.sv dv/chk/gr_cnt*.sv)
ROUTE_CHECKERS := $(filter-out $(ACL_CHECKERS),$(wildcard dv/chk/*.sv))
ACL_COVERS := $(wildcard dv/cover/gr_acl*.sv dv/cover/gr_cnt*.sv)
ROUTE_COVERS := $(filter-out $(ACL_COVERS),$(wildcard dv/cover/*.sv))
TOP_TB := $(TOP_DIR)/obj/Vgr_fib_tb
TOP_SOURCES := -f $(ROUTE_F) dv/tb/gr_fib_tb_pkg.sv dv/tb/gr_fib_model_pkg.sv \
	dv/tb/gr_fib_tb_if.sv dv/tb/gr_fib_bfm_pkg.sv dv/tb/gr_backdoor.sv $(ROUTE_CHECKERS) \
	formal/gr_lookup_sva.sv formal/gr_epoch_sva.sv formal/gr_alloc_sva.sv dv/tb/gr_fib_tb.sv
COVERAGE_FLAGS := --coverage-line --coverage-user dv/cover/coverage.vlt

# C++ files of each top-level testbench build
# The model code is compiled in TOP_GROUPS files rather than one per generated
# file, because every file loads the precompiled header of about 190 MB
# first. Grouped in 8 files, the route, route-ACL, small-pool and tile-model
# builds took 356, 675, 241 and 710 CPU seconds, against 421, 794, about 317
# and 980 one file at a time. Nothing reuses their objects, so the compiler
# cache gains nothing from smaller files here.
TOP_GROUPS ?= 8

# Compile jobs of the route and route-ACL testbench builds
# Each heads one of the two longest chains of make ci, which gives them
# CI_TOP_JOBS each so that they finish ahead of the shorter builds.
TOP_JOBS ?= $(JOBS)
TABLES := $(TOP_DIR)/tables
RUN_TOP = $(TOP_TB) +verilator+rand+reset+2

# Run a test with its own coverage data file
# A passing run ends through $finish (+finish) to write the file. A failing
# run exits without it, so an old file is removed first.
cover_run = mkdir -p $(dir $(2)) && rm -f $(2) && $(1) +finish +verilator+coverage+file+$(2)

# Rebuild a testbench whenever a source it may read has changed
TB_DEPENDS := $(wildcard rtl/*.f rtl/*/*.sv rtl/*.vlt dv/tb/*.sv dv/tests/*.svh dv/chk/*.sv \
	dv/cover/*.sv dv/cover/*.vlt formal/*_sva.sv)
GEN_DEPENDS := $(wildcard dv/gen/*.py)

# Date each testbench binary at the start of its build, so that a source
# edited while the build runs makes the next make build it again.
# Every top-level build compiles its start-up code (OPT_SLOW) at -O0, because
# that code runs once per test and -O0 builds it faster.
$(TOP_TB): $(TB_DEPENDS)
	@mkdir -p $(TOP_DIR) $(RESULTS)
	@echo "top: building the testbench with coverage"
	@start=$$(date +%s); \
	  $(VERILATOR) --binary --timing --timescale 1ns/1ps --assert --x-assign unique --x-initial unique \
	  $(COVERAGE_FLAGS) -j $(TOP_JOBS) --output-groups $(TOP_GROUPS) -MAKEFLAGS "OPT_SLOW=-O0" -Wno-fatal \
	  rtl/lint.vlt +incdir+dv/tests --top-module gr_fib_tb --Mdir $(TOP_DIR)/obj $(TOP_SOURCES) $(ROUTE_COVERS) > $(TOP_DIR)/build.log 2>&1 || \
	  { tail -n 40 $(TOP_DIR)/build.log; exit 1; }; \
	  $(call clock_step,$(RESULTS)/build-top); touch -d @$$start $(TOP_TB); \
	  echo "top: testbench built in $$(( $$(date +%s) - start )) s"

$(TABLES)/done: $(GEN_DEPENDS)
	@mkdir -p $(TABLES)
	python3 dv/gen/table.py --seed tb_medium --size medium --out $(TABLES)/medium.routes
	python3 dv/gen/encode.py --routes $(TABLES)/medium.routes --image $(TABLES)/medium.image --data-seed tb_medium
	python3 dv/gen/table.py --seed tb_small --size small --out $(TABLES)/small.routes
	python3 dv/gen/churn.py --routes $(TABLES)/small.routes --seed tb_churn --count 500 --out $(TABLES)/small_churn.cmds
	@touch $@

test-top_%: $(TOP_TB) $(TABLES)/done
	$(call run_test,top_$*,top,$(call cover_run,$(RUN_TOP),$(TOP_DIR)/cov/top_$*.dat) $(TOP_ARGS_$*))

TOP_ARGS_registers := +test=registers +seed=1
TOP_ARGS_smoke := +test=smoke +seed=1
TOP_ARGS_lookup := +test=lookup +seed=1 +routes=$(TABLES)/medium.routes +image=$(TABLES)/medium.image +groups=$(TABLES)/medium.groups
TOP_ARGS_route := +test=route +seed=1
TOP_ARGS_errors := +test=errors +seed=1
TOP_ARGS_ecmp := +test=ecmp +seed=1
TOP_ARGS_barrier := +test=barrier +seed=1
TOP_ARGS_reset := +test=reset +seed=1
TOP_ARGS_random1 := +test=random +seed=1
TOP_ARGS_random2 := +test=random +seed=2
TOP_ARGS_random3 := +test=random +seed=3
TOP_ARGS_fill := +test=fill +seed=1
TOP_ARGS_fanout := +test=fanout +seed=1
TOP_ARGS_dense := +test=dense +seed=1
TOP_ARGS_blocks_v4 := +test=blocks_v4 +seed=1 +run_blocks=2
TOP_ARGS_blocks_v6 := +test=blocks_v6 +seed=1 +run_blocks=2
TOP_ARGS_blocks_cover := +test=blocks_cover +seed=1 +run_blocks=2
TOP_ARGS_ecmp_race := +test=ecmp_race +seed=1
TOP_ARGS_hash_change := +test=hash_change +seed=1
TOP_ARGS_ipv4_upper := +test=ipv4_upper +seed=1
TOP_ARGS_ready_valid := +test=ready_valid +seed=1
TOP_ARGS_init_time := +test=init_time +seed=1
TOP_ARGS_unsupported := +test=unsupported +seed=1
TOP_ARGS_field_limits := +test=field_limits +seed=1
TOP_ARGS_reset_values := +test=reset_values +seed=1
TOP_ARGS_held_beats := +test=held_beats +seed=1
TOP_ARGS_group_limits := +test=group_limits +seed=1
TOP_ARGS_reset_command := +test=reset_command +seed=1
TOP_ARGS_churn_worst := +test=churn_worst +seed=1 +table=$(TABLES)/small.routes +churn_file=$(TABLES)/small_churn.cmds
$(foreach name,$(COVER_TOP_TESTS),$(eval TOP_ARGS_$(name) := +test=$(name) +seed=1))

# Route-ACL top-level tests and their summary
acl_top:
	@rm -f $(foreach name,$(ACL_TOP_ALL),$(RESULTS)/$(name).status)
	@$(MAKE) --no-print-directory -k $(addprefix test-,$(ACL_TOP_ALL)) || true
	@python3 dv/summary.py $(RESULTS) dv/known_failures.txt $(ACL_TOP_ALL)

# Measured targets: keys at two per clock while the churn runs
PERF_TESTS := perf perf_acl perf_loaded

perf:
	@rm -f $(foreach name,$(PERF_TESTS),$(RESULTS)/$(name).status)
	@$(MAKE) --no-print-directory -k $(addprefix test-,$(PERF_TESTS)) || true
	@python3 dv/summary.py $(RESULTS) dv/known_failures.txt $(PERF_TESTS)

test-perf: $(TOP_TB) $(TABLES)/done
	$(call run_test,perf,top,$(call cover_run,$(RUN_TOP),$(TOP_DIR)/cov/perf.dat) +test=perf +seed=1 +table=$(TABLES)/small.routes +churn_file=$(TABLES)/small_churn.cmds)

# Command time on the generated full-size table, the one make encoding reports
LOADED := $(TOP_DIR)/loaded
LOADED_SEED ?= full_table_a
LOADED_CHURN ?= 2000

$(LOADED)/done: $(GEN_DEPENDS)
	@mkdir -p $(LOADED)
	python3 dv/gen/table.py --seed $(LOADED_SEED) --out $(LOADED)/table.routes
	python3 dv/gen/encode.py --routes $(LOADED)/table.routes --image $(LOADED)/table.image \
	  --alloc $(LOADED)/table.alloc --data-seed loaded_table_a
	python3 dv/gen/churn.py --routes $(LOADED)/table.routes --seed loaded_churn_a \
	  --count $(LOADED_CHURN) --out $(LOADED)/churn.cmds
	@touch $@

test-perf_loaded: TEST_TIMEOUT := 10800
test-perf_loaded: $(TOP_TB) $(LOADED)/done
	$(call run_test,perf_loaded,top,/usr/bin/time -v $(RUN_TOP) +test=perf_loaded +seed=1 \
	  +routes=$(LOADED)/table.routes +image=$(LOADED)/table.image +groups=$(LOADED)/table.groups \
	  +alloc=$(LOADED)/table.alloc +churn_file=$(LOADED)/churn.cmds)

perf_loaded:
	@rm -f $(RESULTS)/perf_loaded.status
	@$(MAKE) --no-print-directory -k test-perf_loaded || true
	@python3 dv/summary.py $(RESULTS) dv/known_failures.txt perf_loaded

# Top-level testbench of the route-ACL build, from the same sources
ACL_F := rtl/gr_fib_acl.f
ACL_TOP_DIR := $(BUILD)/top_acl
ACL_TOP_TB := $(ACL_TOP_DIR)/obj/Vgr_fib_tb
ACL_TOP_SOURCES := $(patsubst $(ROUTE_F),$(ACL_F),$(TOP_SOURCES)) $(ACL_CHECKERS)
RUN_ACL_TOP = $(ACL_TOP_TB) +verilator+rand+reset+2

# The classifier and the rule engine give single model functions of up to
# 10 MB of C++, so the model compiles its rarely run code without
# optimization. Its evaluation code keeps -O1,
# under which its tests run about ten times faster than without. Like the
# route testbench it is built with coverage, and with the cover points of
# both builds.
$(ACL_TOP_TB): $(TB_DEPENDS)
	@mkdir -p $(ACL_TOP_DIR) $(RESULTS)
	@echo "top: building the route-ACL testbench with coverage"
	@start=$$(date +%s); \
	  VERILATOR_OPT_FAST=-O1 $(VERILATOR) --binary --timing --timescale 1ns/1ps --assert \
	  --x-assign unique --x-initial unique $(COVERAGE_FLAGS) -j $(TOP_JOBS) --output-groups $(TOP_GROUPS) \
	  -MAKEFLAGS "OPT_SLOW=-O0" -Wno-fatal -DGR_TB_ACL rtl/lint.vlt +incdir+dv/tests \
	  --top-module gr_fib_tb --Mdir $(ACL_TOP_DIR)/obj $(ACL_TOP_SOURCES) $(ROUTE_COVERS) $(ACL_COVERS) \
	  > $(ACL_TOP_DIR)/build.log 2>&1 || { tail -n 40 $(ACL_TOP_DIR)/build.log; exit 1; }; \
	  $(call clock_step,$(RESULTS)/build-top_acl); touch -d @$$start $(ACL_TOP_TB); \
	  echo "top: route-ACL testbench built in $$(( $$(date +%s) - start )) s"

test-top_acl_%: $(ACL_TOP_TB) $(TABLES)/done
	$(call run_test,top_acl_$*,top_acl,$(call cover_run,$(RUN_ACL_TOP),$(ACL_TOP_DIR)/cov/top_acl_$*.dat) $(ACL_TOP_ARGS_$*))

ACL_TOP_ARGS_smoke := $(TOP_ARGS_smoke)
ACL_TOP_ARGS_lookup := $(TOP_ARGS_lookup)
ACL_TOP_ARGS_random1 := $(TOP_ARGS_random1)
ACL_TOP_ARGS_reset := $(TOP_ARGS_reset)
ACL_TOP_ARGS_registers := +test=acl_registers +seed=1
ACL_TOP_ARGS_actions := +test=acl_actions +seed=1
ACL_TOP_ARGS_priority := +test=acl_priority +seed=1
ACL_TOP_ARGS_ranges := +test=acl_ranges +seed=1
ACL_TOP_ARGS_tuple := +test=acl_tuple +seed=1
ACL_TOP_ARGS_stash := +test=acl_stash +seed=1
ACL_TOP_ARGS_commit := +test=acl_commit +seed=1
ACL_TOP_ARGS_discard := +test=acl_discard +seed=1
ACL_TOP_ARGS_generation := +test=acl_generation +seed=1
ACL_TOP_ARGS_stage := +test=acl_stage +seed=1
ACL_TOP_ARGS_counters := +test=acl_counters +seed=1
ACL_TOP_ARGS_reset_traffic := +test=acl_reset +seed=1
ACL_TOP_ARGS_fill := +test=acl_fill +seed=1
ACL_TOP_ARGS_edges := +test=acl_edges +seed=1
ACL_TOP_ARGS_exact := +test=acl_exact +seed=1
ACL_TOP_ARGS_counter_ids := +test=acl_counter_ids +seed=1
ACL_TOP_ARGS_limits := +test=acl_limits +seed=1
ACL_TOP_ARGS_order := +test=acl_order +seed=1
ACL_TOP_ARGS_stash_race := +test=acl_stash_race +seed=1
ACL_TOP_ARGS_stash_moves := +test=acl_stash_moves +seed=1
ACL_TOP_ARGS_commit_race := +test=acl_commit_race +seed=1

test-perf_acl: $(ACL_TOP_TB) $(TABLES)/done
	$(call run_test,perf_acl,top_acl,$(call cover_run,$(RUN_ACL_TOP),$(ACL_TOP_DIR)/cov/perf_acl.dat) +test=perf_acl +seed=1 +table=$(TABLES)/small.routes +churn_file=$(TABLES)/small_churn.cmds)

# Rules at 90% of every tuple table, outside CI
acl_load: TEST_TIMEOUT := 14400
acl_load: $(ACL_TOP_TB)
	@mkdir -p $(ACL_TOP_DIR)/load
	python3 dv/gen/acl_rules.py --seed acl_load --out $(ACL_TOP_DIR)/load/rules.txt
	$(call run_test,acl_load,top_acl,$(RUN_ACL_TOP) +test=acl_load +seed=1 +rules=$(ACL_TOP_DIR)/load/rules.txt)

# Top-level testbench with pools small enough to fill
# It is built with line coverage too, because only these tests reach the
# allocator's pool-full and limbo paths.
POOL_TOP_DIR := $(BUILD)/top_pool
POOL_TOP_TB := $(POOL_TOP_DIR)/obj/Vgr_fib_tb

$(POOL_TOP_TB): $(TB_DEPENDS)
	@mkdir -p $(POOL_TOP_DIR) $(RESULTS)
	@echo "top: building the small-pool testbench with coverage"
	@start=$$(date +%s); \
	  $(VERILATOR) --binary --timing --timescale 1ns/1ps --assert --x-assign unique --x-initial unique \
	  $(COVERAGE_FLAGS) -j $(TOP_JOBS) --output-groups $(TOP_GROUPS) -MAKEFLAGS "OPT_SLOW=-O0" -Wno-fatal -DGR_SMALL_POOLS rtl/lint.vlt +incdir+dv/tests \
	  --top-module gr_fib_tb --Mdir $(POOL_TOP_DIR)/obj $(TOP_SOURCES) > $(POOL_TOP_DIR)/build.log 2>&1 || \
	  { tail -n 40 $(POOL_TOP_DIR)/build.log; exit 1; }; \
	  $(call clock_step,$(RESULTS)/build-top_pool); touch -d @$$start $(POOL_TOP_TB)

test-top_pool_%: $(POOL_TOP_TB)
	$(call run_test,top_pool_$*,top_pool,$(call cover_run,$(POOL_TOP_TB) +verilator+rand+reset+2,$(POOL_TOP_DIR)/cov/top_pool_$*.dat) +test=pool_$* +seed=1)

# Route-ACL testbench on the tile models
# The RAM wrappers map to the tile models of dv/unit/ram and the pools take
# the GR_TREE_POOLS depths, so the root, level-1 node, level-2 run, next-hop,
# ECMP bucket and ACL bucket tables are trees of tile groups. The backdoor
# cannot reach the tiles, so every test here loads its tables by command.
# Each run checks one fixed latency per lane and family of at most 88 cycles.
TILE_TOP_DIR := $(BUILD)/top_tiles
TILE_TOP_TB := $(TILE_TOP_DIR)/obj/Vgr_fib_tb
TILE_MODELS := dv/unit/ram/fakeregfile_128x64.sv dv/unit/ram/fakeram7_2048x39.sv

# One tile group per cluster
# Every tree of several groups then has several clusters: the lane copies of
# the root, the level-1 nodes, the level-2 runs, the next hops, the ECMP
# buckets and the ACL buckets, the level-1 node control copy and the level-1
# node free list. The lane reads come as one copy per cluster and keep their
# latencies. The register inside the level-1 node read tree lengthens that
# stage by one cycle, so this build has a fixed latency of 87 cycles.
TILE_TREE_DEFINES := -DGR_RAM_CLUSTER_GROUPS=1 -DGR_TB_LATENCY=87
RUN_TILE_TOP = $(TILE_TOP_TB) +verilator+rand+reset+2

# Build the model code at -Og
# The tile trees give about 375 MB of C++. At -Og in 8 files the build took
# 710 CPU seconds and tiles_lookup 175, against 1,188 and 166 at -O1 one file
# at a time, for the same results and coverage.
$(TILE_TOP_TB): $(TB_DEPENDS) $(TILE_MODELS)
	@mkdir -p $(TILE_TOP_DIR) $(RESULTS)
	@echo "top: building the route-ACL testbench on the tile models with coverage"
	@start=$$(date +%s); \
	  VERILATOR_OPT_FAST=-Og $(VERILATOR) --binary --timing --timescale 1ns/1ps --assert \
	  --x-assign unique --x-initial unique $(COVERAGE_FLAGS) -j $(TOP_JOBS) --output-groups $(TOP_GROUPS) \
	  -MAKEFLAGS "OPT_SLOW=-O0" -Wno-fatal -DGR_TB_ACL -DGR_ASAP7_MACROS -DGR_TREE_POOLS $(TILE_TREE_DEFINES) \
	  rtl/lint.vlt +incdir+dv/tests --top-module gr_fib_tb --Mdir $(TILE_TOP_DIR)/obj \
	  $(TILE_MODELS) $(ACL_TOP_SOURCES) $(ROUTE_COVERS) $(ACL_COVERS) \
	  > $(TILE_TOP_DIR)/build.log 2>&1 || { tail -n 40 $(TILE_TOP_DIR)/build.log; exit 1; }; \
	  $(call clock_step,$(RESULTS)/build-top_tiles); touch -d @$$start $(TILE_TOP_TB); \
	  echo "top: tile-model testbench built in $$(( $$(date +%s) - start )) s"

test-tiles_%: $(TILE_TOP_TB) $(TABLES)/done
	$(call run_test,tiles_$*,top_tiles,$(call cover_run,$(RUN_TILE_TOP),$(TILE_TOP_DIR)/cov/tiles_$*.dat) $(TILE_ARGS_$*) +max_latency=88)

TILE_ARGS_lookup := +test=lookup +seed=1 +both_families
TILE_ARGS_random := +test=random +seed=1 +commands=150
TILE_ARGS_acl_commit := +test=acl_commit +seed=1

TILE_ARGS_ecmp_race := +test=ecmp_race +seed=1

# Route churn under level-1 nodes of the second control copy group
# The backdoor moves only the allocator's level-1 node mark, a register, so
# the table is still loaded by command.
TILE_ARGS_node_group := +test=node_group +seed=1 +commands=120 +both_families

# Route churn and rule commands at two keys per clock, as in perf_acl
# This build simulates about 150 cycles a second, and 320 routes take about
# 36,000 cycles to load by command. The small table of perf_acl would need
# about half an hour, so the churn runs on a table of 320 routes in 16 VRFs.
TILE_TABLES := $(TILE_TOP_DIR)/tables
TILE_ARGS_churn := +test=perf_acl +seed=1 +keys=30000 +table=$(TILE_TABLES)/churn.routes \
	+churn_file=$(TILE_TABLES)/churn.cmds +route_time

test-tiles_churn: $(TILE_TABLES)/done

$(TILE_TABLES)/done: $(GEN_DEPENDS)
	@mkdir -p $(TILE_TABLES)
	python3 dv/gen/table.py --seed tiles_churn --ipv4 256 --ipv6 64 --vrfs 16 --out $(TILE_TABLES)/churn.routes
	python3 dv/gen/churn.py --routes $(TILE_TABLES)/churn.routes --seed tiles_churn --count 200 \
	  --out $(TILE_TABLES)/churn.cmds
	@touch $@

# Pool exhaustion and the limbo retry need pools small enough to fill
test-build_model:
	$(call run_test,build_model,build,$(call rebuilder_test,obj_model,-DGR_TB_ALLOC_MODEL))

# RAM wrappers in the macro mapping, with behavioural tile models, and as flops
RAM_SOURCES := rtl/lint.vlt rtl/pkg/gr_ram_pkg.sv rtl/prim/gr_ram_or_tree.sv rtl/prim/gr_ram_rf_group.sv \
	rtl/prim/gr_ram_sp_group.sv rtl/prim/gr_ram_1r1w.sv rtl/prim/gr_ram_sp.sv rtl/prim/gr_ram_1r1w_pack.sv \
	$(wildcard dv/chk/gr_ram_*_chk.sv) dv/unit/ram/*.sv
# Build both models without C++ optimization and in 8 files. Each run takes
# about two seconds, so the compile time is nearly all of the test, and most
# of it went into loading the precompiled header once per generated file.
RAM_BUILD = $(VERILATOR) --binary --timing --assert -Wall --x-assign unique --x-initial unique -j $(JOBS) -fno-inline \
	--output-groups 8 -MAKEFLAGS "OPT_FAST=-O0 OPT_GLOBAL=-O0" --top-module tb_gr_ram $(RAM_SOURCES) -o tb_gr_ram

# Both runs count lines, because only this test reaches the input stages of
# the flop arrays and the reads that miss a single-port tile group. The two
# data files are merged into ram.dat for make coverage.
RAM_COV := $(BUILD)/ram/cov

test-ram:
	$(call run_test,ram,ram,mkdir -p $(RAM_COV) && rm -f $(RAM_COV)/*.dat && \
	  echo "test-ram: tile models" && \
	  $(RAM_BUILD) --coverage-line -DGR_ASAP7_MACROS --Mdir $(BUILD)/ram/obj_macro && \
	  $(BUILD)/ram/obj_macro/tb_gr_ram +verilator+rand+reset+2 +verilator+coverage+file+$(RAM_COV)/ram_macro.dat && \
	  echo "test-ram: flop arrays" && \
	  $(RAM_BUILD) --coverage-line --Mdir $(BUILD)/ram/obj_flop && \
	  $(BUILD)/ram/obj_flop/tb_gr_ram +verilator+rand+reset+2 +verilator+coverage+file+$(RAM_COV)/ram_flop.dat && \
	  echo "test-ram: merging the coverage of both runs" && \
	  verilator_coverage --write $(RAM_COV)/ram.dat $(RAM_COV)/ram_macro.dat $(RAM_COV)/ram_flop.dat)

# RAM wrapper trees against a flat array model at a shrunken tile geometry
# One tile a group and two groups a cluster give the small wrappers of the
# testbench two or three clusters. The same cases run on the tile models and
# as flop arrays, which must update and sample in the same cycles.
RAM_TREE_SOURCES := rtl/lint.vlt rtl/pkg/gr_ram_pkg.sv $(wildcard rtl/prim/gr_ram_*.sv) \
	$(wildcard dv/chk/gr_ram_*_chk.sv) dv/unit/ram/tree/tb_ram_tree_pkg.sv dv/unit/ram/tree/tb_ram_tree_case.sv \
	dv/unit/ram/tree/tb_gr_ram_tree.sv
RAM_TREE_BUILD = $(VERILATOR) --binary --timing --assert -Wall --x-assign unique --x-initial unique -j $(JOBS) \
	-MAKEFLAGS "OPT_FAST=-O0 OPT_GLOBAL=-O0" -DGR_RAM_GROUP_TILES=1 -DGR_RAM_CLUSTER_GROUPS=2 \
	--top-module tb_gr_ram_tree $(RAM_TREE_SOURCES) -o tb_gr_ram_tree

# Each run takes about a second. The cycle watchdog cannot see a loop that
# never advances time, so a run is also stopped after RAM_TREE_TIMEOUT
# seconds, and its output is line buffered so that the log of a stopped run
# still shows how far it came.
RAM_TREE_TIMEOUT ?= 300
RAM_TREE_RUN = timeout $(RAM_TREE_TIMEOUT) stdbuf -oL $(1)/tb_gr_ram_tree +verilator+rand+reset+2 +verilator+seed+1

test-ram_tree:
	$(call run_test,ram_tree,ram_tree,echo "test-ram_tree: tile models" && \
	  $(RAM_TREE_BUILD) -DGR_ASAP7_MACROS $(TILE_MODELS) --Mdir $(BUILD)/ram_tree/obj_macro && \
	  $(call RAM_TREE_RUN,$(BUILD)/ram_tree/obj_macro) && \
	  echo "test-ram_tree: flop arrays" && \
	  $(RAM_TREE_BUILD) --Mdir $(BUILD)/ram_tree/obj_flop && \
	  $(call RAM_TREE_RUN,$(BUILD)/ram_tree/obj_flop))

# FIFO and skid buffer at the depths and widths of their instances
# The testbench stops itself on a cycle watchdog.
PRIM_SOURCES := rtl/lint.vlt rtl/pkg/gr_ram_pkg.sv rtl/pkg/gr_pkg.sv rtl/prim/gr_fifo.sv rtl/prim/gr_skid.sv dv/unit/prim/*.sv

test-prim:
	$(call run_test,prim,prim,$(VERILATOR) --binary --timing --assert -Wall --x-assign unique --x-initial unique -j $(JOBS) \
	  --top-module tb_gr_prim --Mdir $(BUILD)/prim/obj $(PRIM_SOURCES) -o tb_gr_prim && \
	  $(BUILD)/prim/obj/tb_gr_prim +verilator+rand+reset+2)

# Deliberate one-line faults of the units whose own tests pass
# The mutants of each catching test form one step. The table's run column
# names the test that each mutant runs against, and the step starts after
# the steps of those tests and takes their results as its baselines. A step
# runs up to MUTANT_JOBS mutants at a time, one per core by default, with the
# jobs taken from the pool of the calling make when there is one.
MUTANT_JOBS ?= $(CI_JOBS)
MUTANT_TESTS := build cmd acl aclupd lookup walk alloc nhop_upd cnt ram prim
MUTANT_STEPS := $(addprefix mutants-,$(MUTANT_TESTS))
MUTANT_TABLE := dv/mutants/table.tsv

# Steps of the tests that the active rows of one catching test run against
mutant_baselines = $(addprefix test-,$(shell awk -F '\t' '!/^#/ && $$10 !~ /^gone/ \
	{ split($$8, test, "/"); split($$9, run, "/"); if (test[1] == "$(1)") print run[1] }' $(MUTANT_TABLE) | sort -u))

mutants:
	@mkdir -p $(RESULTS)
	@rm -f $(foreach name,$(MUTANT_STEPS),$(RESULTS)/$(name).status)
	@$(MAKE) --no-print-directory -k $(MUTANT_STEPS) || true
	@python3 dv/summary.py --title mutants $(RESULTS) /dev/null $(MUTANT_STEPS)

# A mutant's wall-clock limit covers its wait for a Verilator build slot, its
# build and its run. It is that of a test step, because on two cores a
# rebuilder mutant can wait for the top-level builds as long as a unit test
# does. A time-out is never a kill.
MUTANTS_TIMEOUT ?= $(TEST_TIMEOUT)
export MUTANTS_TIMEOUT

$(foreach test,$(MUTANT_TESTS),$(eval mutants-$(test): $(call mutant_baselines,$(test))))

$(MUTANT_STEPS): mutants-%:
	$(call run_step,mutants-$*,python3 dv/mutants/run.py --build $(BUILD)/mutants/$* --jobs $(MUTANT_JOBS) \
	  --results $(RESULTS) --test $* $(MUTANT_UNITS))


# SymbiYosys proofs at the small parameter set
FORMAL_JOBS := gr_order:lane0 gr_order:lane1 gr_order:cover gr_credit:lane0 \
	gr_credit:lane1 gr_credit:ready gr_epoch: gr_alloc:prove gr_alloc:cover \
	gr_alloc_node:prove gr_alloc_node:cover gr_overlap:prove gr_overlap:cover \
	gr_cuckoo:prove gr_cuckoo:moves gr_cuckoo:cover \
	gr_walk_addr:level0 gr_walk_addr:level1 gr_walk_addr:cover \
	gr_ram_tree:one_copy gr_ram_tree:per_cluster gr_ram_tree:one_copy_late \
	gr_ram_tree:per_cluster_late gr_ram_tree:cover gr_ram_tree:pack_one_copy \
	gr_ram_tree:pack_per_cluster gr_ram_tree:pack_one_copy_late gr_ram_tree:pack_per_cluster_late \
	gr_ram_tree:pack_cover gr_ram_tree:sp gr_ram_tree:sp_late gr_ram_tree:sp_cover

# Time limit of each proof
# The limit is set for make ci on two cores, where a proof can get as little
# as a third of a core while the testbenches compile. The allocator proof
# task used 319 CPU seconds in a shared eight-core CI run.
FORMAL_TIMEOUT ?= 3600
FORMAL_STEPS = $(foreach job,$(FORMAL_JOBS),formal-$(subst :,.,$(patsubst %:,%,$(job))))

formal:
	@mkdir -p $(RESULTS)
	@rm -f $(foreach name,$(FORMAL_STEPS),$(RESULTS)/$(name).status)
	@$(MAKE) --no-print-directory -k $(FORMAL_STEPS) || true
	@python3 dv/summary.py --title formal $(RESULTS) /dev/null $(FORMAL_STEPS)

# One proof or cover task, named formal-<file>.<task>
# A proof that ends undecided or runs out of time fails like a failed proof.
formal-%:
	$(call run_step,formal-$*,mkdir -p $(BUILD)/formal && TMPDIR=/tmp timeout -k 30 $(FORMAL_TIMEOUT) \
	  sby -f -d $(BUILD)/formal/$* formal/$(basename $*).sby $(patsubst .%,%,$(suffix $*)))

# ORFS synthesis and post-synthesis timing of one unit, outside CI
UNIT ?= gr_walk
SYN_MAKE = TMPDIR=/tmp $(MAKE) --no-print-directory -C $(FLOW_HOME) \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(BUILD)/syn \
	UNIT=$(UNIT) NUM_CORES=3

# The units that hold deep tables are synthesized around one netlist per
# tile-group shape (syn/block_synth.sh), because the front end would make a
# module of every one of their thousands of groups. The whole block is timed
# hierarchically: each distinct unit and each shape is synthesized in its own
# process and timed through its model. HIER=1 times the builds at the proof
# parameter set the same way, and FLAT=1 times the flat netlist of make gates
# with the same script, for a comparison.
BLOCK_UNITS := gr_nhop gr_levels gr_pool gr_acl gr_aclupd gr_alloc
HIER_UNITS := gr_fib gr_fib_acl $(if $(HIER),gr_fib_formal gr_fib_acl_formal)

# Synthesis jobs of a block run
# One job per 4 GB of available memory, at most half the cores, at least 1
ifeq ($(origin SYNTH_JOBS),undefined)
SYNTH_JOBS := $(call at_least_one,$(shell m=$$(( $(CI_MEM_GB) / 4 )); c=$$(( $(CI_CORES) / 2 )); echo $$(( m < c ? m : c ))))
endif

synth:
	@echo "synth: $(UNIT) on ASAP7 at 2.604 ns"
ifneq ($(FLAT),)
	FLOW_HOME=$(FLOW_HOME) BLOCK_FLAT=1 syn/block_synth.sh $(UNIT) $(CURDIR)/$(BUILD)/syn
else ifneq ($(filter $(UNIT),$(HIER_UNITS)),)
	FLOW_HOME=$(FLOW_HOME) BLOCK_HIER=1 SYNTH_JOBS=$(SYNTH_JOBS) syn/block_synth.sh $(UNIT) $(CURDIR)/$(BUILD)/syn
else ifneq ($(filter $(UNIT),$(BLOCK_UNITS)),)
	FLOW_HOME=$(FLOW_HOME) SYNTH_JOBS=$(SYNTH_JOBS) syn/block_synth.sh $(UNIT) $(CURDIR)/$(BUILD)/syn
else
	$(SYN_MAKE) synth
	$(SYN_MAKE) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=1_3_timing
	@grep -E "^(unit|cells|max|min|path|inst) " $(BUILD)/syn/reports/asap7/$(UNIT)/base/1_synth_timing.rpt
endif

# Placement and placed timing of one unit, outside CI
place-unit: synth
	$(SYN_MAKE) place
	$(SYN_MAKE) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=3_9_timing TIMING_STAGE=3_place
	@grep -E "^(unit|cells|max|min) " $(BUILD)/syn/reports/asap7/$(UNIT)/base/3_place_timing.rpt

# Routed layouts and their summary, outside CI
# UNIT=<run> on the command line lays out one run, else every run of
# PNR_RUNS in turn. A layout that stopped resumes from its last stage.
.PHONY: pnr gates
PNR_RUNS := gr_fib_formal gr_cmd_decode gr_nhop_lane gr_lkfe gr_acl_table gr_cmd
PNR_SELECTED = $(if $(filter command line,$(origin UNIT)),$(UNIT),$(PNR_RUNS))
PNR_CORES ?= 4
PNR_WORK ?= $(BUILD)/pnr
PNR_MAKE = TMPDIR=/tmp $(MAKE) --no-print-directory -C $(FLOW_HOME) \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(abspath $(PNR_WORK)) LAYOUT=1 \
	NUM_CORES=$(PNR_CORES)

pnr:
	@mkdir -p $(PNR_WORK)
	@status=0; \
	for run in $(PNR_SELECTED); do \
	  echo "pnr: $$run on ASAP7 at 2.604 ns, log in $(PNR_WORK)/$$run.log"; \
	  $(PNR_MAKE) UNIT=$$run finish >> $(PNR_WORK)/$$run.log 2>&1 || \
	    { echo "pnr: $$run stopped, see the log"; status=1; }; \
	done; \
	python3 syn/pnr_summary.py $(PNR_WORK) $(PNR_SELECTED) || status=1; \
	exit $$status

# Gate-level top test of the synthesized block at the proof parameter set, outside CI
# GATES_NETLIST=final simulates the routed netlist of make pnr instead.
GATES_RUNS := gr_fib_formal gr_fib_acl_formal
GATES_NETLIST ?= synth
GATES_CELLS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATES_FILE = $(if $(filter final,$(GATES_NETLIST)),6_final.v,1_2_yosys.v)
GATES_SELECTED = $(if $(filter command line,$(origin UNIT)),$(UNIT),$(GATES_RUNS))

gates:
	@mkdir -p $(BUILD)/gates
	@status=0; \
	for run in $(GATES_SELECTED); do \
	  netlist=$(PNR_WORK)/results/asap7/$$run/base/$(GATES_FILE); \
	  if [ "$(GATES_NETLIST)" = synth ]; then \
	    echo "gates: synthesizing $$run, log in $(BUILD)/gates/$$run.synth.log"; \
	    $(PNR_MAKE) UNIT=$$run synth > $(BUILD)/gates/$$run.synth.log 2>&1 || \
	      { echo "gates: $$run synthesis failed"; status=1; continue; }; \
	  fi; \
	  [ -f $$netlist ] || { echo "gates: $$run has no $$netlist"; status=1; continue; }; \
	  echo "gates: $$run, $$netlist"; \
	  iverilog -g2012 -I dv/gates -o $(BUILD)/gates/$$run.vvp -s gr_fib_gates_tb \
	    $(GATES_CELLS)/*RVT*.v $(GATES_CELLS)/empty.v dv/unit/ram/fakeregfile_128x64.sv \
	    dv/unit/ram/fakeram7_2048x39.sv $$netlist dv/gates/gr_fib_gates_tb.sv \
	    > $(BUILD)/gates/$$run.compile.log 2>&1 || \
	    { echo "gates: $$run does not compile, see $(BUILD)/gates/$$run.compile.log"; \
	      status=1; continue; }; \
	  build=; case $$run in *acl*) build=+acl;; esac; \
	  vvp -n $(BUILD)/gates/$$run.vvp $$build | tee $(BUILD)/gates/$$run.log; \
	  grep -q "^gates: PASS" $(BUILD)/gates/$$run.log || status=1; \
	done; \
	exit $$status

# Protocol models, outside CI
model:
	@mkdir -p $(BUILD)/model
	@set -e; \
	run() { \
	  name=$$1; src=$$2; expect=$$3; \
	  rumur $$src --output $(BUILD)/model/$$name.c >/dev/null; \
	  gcc $(RUMUR_CFLAGS) -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c -lpthread; \
	  if timeout 300 $(BUILD)/model/$$name > $(BUILD)/model/$$name.out 2>&1; then got=pass; else got=fail; fi; \
	  grep -q "No error found" $(BUILD)/model/$$name.out && found=none || found=error; \
	  echo "model $$name: $$(grep -E 'error\(s\) found|No error found' $(BUILD)/model/$$name.out | tr -d '\t'), expected $$expect"; \
	  if [ "$$expect" = none ] && [ "$$found" != none ]; then exit 1; fi; \
	  if [ "$$expect" = error ] && [ "$$found" != error ]; then exit 1; fi; \
	}; \
	run update_protocol model/update_protocol.m none; \
	sed -e 's/SPLIT_PUBLISH: false/SPLIT_PUBLISH: true/' model/update_protocol.m > $(BUILD)/model/split_publish.m; \
	run split_publish $(BUILD)/model/split_publish.m error; \
	sed -e 's/LIMBO_TAG_CHECK: true/LIMBO_TAG_CHECK: false/' model/update_protocol.m > $(BUILD)/model/no_limbo_tag.m; \
	run no_limbo_tag $(BUILD)/model/no_limbo_tag.m error; \
	run lookup_pipeline model/lookup_pipeline.m none; \
	sed -e 's/DEFAULT_HOLD: 6;/DEFAULT_HOLD: 0;/' model/lookup_pipeline.m > $(BUILD)/model/no_default_hold.m; \
	run no_default_hold $(BUILD)/model/no_default_hold.m error; \
	sed -e 's/DEFAULT_HOLD: 6;/DEFAULT_HOLD: 2;/' model/lookup_pipeline.m > $(BUILD)/model/short_default_hold.m; \
	run short_default_hold $(BUILD)/model/short_default_hold.m error

# Run-memory budget of the generated full-size table, outside CI
# The encoder exits with 2 on a MISS, which fails the target.
encoding:
	@mkdir -p $(BUILD)/gen
	python3 dv/gen/table.py --seed full_table_a --out $(BUILD)/gen/full_table_a.routes
	python3 dv/gen/encode.py --routes $(BUILD)/gen/full_table_a.routes

clean:
	rm -rf $(BUILD)

# Code coverage of the top-level builds and the RAM unit test
# The top-level tests and test-ram write the data files as they run, so
# that make coverage only merges them, and in make ci it waits for those test
# steps instead of running the tests again. The figures count every file
# under rtl/ after the exclusions of each build, merged per file over the
# route, route-ACL, small-pool and tile-model builds and the RAM unit test.
# Lines and branches must each reach COV_MIN percent over the RTL and in the
# shared folders rtl/pkg and rtl/prim, and every cover point must be hit.
# Each unit folder's figure is printed beside it, and another folder below
# COV_MIN is named but does not fail the target. A test that failed leaves no
# data file and fails the target.
COV_MIN ?= 90
COV_TESTS := $(addprefix top_,$(TOP_TESTS) $(COVER_TOP_TESTS)) perf
ACL_COV_TESTS := $(ACL_TOP_ALL)
COV_ROUTE = --build route $(TOP_DIR) dv/coverage_exclusions.txt "$(COV_TESTS)"
COV_ACL = --build acl $(ACL_TOP_DIR) dv/coverage_acl_exclusions.txt "$(ACL_COV_TESTS)"
POOL_COV_TESTS := $(addprefix top_pool_,$(POOL_TOP_TESTS))
COV_POOL = --build pool $(POOL_TOP_DIR) dv/coverage_exclusions.txt "$(POOL_COV_TESTS)"
TILE_COV_TESTS := $(addprefix tiles_,$(TILE_TOP_TESTS))
COV_TILES = --build tiles $(TILE_TOP_DIR) dv/coverage_acl_exclusions.txt "$(TILE_COV_TESTS)"
COV_RAM = --build ram $(BUILD)/ram dv/coverage_ram_exclusions.txt ram
COV_REPORT = python3 dv/coverage.py --results $(RESULTS) --out $(BUILD)/cov --min $(COV_MIN)

.PHONY: coverage coverage_acl ci-coverage

coverage:
	@mkdir -p $(RESULTS)
	@rm -f $(foreach name,$(COV_TESTS) $(ACL_COV_TESTS) $(POOL_COV_TESTS) $(TILE_COV_TESTS) ram,$(RESULTS)/$(name).status)
	@start=$$(date +%s); $(MAKE) --no-print-directory -k $(addprefix test-,$(TILE_COV_TESTS) $(ACL_COV_TESTS) $(COV_TESTS) $(POOL_COV_TESTS) ram) || true; \
	  echo "coverage: tests ended after $$(( $$(date +%s) - start )) s"
	$(COV_REPORT) $(COV_ROUTE) $(COV_ACL) $(COV_POOL) $(COV_TILES) $(COV_RAM)

# The route-ACL build on its own
coverage_acl:
	@mkdir -p $(RESULTS)
	@rm -f $(foreach name,$(ACL_COV_TESTS),$(RESULTS)/$(name).status)
	@$(MAKE) --no-print-directory -k $(addprefix test-,$(ACL_COV_TESTS)) || true
	$(COV_REPORT) $(COV_ACL)

# Coverage as one step of make ci, run once the test steps that give its data have ended
ci-coverage:
	$(call run_step,coverage,$(COV_REPORT) $(COV_ROUTE) $(COV_ACL) $(COV_POOL) $(COV_TILES) $(COV_RAM))
