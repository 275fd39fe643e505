include tools/tools.mk

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all

BUILD ?= build
JOBS ?= $(shell nproc)
# a case runs seed 1 in Verilator, whose runs feed coverage, and seed 2 in the team simulator;
# SEEDS runs the seeds it lists in every simulator
SEEDS ?=
VERILATOR_SEEDS = $(or $(SEEDS),1)
SIM_SEEDS = $(or $(SEEDS),2)
TEST_TIMEOUT ?= 1200
MAKEFLAGS += --jobs=$(JOBS) --output-sync=target --no-print-directory

# every job leaves its wall, user and system seconds in a .time file beside its log
TIMED = /usr/bin/time -q -f '%e %U %S' -o
time_taken = $$(awk '{ printf "%.0f s, %.0f s CPU", $$1, $$2 + $$3 }' $(1))

# slow-corner libraries, macros last
ASAP7_LIB := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SLOW_LIBS := $(addprefix $(ASAP7_LIB)/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  fakeram7_2048x39.lib fakeram7_256x256.lib fakeregfile_128x64.lib)
MACRO_MODELS := $(wildcard dv/models/*.sv)
CONSTRAINTS := syn/pnj.sdc

# file lists
list_files = $(foreach word,$(shell sed -e 's://.*::' -e 's/^[[:space:]]*-f[[:space:]]\{1,\}/@/' \
  -e '/^[[:space:]]*[+-]/d' -e '/^[[:space:]]*$$/d' $(1)),$(if $(filter @%,$(word)),$(call \
  list_files,$(patsubst @%,%,$(word))),$(word)))
list_modules = $(shell sed -n 's/^module \([A-Za-z0-9_]*\).*/\1/p' $(filter %.sv %.v,$(1)))
has_top = $(filter rtl/pnj_lpm.sv,$(call list_files,$(1)))
list_tops = $(if $(call has_top,$(1)),pnj_lpm,$(call list_modules,$(call list_files,$(1))))
macro_tops = $(if $(call has_top,rtl/lpm.f),pnj_lpm,pnj_ram_sp pnj_rf_1r1w)

.PHONY: all check-tools lint test test-long elab formal model queue-model alloc-model mutants figures figures-full host-fill \
  alloc-fill \
  coverage times synth-stage synth-units synth pnr gate equiv equiv-synth FORCE
all: lint test elab

check-tools:
	@for tool in verilator slang sby yosys yosys-smtbmc yosys-abc yices-smt2 bitwuzla $(TEAM_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "$$tool is not on this machine"; exit 1; }; \
	done

# lint
LINT_BUILDS := $(basename $(notdir $(wildcard rtl/*.f)))
LINT_RUNS := $(foreach build,$(LINT_BUILDS),$(foreach top,$(call list_tops,rtl/$(build).f),$(build)/$(top))) \
  $(foreach top,$(call macro_tops),macros/$(top))
LINT_VERILATOR := verilator --lint-only -Wall rtl/lint/verilator.vlt
LINT_SLANG := slang -Wextra -Werror --error-limit 0 -f rtl/lint/slang.f
lint_lists = $(if $(filter macros/%,$(1)),rtl/lpm.f syn/macros.f,rtl/$(patsubst %/,%,$(dir $(1))).f)
build_models = $(if $(filter macros/%,$(1)),$(MACRO_MODELS))

lint: $(addprefix $(BUILD)/lint/,$(addsuffix .log,$(LINT_RUNS)))
	@echo "lint: $(words $^) tops clean"

$(BUILD)/lint/%.log: FORCE
	@mkdir -p $(@D)
	@if $(TIMED) $(BUILD)/lint/$*.time $(SHELL) -c '$(LINT_VERILATOR) $(addprefix -f ,$(call lint_lists,$*)) \
	    $(addprefix -v ,$(call build_models,$*)) --top-module $(notdir $*) > $@ 2>&1 && \
	  $(LINT_SLANG) $(addprefix -f ,$(call lint_lists,$*)) $(addprefix -v ,$(call build_models,$*)) \
	    --top $(notdir $*) >> $@ 2>&1'; then \
	  echo "lint $*: clean in $(call time_taken,$(BUILD)/lint/$*.time)"; \
	else \
	  cat $@; echo "lint $*: FAILED"; exit 1; \
	fi


# unit and top-level tests: a folder with tb.f is one test, or one per line of its tests.txt
# (the case name, then plusargs), run with +test=NAME
TB_FOLDERS := $(patsubst dv/%/tb.f,%,$(sort $(wildcard dv/unit/*/tb.f dv/tb/tb.f dv/tb/*/tb.f)))
folder_tests = $(if $(wildcard dv/$(1)/$(or $(2),tests.txt)),$(addprefix $(1)/,$(shell sed -e 's/\#.*//' \
  -e '/^[[:space:]]*$$/d' -e 's/^[[:space:]]*\([^[:space:]]*\).*/\1/' dv/$(1)/$(or $(2),tests.txt))),$(1))
TESTS ?= $(foreach folder,$(TB_FOLDERS),$(call folder_tests,$(folder)))
SIMULATORS ?= verilator $(SIM_NAME)
KNOWN_FAILURES := dv/known_failures.txt
# the expected last line and the reason of each line of KNOWN_FAILURES for one run, given by name,
# simulator and seed in the environment
known_lines = awk -F '\t' -v sim_name=$(SIM_NAME) '$$1 !~ /^\#/ && $$1 == ENVIRON["name"] && \
  ($$2 == "SIM_NAME" ? sim_name : $$2) == ENVIRON["simulator"] && $$3 == ENVIRON["seed"] { print $$4 "\t" $$5 }' \
  $(KNOWN_FAILURES)
TEST_LIST ?= tests.txt
VERILATOR_BUILDS ?= $(BUILD)/test
VERILATOR_JOBS ?= 4
VERILATOR_OPT ?= -O1
VERILATOR_TEST := verilator --binary --timing --assert --x-initial unique --x-assign unique \
  -Wno-fatal --top-module tb --build-jobs $(VERILATOR_JOBS) \
  -MAKEFLAGS 'OPT_FAST=$(VERILATOR_OPT) OPT_SLOW=-O0 OPT_GLOBAL=$(VERILATOR_OPT)'
test_folder = $(if $(wildcard dv/$(1)/tb.f),$(1),$(patsubst %/,%,$(dir $(1))))
test_list = $(firstword $(wildcard dv/$(call test_folder,$(1))/$(TEST_LIST)) dv/$(call test_folder,$(1))/tests.txt)
test_args = $(if $(wildcard dv/$(1)/tb.f),,+test=$(notdir $(1)) $(shell awk -v name=$(notdir $(1)) \
  '$$1 == name { $$1 = ""; print }' $(call test_list,$(1))))
c_sources = $(if $(wildcard dv/$(1)/c.f),$(call list_files,dv/$(1)/c.f))
random_start = $(call list_modules,$(filter rtl/% dv/models/%,$(call list_files,dv/$(1)/tb.f)))

# the slowest runs start first, so that the parallel make does not end on one of them
LONG_FIRST := tb/alloc_churn_16 tb/alloc_churn_wide_16 tb/acl_table_full tb/acl_random_scan tb/root_chunk_full tb/acl_rules tb/reset_random_point_tables \
  tb/fill_delete_compact tb/fill_delete_wide tb/alloc_churn tb/alloc_churn_wide \
  tb/exhaustion_delete_all tb/memstats tb/alloc_fill tb/exhaustion_mid_insert tb/acl_update_slots tb/full/full_size \
  unit/update_acl unit/acl
ORDERED_TESTS = $(foreach test,$(LONG_FIRST),$(filter $(test),$(TESTS))) $(filter-out $(LONG_FIRST),$(TESTS))

TEST_STATUS = $(foreach test,$(ORDERED_TESTS),$(foreach sim,$(SIMULATORS),$(BUILD)/test/$(test)/$(sim).status))
BUILD_STATUS = $(if $(filter verilator,$(SIMULATORS)),$(sort $(foreach test,$(TESTS),\
  $(VERILATOR_BUILDS)/$(call test_folder,$(test))/verilator/build.status)))

# the top-level testbench is built with line and branch coverage, and each run writes its own data
COVERAGE_FOLDERS := tb
coverage_build = $(if $(filter $(1),$(COVERAGE_FOLDERS)),--coverage-line)
coverage_file = $(if $(filter $(call test_folder,$(1)),$(COVERAGE_FOLDERS)),\
  +verilator+coverage+file+$(BUILD)/test/$(1)/verilator-$(2).dat)

# run_one: test, simulator, seed, command; prints one status line. The verilator notice after
# $$finish is dropped so that the test's own last line is judged.
define run_one
log=$(BUILD)/test/$(1)/$(2)-$(3).log; rc=0; \
$(TIMED) $(BUILD)/test/$(1)/$(2)-$(3).time timeout $(TEST_TIMEOUT) $(4) > $$log 2> $$log.err || rc=$$?; \
time="$(call time_taken,$(BUILD)/test/$(1)/$(2)-$(3).time)"; \
last=$$(grep -v -e '^- .*: Verilog \$$finish$$' $$log | tail -n 1 || true); \
if [ $$rc -eq 0 ] && [ "$$last" = "TEST PASSED" ]; then echo "PASS $(1) $(2) seed $(3) in $$time"; \
elif [ $$rc -eq 124 ]; then echo "FAIL $(1) $(2) seed $(3): time-out after $(TEST_TIMEOUT) s"; \
else echo "FAIL $(1) $(2) seed $(3) in $$time: exit $$rc, last line '$$last', see $$log and $$log.err"; fi
endef

# make passes over a run whose build is still going and starts every other ready job first, so the
# slowest runs of the team simulator fill the first builds and the rest waits for both. The two
# top-level builds take several minutes each, and without these runs beside them most cores would
# stand idle.
test: $(foreach test,$(LONG_FIRST),$(filter %/$(call test_folder,$(test))/verilator/build.status,$(BUILD_STATUS))) \
  $(filter $(foreach test,$(LONG_FIRST),%/$(test)/$(SIM_NAME).status),$(TEST_STATUS)) .WAIT \
  $(filter $(foreach test,$(LONG_FIRST),%/$(test)/verilator.status),$(TEST_STATUS)) $(BUILD_STATUS) $(TEST_STATUS)
	@passed=0; failed=0; \
	failure="^[^ ]+ seed [0-9]+ in [^:]*: exit ([0-9]+), last line '(.*)', see "; \
	while read -r verdict name rest; do \
	  if [ "$$verdict" = BUILT ]; then echo "BUILT $$name $$rest"; continue; fi; \
	  simulator=$${rest%% *}; seed=$${rest#* seed }; seed=$${seed%%[!0-9]*}; \
	  listed=$$(name=$$name simulator=$$simulator seed=$$seed $(known_lines) || true); \
	  known=; \
	  if [ "$$verdict" = FAIL ] && [[ $$rest =~ $$failure ]] && [ $${BASH_REMATCH[1]} -lt 128 ]; then \
	    last=$${BASH_REMATCH[2]}; \
	    while IFS=$$'\t' read -r expected reason; do \
	      if [ -n "$$expected" ] && [[ $$last == *"$$expected"* ]]; then known=yes; break; fi; \
	    done <<< "$$listed"; \
	  fi; \
	  if [ "$$verdict" = PASS ]; then \
	    passed=$$((passed + 1)); echo "PASS $$name $$rest$${listed:+ (listed as a known failure)}"; \
	  elif [ -n "$$known" ]; then \
	    echo "KNOWN FAILURE $$name $$rest"; echo "  reason: $$reason"; \
	  else \
	    failed=$$((failed + 1)); echo "FAIL $$name $$rest"; \
	  fi; \
	done < <(grep -h -s '^BUILT' $(BUILD_STATUS) /dev/null || true; cat /dev/null $(TEST_STATUS)); \
	if [ -z "$(strip $(TESTS))" ]; then echo "no tests found"; failed=1; fi; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# the long random and load cases at the counts of dv/tb/long.txt, both seeds in both simulators, outside
# CI, with the build of make test
LONG_TIMEOUT ?= 7200

test-long:
	@$(MAKE) test BUILD=$(BUILD)/long VERILATOR_BUILDS=$(BUILD)/test TEST_LIST=long.txt \
	  TESTS="$(call folder_tests,tb,long.txt)" TEST_TIMEOUT=$(LONG_TIMEOUT) SEEDS="$(or $(SEEDS),1 2)"

# one verilator build a folder; a build that fails is reported by every test of the folder
$(VERILATOR_BUILDS)/%/verilator/build.status: FORCE
	@mkdir -p $(@D)
	@if $(TIMED) $(@D)/build.time $(VERILATOR_TEST) $(call coverage_build,$*) -f dv/$*/tb.f $(call c_sources,$*) \
	    -Mdir $(@D) > $(@D)/build.log 2>&1; then \
	  echo "BUILT $* verilator in $(call time_taken,$(@D)/build.time)"; \
	else \
	  echo "FAILED $* verilator build, see $(@D)/build.log"; \
	fi > $@

# one job a seed, in $(BUILD)/test/CASE/SIMULATOR-SEED.run, gathered per simulator
run_case = $(patsubst %/,%,$(dir $(1)))
run_simulator = $(firstword $(subst -, ,$(notdir $(1))))
run_seed = $(lastword $(subst -, ,$(notdir $(1))))
run_build = $(strip $(if $(filter verilator,$(call run_simulator,$(1))),\
  $(VERILATOR_BUILDS)/$(call test_folder,$(call run_case,$(1)))/verilator/build.status))
verilator_command = $(VERILATOR_BUILDS)/$(call test_folder,$(1))/verilator/Vtb +seed=$(2) +verilator+seed+$(2) \
  +verilator+rand+reset+2 +verilator+quiet $(call coverage_file,$(1),$(2)) $(call test_args,$(1))
simulator_command = $(call SIM_RUN,dv/$(call test_folder,$(1))/tb.f,$(call c_sources,$(call test_folder,$(1))),$(2),$(call \
  random_start,$(call test_folder,$(1)))) $(call test_args,$(1))
run_command = $(call $(if $(filter verilator,$(call run_simulator,$(1))),verilator,simulator)_command,$(call \
  run_case,$(1)),$(call run_seed,$(1)))

.SECONDEXPANSION:
$(BUILD)/test/%/verilator.status: $$(foreach seed,$$(VERILATOR_SEEDS),$$(@D)/verilator-$$(seed).run)
	@cat $^ > $@

$(BUILD)/test/%/$(SIM_NAME).status: $$(foreach seed,$$(SIM_SEEDS),$$(@D)/$(SIM_NAME)-$$(seed).run)
	@cat $^ > $@

$(BUILD)/test/%.run: $$(call run_build,$$*) FORCE
	@mkdir -p $(@D)
	@rm -f $(basename $@).dat
	@if [ -z "$(call run_build,$*)" ] || grep -q '^BUILT' $(call run_build,$*); then \
	  $(call run_one,$(call run_case,$*),$(call run_simulator,$*),$(call run_seed,$*),$(call run_command,$*)); \
	else \
	  echo "FAIL $(call run_case,$*) verilator seed $(call run_seed,$*): build failed, see $(<D)/build.log"; \
	fi > $@

# measured figures: the measurement cases of the top-level testbench, one seed (alloc_fill six),
# FIGURE lines collected
FIGURE_CASES := latency rate_share rate_burst memstats alloc_fill ecmp_groups slots_worst_shape slots_large_list
FIGURE_ALLOC_SEEDS := 1 2 3 4 5 6
figure_logs = $(if $(filter alloc_fill,$(1)),$(foreach seed,$(FIGURE_ALLOC_SEEDS),\
  $(BUILD)/test/tb/$(1)/$(SIM_NAME)-$(seed).log),$(BUILD)/test/tb/$(1)/$(SIM_NAME)-1.log)
figures: SEEDS = 1
figures: $(foreach case,$(filter-out alloc_fill,$(FIGURE_CASES)),$(BUILD)/test/tb/$(case)/$(SIM_NAME).status) \
  $(BUILD)/test/tb/alloc_fill/figures.status
	@cat $^
	@grep -h '^FIGURE' $(foreach case,$(FIGURE_CASES),$(call figure_logs,$(case))) | tee $(BUILD)/figures.txt

$(BUILD)/test/tb/alloc_fill/figures.status: $(foreach seed,$(FIGURE_ALLOC_SEEDS),\
  $(BUILD)/test/tb/alloc_fill/$(SIM_NAME)-$(seed).run)
	@cat $^ > $@

# long runs outside CI: both rate runs over 200,000 cycles in the test configuration, memory per
# prefix of the nine IPv4 cases and the IPv6 case, and capacity cases A and B, all loaded through the
# command port in the default configuration
FULL_SIMULATOR ?= $(SIM_NAME)
FULL_TIMEOUT ?= 43200
FULL_CYCLES ?= 200000
FULL_COUNT ?= 262144
FULL_CAPACITY ?= 262144
FULL_CASES ?= constant_one_sided constant_constant_step constant_random_step concentrated_one_sided \
  concentrated_constant_step concentrated_random_step random_one_sided random_constant_step random_random_step ipv6
FULL_RUNS := rate_share rate_burst $(addprefix memstats_,$(FULL_CASES)) capacity_single_vrf capacity_spread_vrf
full_args = $(if $(filter rate_%,$(1)),+test=$(1) +pattern=$(patsubst rate_%,%,$(1)) +cycles=$(FULL_CYCLES) \
  +max_cycles=0 +no_mid_reset,$(if $(filter capacity_%,$(1)),+test=$(1) +case=$(1) +count=$(FULL_CAPACITY) \
  +max_cycles=0,+test=memstats +case=$(patsubst memstats_%,%,$(1)) +count=$(FULL_COUNT) +max_cycles=0))
full_default = $(filter memstats_% capacity_%,$(1))

figures-full: SEEDS = 1
figures-full: TEST_TIMEOUT = $(FULL_TIMEOUT)
figures-full: $(foreach run,$(FULL_RUNS),$(BUILD)/test/full/$(run)/$(FULL_SIMULATOR).status)
	@cat $^
	@grep -h '^FIGURE' $(foreach run,$(FULL_RUNS),$(BUILD)/test/full/$(run)/$(FULL_SIMULATOR)-1.log) \
	  | tee $(BUILD)/figures-full.txt

$(BUILD)/test/full/%/$(SIM_NAME).status: FORCE
	@mkdir -p $(@D)
	@for seed in $(SEEDS); do \
	  $(call run_one,full/$*,$(SIM_NAME),$$seed,$(call SIM_RUN,dv/tb/tb.f,$(call c_sources,tb),$$seed,$(call \
	    random_start,tb)) $(if $(call full_default,$*),$(call SIM_PARAM,Reduced,0)) $(call full_args,$*)); \
	done > $@

# two verilator builds, the test configuration and the default one; FULL_THREADS gives the
# simulation threads of both
FULL_THREADS ?=

$(BUILD)/test/full/verilator-%/build.status: FORCE
	@mkdir -p $(@D)
	@if $(VERILATOR_TEST) $(if $(FULL_THREADS),--threads $(FULL_THREADS)) -GReduced=$(if $(filter default,$*),0,1) -f dv/tb/tb.f $(call c_sources,tb) -Mdir $(@D) \
	    > $(@D)/build.log 2>&1; then \
	  echo "BUILT full verilator $*"; \
	else \
	  echo "FAILED full verilator $* build, see $(@D)/build.log"; \
	fi > $@

$(BUILD)/test/full/%/verilator.status: $(BUILD)/test/full/verilator-$$(if $$(call full_default,$$*),default,reduced)/build.status FORCE
	@mkdir -p $(@D)
	@for seed in $(SEEDS); do \
	  if grep -q '^BUILT' $<; then \
	    $(call run_one,full/$*,verilator,$$seed,$(<D)/Vtb +seed=$$seed +verilator+seed+$$seed \
	      +verilator+rand+reset+2 +verilator+quiet $(call full_args,$*)); \
	  else \
	    echo "FAIL full/$* verilator seed $$seed: build failed, see $(<D)/build.log"; \
	  fi; \
	done > $@

# host table fill at full size, outside CI: the cases of dv/fill/tests.txt over several seeds
HOST_FILL_SEEDS ?= 1 2 3 4
HOST_FILL_CASES := $(call folder_tests,fill)
host-fill: SEEDS = $(HOST_FILL_SEEDS)
host-fill: $(foreach case,$(HOST_FILL_CASES),$(BUILD)/test/$(case)/$(SIM_NAME).status)
	@cat $^
	@grep -h '^FIGURE' $(foreach case,$(HOST_FILL_CASES),$(foreach seed,$(HOST_FILL_SEEDS),\
	  $(BUILD)/test/$(case)/$(SIM_NAME)-$(seed).log)) | tee $(BUILD)/host_fill.txt
	@! grep -q '^FAIL' $^

# allocator fill at the shipped depth of compact S2, outside CI: the allocator testbench churns the
# memory to its first refusal with the sizes that tb/alloc_fill printed for it
ALLOC_FILL_SEEDS ?= 1 2 3 4
ALLOC_FILL_MEMORY ?= 12
alloc-fill: $(foreach seed,$(ALLOC_FILL_SEEDS),$(BUILD)/test/alloc-fill/$(SIM_NAME)-$(seed).run)
	@cat $^ | tee $(BUILD)/test/alloc-fill/$(SIM_NAME).status
	@grep -h '^FIGURE' $(foreach seed,$(ALLOC_FILL_SEEDS),$(BUILD)/test/alloc-fill/$(SIM_NAME)-$(seed).log) \
	  | tee $(BUILD)/alloc_fill.txt
	@! grep -q '^FAIL' $^

$(BUILD)/test/alloc-fill/$(SIM_NAME)-%.run: FORCE
	@mkdir -p $(@D)
	@$(call run_one,alloc-fill,$(SIM_NAME),$*,$(call SIM_RUN,dv/unit/alloc/tb.f,,$*,$(call \
	  random_start,unit/alloc)) $(call SIM_PARAM,Reduced,0) +fill=$(ALLOC_FILL_MEMORY)) > $@

# line and branch coverage of rtl/ by the Verilator runs of the top-level cases, waivers matched by
# file and line text, and the cover points of the test plan summed over the same runs
COVERAGE_LIMIT := 90
COVERAGE_WAIVERS := dv/coverage_waivers.tsv
COVER_POINTS := rsp_backpressure cpl_backpressure req_stall lookups_outstanding_full recirculated_lookup \
  recirc_in_update commit_between_lookups delete_removes_node reset_in_traffic \
  $(addprefix status_,OK MALFORMED NOT_FOUND NO_MEMORY TABLE_FULL IN_USE PARITY) \
  $(addprefix malformed_reason_,1 2 3 4 5 6 7 8) \
  $(addprefix lookup_parity_,vrf root wide_node compact_node result ecmp host acl) \
  $(addprefix reset_during_,route_add route_delete host_add host_delete ecmp_write acl_write acl_delete) \
  $(addprefix ecmp_,inflight_old inflight_new inflight_empty mix_visible count_1 count_64 member_first \
    member_last every_member_of_64 unwritten_miss empty_miss hit_after_write write_after_no_memory) \
  $(addprefix host_,hit_way0 hit_way1 hit_stash two_move_chain lookup_during_move stash_delete) \
  $(addprefix ready_probe_,req_low req_high cmd_low cmd_high) busy_read_set busy_read_clear \
  apb_write_in_traffic apb_unmapped_in_traffic irq_read_enabled kinds_in_flight acl_tie_flip reset_in_sweep reset_at_sweep_end \
  acl_action_0
COVERAGE_TESTS = $(foreach test,$(TESTS),$(if $(filter $(call test_folder,$(test)),$(COVERAGE_FOLDERS)),$(test)))
COVERAGE_RUNS = $(foreach test,$(COVERAGE_TESTS),$(foreach seed,$(VERILATOR_SEEDS),\
  $(BUILD)/test/$(test)/verilator-$(seed)))

coverage: $(foreach test,$(COVERAGE_TESTS),$(BUILD)/test/$(test)/verilator.status)
	@mkdir -p $(BUILD)/coverage
	@data=; for run in $(COVERAGE_RUNS); do \
	  if [ -s $$run.dat ]; then data="$$data $$run.dat"; else echo "coverage: no data from $$run"; fi; \
	done; \
	[ -n "$$data" ] || { echo "coverage: no run wrote coverage data"; exit 1; }; \
	$(TIMED) $(BUILD)/coverage/merge.time verilator_coverage --write $(BUILD)/coverage/merged.dat $$data \
	  > $(BUILD)/coverage/merge.log 2>&1; \
	$(TIMED) $(BUILD)/coverage/annotate.time verilator_coverage --annotate $(BUILD)/coverage/annotated \
	  $(BUILD)/coverage/merged.dat >> $(BUILD)/coverage/merge.log 2>&1; \
	$(TIMED) $(BUILD)/coverage/check.time perl dv/coverage.pl $(BUILD)/coverage/merged.dat $(COVERAGE_WAIVERS) \
	  $(COVERAGE_LIMIT) "$(COVER_POINTS)" $(addsuffix .log,$(COVERAGE_RUNS)) | tee $(BUILD)/coverage/summary.txt

# elaboration: no latch, loop, undriven or multiply driven net
ELAB_RUNS := $(foreach top,$(call list_tops,rtl/lpm.f),lpm/$(top)) $(foreach top,$(call macro_tops),macros/$(top))

elab: $(addprefix $(BUILD)/elab/,$(addsuffix .log,$(ELAB_RUNS)))
	@echo "elab: $(words $^) tops clean"

$(BUILD)/elab/%.log: FORCE
	@mkdir -p $(@D)
	@if $(TIMED) $(BUILD)/elab/$*.time $(call ELAB,$(notdir $*),$(call lint_lists,$*),$(call build_models,$*)) \
	    > $@ 2>&1; then \
	  echo "elab $*: clean in $(call time_taken,$(BUILD)/elab/$*.time)"; \
	else \
	  cat $@; echo "elab $*: FAILED"; exit 1; \
	fi

# formal proofs: a folder of dv/formal is one proof, or one per task of its .sby file. The
# scheduler and reorder proofs read a package with 2-bit sequence numbers, and the allocator
# proof one with two allocatable memories of 32 words and blocks of at most 4 words, written here.
FORMAL_TIMEOUT ?= 600
FORMAL_NAMES := $(notdir $(wildcard dv/formal/*))
formal_tasks = $(shell sed -n '/^\[tasks\]/,/^\[/{/^[A-Za-z0-9_]\{1,\}$$/p}' dv/formal/$(1)/$(1).sby)
FORMAL_RUNS = $(foreach name,$(FORMAL_NAMES),$(if $(call formal_tasks,$(name)),$(addprefix \
  $(name)/,$(call formal_tasks,$(name))),$(name)))
formal_name = $(firstword $(subst /, ,$(1)))
formal_task = $(word 2,$(subst /, ,$(1)))
formal_option = $(shell sed -n 's/^\($(2): *\)\{0,1\}$(3) \([a-z0-9]*\)$$/\2/p' dv/formal/$(1)/$(1).sby | tail -n 1)

formal: $(foreach run,$(FORMAL_RUNS),$(BUILD)/formal/$(run).status)
	@[ -n "$(strip $(FORMAL_RUNS))" ] || { echo "formal: no proofs found"; exit 1; }
	@cat $^; passed=$$(cat $^ | grep -c '^PASS' || true); \
	echo "formal: $$passed of $(words $^) proofs passed"; [ $$passed -eq $(words $^) ]

$(BUILD)/formal/pnj_pkg.sv: rtl/pnj_pkg.sv
	@mkdir -p $(@D)
	@sed 's/SeqWidth = 7;/SeqWidth = 2;/' $< > $@
	@grep -q 'SeqWidth = 2;' $@ || { echo "formal: no SeqWidth in $<"; rm -f $@; exit 1; }

$(BUILD)/formal/alloc/pnj_pkg.sv: rtl/pnj_pkg.sv
	@mkdir -p $(@D)
	@sed -e 's/MaxBlock = 64;/MaxBlock = 4;/' -e 's/NumAlloc = 23;/NumAlloc = 2;/' \
	  -e '/function automatic int unsigned alloc_depth/a\    if (reduced) return 32;' $< > $@
	@[ $$(grep -c 'MaxBlock = 4;\|NumAlloc = 2;\|if (reduced) return 32;' $@) -eq 3 ] || \
	  { echo "formal: no MaxBlock, NumAlloc or alloc_depth in $<"; rm -f $@; exit 1; }

$(BUILD)/formal/%.status: $(BUILD)/formal/pnj_pkg.sv $(BUILD)/formal/alloc/pnj_pkg.sv FORCE
	@mkdir -p $(@D)
	@name=$(call formal_name,$*); task=$(call formal_task,$*); \
	mode=$(call formal_option,$(call formal_name,$*),$(call formal_task,$*),mode); \
	depth=$(call formal_option,$(call formal_name,$*),$(call formal_task,$*),depth); \
	engine=$(call formal_option,$(call formal_name,$*),$(call formal_task,$*),abc); \
	case "$$mode/$$engine" in prove/pdr) how="unbounded (PDR)";; prove/*) how="depth $$depth (k-induction)";; \
	  *) how="depth $$depth (bounded)";; esac; \
	sed 's|@BUILD@|$(BUILD)|' dv/formal/$$name/$$name.sby > $(BUILD)/formal/$*.sby; \
	rc=0; $(TIMED) $(BUILD)/formal/$*.time \
	  timeout $(FORMAL_TIMEOUT) sby -f -d $(BUILD)/formal/$*.work $(BUILD)/formal/$*.sby $$task \
	  > $(BUILD)/formal/$*.log 2>&1 || rc=$$?; time="$(call time_taken,$(BUILD)/formal/$*.time)"; \
	if [ $$rc -eq 0 ] && grep -q 'DONE (PASS' $(BUILD)/formal/$*.log; then echo "PASS $* $$how in $$time"; \
	elif [ $$rc -eq 124 ]; then echo "FAIL $*: time-out after $(FORMAL_TIMEOUT) s, see $(BUILD)/formal/$*.log"; \
	else echo "FAIL $* in $$time: $$(grep -o 'DONE ([A-Z]*' $(BUILD)/formal/$*.log | tail -n 1 \
	  | sed 's/DONE (//;s/^$$/no result/'), see $(BUILD)/formal/$*.log"; fi > $@

# CPU and wall time per target, summed over the .time files of its jobs. Targets run side by side,
# so the wall column is the span from the start of a target's first job to the end of its last.
TIMED_TARGETS := lint test elab formal mutants coverage

times:
	@for target in $(TIMED_TARGETS); do \
	  [ ! -d $(BUILD)/$$target ] || find $(BUILD)/$$target -name '*.time' -size +0 -not -path '$(BUILD)/mutants/*/*' \
	    -printf "$$target %T@ " -exec cat {} \; ; \
	done | awk ' \
	  !($$1 in jobs) { order[++targets] = $$1 } \
	  { jobs[$$1]++; cpu[$$1] += $$4 + $$5; total += $$4 + $$5; start = $$2 - $$3; \
	    if (!($$1 in first) || start < first[$$1]) first[$$1] = start; if ($$2 > last[$$1]) last[$$1] = $$2; \
	    if (!all_first || start < all_first) all_first = start; if ($$2 > all_last) all_last = $$2 } \
	  END { printf "%-10s %6s %10s %10s\n", "target", "jobs", "CPU min", "wall min"; \
	    for (i = 1; i <= targets; i++) { t = order[i]; \
	      printf "%-10s %6d %10.1f %10.1f\n", t, jobs[t], cpu[t] / 60, (last[t] - first[t]) / 60 } \
	    printf "%-10s %6s %10.1f %10.1f\n", "all", "", total / 60, (all_last - all_first) / 60 }'

# murphi models, outside CI; the models' own script checks each model and its variants
model:
	@sh dv/murphi/run.sh $(BUILD)/model

# allocator model of one memory under the churn of tb/alloc_churn_wide, outside CI
alloc-model:
	@for options in "" "--compactor" "--vrfs 2 --compactor" "--depth 2048 --vrfs 16" \
	  "--depth 2048 --vrfs 16 --compactor" "--depth 2048 --vrfs 8 --compactor"; do \
	  python3 dv/model/pnj_alloc_churn.py $$options; \
	done

# queueing cycle model, outside CI: traces of tb/latency and tb/worst_queueing in Verilator replayed
# exactly, the requests of tb/worst_queueing, then the search with two seeds, which fails over 64 cycles
QUEUE_ITERATIONS ?= 400000
QUEUE_SEEDS ?= 1 2

# a top-level case run in Verilator with its trace, which the model must replay exactly
define queue_trace
$(call verilator_command,tb/$(1),1) +queue_trace=$(BUILD)/queue/$(1).trace > $(BUILD)/queue/$(1).log 2>&1 || true; \
grep -v -e '^- .*: Verilog \$$finish$$' $(BUILD)/queue/$(1).log | tail -n 1 | grep -q '^TEST PASSED' || \
  { tail -n 5 $(BUILD)/queue/$(1).log; exit 1; }; \
$(BUILD)/queue/pnj_queue replay $(BUILD)/queue/$(1).trace
endef

$(BUILD)/queue/pnj_queue: dv/model/pnj_queue.c
	@mkdir -p $(@D)
	@gcc -O2 -Wall -Wextra -Werror -o $@ $<

queue-model: $(BUILD)/queue/pnj_queue $(VERILATOR_BUILDS)/tb/verilator/build.status
	@grep -q '^BUILT' $(VERILATOR_BUILDS)/tb/verilator/build.status || { cat $(VERILATOR_BUILDS)/tb/verilator/build.status; exit 1; }
	@$(call queue_trace,latency)
	@$(call queue_trace,worst_queueing)
	@$< plan | head -n 1; $< plan 72 | head -n 1
	@for seed in $(QUEUE_SEEDS); do \
	  $< --seed $$seed --iterations $(QUEUE_ITERATIONS) search > $(BUILD)/queue/search-$$seed.log; \
	  grep -v '^  ' $(BUILD)/queue/search-$$seed.log; \
	  awk '/^search: .* worst latency/ { found = 1; if ($$(NF - 2) > 64) bad = 1 } END { exit !(found && !bad) }' \
	    $(BUILD)/queue/search-$$seed.log || { echo "queue-model: over 64 cycles with seed $$seed"; exit 1; }; \
	done

# mutants
MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_SIMULATOR ?= $(SIM_NAME)
# mutants get the time-out of the tests, because the ACL updater's unit test ran past 300 s on a
# loaded machine and a time-out counts as a survivor even after the test has printed errors
MUTANT_TIMEOUT ?= $(TEST_TIMEOUT)
MUTANT_ROWS := $(shell awk 'NR > 1 && NF' $(MUTANT_TABLE) | wc -l)

mutants: $(foreach row,$(shell seq 1 $(MUTANT_ROWS)),$(BUILD)/mutants/$(row).status)
	@[ $(MUTANT_ROWS) -gt 0 ] || { echo "mutants: the table has no rows"; exit 1; }
	@cat $^ > $(BUILD)/mutants/summary; cat $(BUILD)/mutants/summary; \
	killed=$$(grep -c '^KILLED' $(BUILD)/mutants/summary || true); \
	waived=$$(grep -c '^WAIVED' $(BUILD)/mutants/summary || true); \
	other=$$(grep -c -v -e '^KILLED' -e '^WAIVED' $(BUILD)/mutants/summary || true); \
	echo "mutants: $$killed killed, $$waived waived, $$other survived or not run"; \
	[ $$other -eq 0 ] && [ $$waived -le 2 ]

# a testbench compiled in the team simulator and not run, the mutants' build check
$(BUILD)/test/%/$(SIM_NAME).compile: FORCE
	@mkdir -p $(@D)
	@$(call SIM_COMPILE,dv/$*/tb.f,$(call c_sources,$*)) > $@ 2>&1 || { cat $@; exit 1; }

$(BUILD)/mutants/%.status: FORCE
	@mkdir -p $(@D)
	@$(TIMED) $(BUILD)/mutants/$*.time dv/mutants/run $* $(BUILD)/mutants/$* $(MUTANT_SIMULATOR) $(MUTANT_TIMEOUT) > $@

# synthesis at the slow corner, into $(BUILD)/synth/MODULE unless a folder is given; modules that the
# shipped list lacks are taken from rtl/NAME.sv. The slack by the layout estimate must not be
# negative, unless a fourth argument is given.
define synthesize
folder=$(or $(3),$(BUILD)/synth/$(1)); \
if ! grep -q -s "^module $(1)\b" $(call list_files,rtl/lpm.f) rtl/$(1).sv; then \
  echo "synthesis of $(1): no such module in rtl"; exit 1; \
fi; \
mkdir -p $$folder; \
if ! $(call SYNTH,$(1),$$folder,rtl/lpm.f syn/macros.f \
    $(if $(filter rtl/$(1).sv,$(call list_files,rtl/lpm.f syn/macros.f)),,rtl/$(1).sv),$(2) -yrtl) > $$folder.log 2>&1; then \
  tail -n 30 $$folder.log; echo "synthesis of $(1): FAILED"; exit 1; \
fi; \
report=$$(grep '^worst setup slack' $$folder.log || true); \
slack=$$(sed -n 's/^worst setup slack \(-*[0-9.]*\) ps .*/\1/p' <<< "$$report"); \
[ -n "$$slack" ] || { echo "synthesis of $(1): no slack in $$folder.log"; exit 1; }; \
echo "synthesis of $(strip $(1) $(2)) at 575 MHz: $$report"; \
awk -v s="$$slack" 'BEGIN { exit !(s >= 0) }' || $(if $(4),true,{ echo "synthesis of $(1): negative slack"; exit 1; })
endef

$(BUILD)/synth/pnj_trie_stage.log: SYNTH_PARAMS := -GStage=1

synth-stage: $(BUILD)/synth/pnj_trie_stage.log $(BUILD)/synth/pnj_trie_root.log

# units of the lookup path outside the trie, each alone
synth-units: $(BUILD)/synth/pnj_sched.log $(BUILD)/synth/pnj_nexthop.log

# what the period leaves S1 for the crossing from each kind of tile, timed with no wire on the
# netlist and tile views of make pnr, and the least delay of a repeated wire on the parent's layers
# (outside CI). The scripts of these reports stand in syn/stage, apart from the layout settings whose
# change starts every layout again.
.PHONY: stage-bound
stage-bound:
	@python3 syn/stage/wire_delay.py $(ASAP7_LIB)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	  $(FLOW_HOME)/platforms/asap7/setRC.tcl
	@test -s $(call box_names,pnj_trie_stage_s1) || { echo "stage-bound: no layout of pnj_trie_stage_s1"; exit 1; }
	@BOUND_LIBS="$(filter-out %fakeram7_2048x39.lib %fakeram7_256x256.lib %fakeregfile_128x64.lib,$(SLOW_LIBS)) \
	  $(wildcard $(call pnr_views,pnj_trie_stage_s1)/*_WC.lib)" \
	  BOUND_NETLIST=$(BUILD)/pnr/pnj_trie_stage_s1/synth/pnj_trie_stage.v BOUND_TOP=pnj_trie_stage \
	  BOUND_SDC=$(CONSTRAINTS) BOUND_NAMES="$$(cat $(call box_names,pnj_trie_stage_s1))" \
	  sta -no_init -exit syn/stage/stage_bound.tcl | grep '^stage_bound:'

# the worst path from each kind of tile read of S1 and to its outputs, split into its parts, at the end
# of its layout or, with STAGE_PATHS_STEP=place, after placement with wires estimated (outside CI)
STAGE_PATHS_STEP ?= final
stage_paths_files = $(if $(filter place,$(STAGE_PATHS_STEP)),3_place.odb 3_place.sdc,6_final.odb \
  6_1_fill.sdc 6_final.spef)
.PHONY: stage-paths
stage-paths:
	@set -- $(stage_paths_files); folder=$(call pnr_results,pnj_trie_stage_s1); \
	test -s $$folder/$$1 || { echo "stage-paths: no $$1 of pnj_trie_stage_s1"; exit 1; }; \
	PATHS_LIBS="$(SLOW_LIBS) $(wildcard $(call pnr_views,pnj_trie_stage_s1)/*_WC.lib)" PATHS_DB=$$folder/$$1 \
	  PATHS_SDC=$$folder/$$2 PATHS_SPEF=$${3:+$$folder/$$3} PATHS_RC=$(FLOW_HOME)/platforms/asap7/setRC.tcl \
	  $(PNR_EXE) -exit -no_init -threads $(PNR_THREADS) syn/stage/stage_paths.tcl \
	  > $(BUILD)/pnr/pnj_trie_stage_s1/paths_$(STAGE_PATHS_STEP).rpt
	@python3 syn/stage/stage_paths.py $(BUILD)/pnr/pnj_trie_stage_s1/paths_$(STAGE_PATHS_STEP).rpt

# the whole block at full size, then its macros per RAM and the register bits removed as constant or
# unused
synth: $(BUILD)/synth/pnj_lpm.log
	@python3 syn/macro_table.py $(BUILD)/synth/pnj_lpm/pnj_lpm.v $(SLOW_LIBS) | tee $(BUILD)/synth/pnj_lpm/macros.txt
	@$(call REMOVED_REGISTERS,$(BUILD)/synth/pnj_lpm) > $(BUILD)/synth/pnj_lpm/removed.txt
	@tail -n 3 $(BUILD)/synth/pnj_lpm/removed.txt

$(BUILD)/synth/%.log: FORCE
	@$(call synthesize,$*,$(SYNTH_PARAMS))

# layout unit by unit, outside CI: each unit is synthesized alone into $(BUILD)/pnr/UNIT/synth and
# placed and routed there by the stock flow with syn/config.mk, and the figures of every unit named
# in UNITS are tabled at the end
PNR_UNITS := pnj_rst_sync pnj_regs pnj_sched pnj_vrf_table pnj_trie_root pnj_recirc pnj_trie_stage_s1 \
  pnj_result_stage pnj_host_table pnj_acl_search pnj_acl_first pnj_reorder pnj_nexthop pnj_update_decode \
  pnj_update_walk pnj_update_plan pnj_update_blocks pnj_update_build pnj_update_host pnj_update_acl_scan \
  pnj_update_acl_stream pnj_update_ecmp pnj_update_slots pnj_alloc_class pnj_alloc_serve pnj_alloc_relist \
  pnj_alloc_defer pnj_alloc_release pnj_alloc_issue pnj_alloc_lost pnj_update_acl pnj_ram_tile_s1c \
  pnj_ram_tile_s1c_last pnj_ram_tile_s1w pnj_ram_tile_s1w_last pnj_ram_tile_root pnj_ram_tile_root_last \
  pnj_trie_root_shipped \
  pnj_acl_wdata_4 pnj_acl_wdata_6 pnj_acl_wdata_12 pnj_acl_search_addr pnj_acl_search_port pnj_acl_classifier
# The trie updater takes its walk, plan, blocks and build as blocks, whose walk and plan did not
# route as blocks. It is laid out only where UNITS names it, so that the four keep their layouts as
# units otherwise.
PNR_UNITS += $(filter pnj_update_trie,$(UNITS))
UNITS ?= $(PNR_UNITS)
PNR_THREADS ?= 4
PNR_PARAMS_pnj_regs := -GNumPerr=17
PNR_PARAMS_pnj_trie_root := -GReduced=1
PNR_PARAMS_pnj_acl_search := -GValueWidth=16
PNR_PARAMS_pnj_update_slots := -GNumReq=5 -GCarrier=0 -GRider=2
PNR_PARAMS_pnj_alloc_class := -GDepth=331776 -GBanked=1 -GReserve=0 -GReserveExtra=0
# tiles of the RAMs of S1 and of the shipped root stage, full and last, one layout for each set of
# parameters
PNR_PARAMS_pnj_ram_tile_s1c := -GKind=0 -GRows=4 -GColumns=2 -GWidth=51 -GSelectWidth=2 -GIndexWidth=5
PNR_PARAMS_pnj_ram_tile_s1c_last := -GKind=0 -GRows=1 -GColumns=2 -GWidth=51 -GSelectWidth=2 -GIndexWidth=5
# a wide tile stores the node with its free mark and parity
WIDE_TILE_WIDTH := $(shell awk '/WideWordWidth = / { sub(";", "", $$NF); print $$NF + 2 }' rtl/pnj_pkg.sv)
PNR_PARAMS_pnj_ram_tile_s1w := -GKind=1 -GRows=4 -GColumns=1 -GWidth=$(WIDE_TILE_WIDTH) -GSelectWidth=2 -GIndexWidth=4
PNR_PARAMS_pnj_ram_tile_s1w_last := -GKind=1 -GRows=1 -GColumns=1 -GWidth=$(WIDE_TILE_WIDTH) -GSelectWidth=2 -GIndexWidth=4
PNR_PARAMS_pnj_ram_tile_root := -GKind=1 -GRows=4 -GColumns=4 -GWidth=1001 -GSelectWidth=2 -GIndexWidth=4
PNR_PARAMS_pnj_ram_tile_root_last := -GKind=1 -GRows=2 -GColumns=4 -GWidth=1001 -GSelectWidth=2 -GIndexWidth=4
PNR_PARAMS_pnj_trie_root_shipped := -GReduced=0
# The ACL matcher takes as blocks the class-vector logic of its six fields, one unit for each depth,
# the macro array of its action RAM and its write-data FIFOs. Its first-match encoders stay in its own
# layout, since a class-vector read runs from a field block through the AND straight into them.
MATCHER_BLOCKS := pnj_acl_field__class pnj_acl_field__proto pnj_acl_field__dscp \
  pnj_ram_macro_array__action pnj_acl_wdata__valid pnj_acl_wdata__action
PNR_PARAMS_pnj_acl_field__class := -GDepth=512
PNR_PARAMS_pnj_acl_field__proto := -GDepth=256
PNR_PARAMS_pnj_acl_field__dscp := -GDepth=64
PNR_PARAMS_pnj_ram_macro_array__action := -GDepth=1024 -GWidth=9
PNR_PARAMS_pnj_acl_wdata__valid := -GWidth=1 -GSweepWord=0
PNR_PARAMS_pnj_acl_wdata__action := -GWidth=8 -GSweepWord=0
PNR_BLOCKS_pnj_acl_matcher := $(MATCHER_BLOCKS)
PNR_UNITS += $(MATCHER_BLOCKS) pnj_acl_matcher
# A joining module is laid out with the routed units of PNR_BLOCKS_MODULE as blocks. It is
# synthesized with them as black boxes, and each unit that a parent takes writes its abstract and
# timing models after its own layout.
PNR_BLOCKS_pnj_update_acl := pnj_update_acl_scan pnj_update_acl_stream
PNR_BLOCKS_pnj_trie_stage_s1 := pnj_ram_tile_s1c pnj_ram_tile_s1c_last pnj_ram_tile_s1w pnj_ram_tile_s1w_last
PNR_BLOCKS_pnj_trie_root_shipped := pnj_ram_tile_root pnj_ram_tile_root_last
# The ACL classifier takes its four range searches as blocks, one layout for the address width and
# one for the port width. An address search is over one layout, so it takes its nine write-data FIFOs
# as blocks in turn, one layout for each depth. A unit named apart from its module gives the module
# in PNR_MODULE_UNIT, and the parent's netlist must hold a box with exactly the unit's parameters.
PNR_BLOCKS_pnj_acl_classifier := pnj_acl_search_addr pnj_acl_search_port
PNR_BLOCKS_pnj_acl_search_addr := pnj_acl_wdata_4 pnj_acl_wdata_6 pnj_acl_wdata_12
PNR_MODULE_pnj_acl_search_addr := pnj_acl_search
PNR_PARAMS_pnj_acl_search_addr := -GValueWidth=128
PNR_MODULE_pnj_acl_search_port := pnj_acl_search
PNR_PARAMS_pnj_acl_search_port := -GValueWidth=16
# the sweep word of a 149-bit address bound has only its unused flag set, bit 148
ACL_ADDR_SWEEP_WORD := 356811923176489970264571492362373784095686656
$(foreach depth,4 6 12,$(eval PNR_MODULE_pnj_acl_wdata_$(depth) := pnj_acl_wdata) \
  $(eval PNR_PARAMS_pnj_acl_wdata_$(depth) := -GWidth=149 -GDepth=$(depth) -GSweepWord=$(ACL_ADDR_SWEEP_WORD)))
PNR_BLOCKS_pnj_update_trie := pnj_update_walk pnj_update_plan pnj_update_blocks pnj_update_build
# The trie updater's blocks have more pins toward their neighbours than one edge holds, so
# syn/block_ports.py deals them out over every edge. The walk has pins on M3 and M5 at the top and
# bottom and on M4 alone at the sides (syn/config.mk), so each side takes 0.15 of its pins.
PNR_SPREAD_PINS := pnj_update_walk pnj_update_plan pnj_update_blocks pnj_update_build
PNR_SIDE_SHARE_pnj_update_walk := 0.15
# The allocator takes its six sub-modules as blocks, and its size classes as one block for each set
# of parameters (depth, banked, reserve, reserve extra, gap only), which every class with that set
# shares.
ALLOC_CLASS_SETS := 9728_0_0_0_0 29184_1_0_0_0 22016_1_0_0_0 9728_1_0_0_0 512_1_0_0_0 \
  331776_1_0_0_0 110592_1_0_0_0 61440_1_0_0_0 16384_1_0_0_0 12288_1_0_0_0 4096_1_0_0_0 \
  20480_1_32_1_1 10240_0_0_0_0
ALLOC_CLASS_BLOCKS := $(addprefix pnj_alloc_class__,$(ALLOC_CLASS_SETS))
ALLOC_SUBMODULES := pnj_alloc_serve pnj_alloc_relist pnj_alloc_defer pnj_alloc_release pnj_alloc_issue \
  pnj_alloc_lost
$(foreach set,$(ALLOC_CLASS_SETS),$(eval PNR_PARAMS_pnj_alloc_class__$(set) := $(join \
  -GDepth= -GBanked= -GReserve= -GReserveExtra= -GGapOnly=,$(subst _, ,$(set)))))
PNR_BLOCKS_pnj_alloc := $(ALLOC_CLASS_BLOCKS) $(ALLOC_SUBMODULES)
# The plan choice and the slot issue meet every class, so they stand in the middle with the classes
# in columns on both sides (syn/block_hub.tcl).
PNR_HUBS_pnj_alloc := pnj_alloc_serve pnj_alloc_issue
PNR_UNITS += $(ALLOC_CLASS_BLOCKS) pnj_alloc
# Flow variables of one unit. The classes of wide S3 left 50 router violations at the default density,
# where a cone of OA332 cells crowded the middle of the block, the class of compact S5 a short on M4
# and the class of the member RAM some 3,500 violations on M2 and M4.
PNR_FLOW_pnj_alloc_class__9728_1_0_0_0 := PLACE_DENSITY=0.40
PNR_FLOW_pnj_alloc_class__16384_1_0_0_0 := PLACE_DENSITY=0.40
PNR_FLOW_pnj_alloc_class__10240_0_0_0_0 := PLACE_DENSITY=0.40
# The class field of the ACL matcher missed setup by 3.3 ps at WC from register to register, on a
# path that hold repair had lengthened, so its repair keeps a margin of 20 ps.
PNR_FLOW_pnj_acl_field__class := SETUP_SLACK_MARGIN=20
BLOCK_UNITS := $(sort $(foreach unit,$(PNR_UNITS),$(PNR_BLOCKS_$(unit))))
unique = $(if $(1),$(firstword $(1)) $(call unique,$(filter-out $(firstword $(1)),$(1))))
pnr_module = $(strip $(or $(PNR_MODULE_$(1)),$(if $(filter pnj_trie_stage_s%,$(1)),pnj_trie_stage,$(if $(filter \
  pnj_ram_tile_%,$(1)),pnj_ram_tile,$(if $(filter pnj_trie_root_%,$(1)),pnj_trie_root,$(firstword $(subst __, ,$(1))))))))
block_modules = $(call unique,$(foreach block,$(PNR_BLOCKS_$(1)),$(call pnr_module,$(block))))
pnr_params = $(if $(filter pnj_trie_stage_s%,$(1)),-GStage=$(patsubst pnj_trie_stage_s%,%,$(1))) $(PNR_PARAMS_$(1)) \
  $(addprefix -b,$(call block_modules,$(1)))
# blocks laid out from a module of another name, found in the parent's netlist by their parameters
named_blocks = $(strip $(foreach block,$(PNR_BLOCKS_$(1)),$(if $(filter-out $(block),$(call pnr_module,$(block))),$(block))))
pnr_results = $(abspath $(BUILD))/pnr/$(1)/results/asap7/$(1)/base
pnr_views = $(abspath $(BUILD))/pnr/$(1)/blocks
block_parent = $(firstword $(foreach unit,$(PNR_UNITS),$(if $(filter $(1),$(PNR_BLOCKS_$(unit))),$(unit))))
block_ports = $(BUILD)/pnr/$(call block_parent,$(1))/ports/$(1)
box_names = $(BUILD)/pnr/$(1)/ports/names.txt
names_option = $(if $(call named_blocks,$(1)),--names $(call box_names,$(1)))
pnr_role = $(if $(filter $(1),$(BLOCK_UNITS)),BLOCK_ABSTRACT=1 SDC_FILE=$(abspath $(call block_ports,$(1)).sdc) \
  BLOCK_PINS=$(abspath $(call block_ports,$(1))_pins.tcl)) $(if $(PNR_BLOCKS_$(1)),BLOCK_VIEWS=$(call pnr_views,$(1))) \
  $(if $(PNR_HUBS_$(1)),BLOCK_ARRANGEMENT=$(abspath $(BUILD))/pnr/$(1)/ports/arrangement.txt) $(PNR_FLOW_$(1))
pnr_targets = finish $(if $(filter $(1),$(BLOCK_UNITS)),generate_abstract)
PNR_SOURCES := $(call list_files,rtl/lpm.f) $(wildcard rtl/*.svh) syn/macros.f $(call list_files,syn/macros.f) \
  syn/pnj.sdc tools/synth.tcl
PNR_SETTINGS := syn/config.mk syn/pnj.sdc $(wildcard syn/*.tcl)

# one unit after the other, each on PNR_THREADS threads, keeping every netlist and status; the
# layouts that a parent waits for are its prerequisites, so they are held to one at a time as well
.NOTPARALLEL: pnr $(foreach unit,$(PNR_UNITS),$(BUILD)/pnr/$(unit)/layout.status)
.PRECIOUS: $(BUILD)/pnr/%/synth.status $(BUILD)/pnr/%/layout.status
pnr: $(foreach unit,$(UNITS),$(BUILD)/pnr/$(unit)/layout.status)
	@python3 syn/pnr_table.py $(BUILD)/pnr $(UNITS)

# The synthesis of a parent with named blocks goes on with a negative slack too, since it times the pins
# of its boxes at the synthesis tool's own defaults. Its paths through them are timed in its layout,
# against the timing models of the blocks.
$(BUILD)/pnr/%/synth.status: JOBS = $(PNR_THREADS)
$(BUILD)/pnr/%/synth.status: $(PNR_SOURCES)
	@mkdir -p $(@D)
	@rm -f $@; start=$$SECONDS; \
	( $(call synthesize,$(call pnr_module,$*),$(call pnr_params,$*),$(BUILD)/pnr/$*/synth,$(or $(filter \
	  $*,$(BLOCK_UNITS)),$(call named_blocks,$*))) ) && \
	echo "synthesis_s $$((SECONDS - start))" > $@ || echo "layout of $*: synthesis failed"

# A layout whose inputs have not changed since it started goes on from its last finished step. A
# parent starts once its blocks are laid out, with their views named as its netlist names them.
$(foreach unit,$(PNR_UNITS),$(if $(PNR_BLOCKS_$(unit)),$(eval $(BUILD)/pnr/$(unit)/layout.status: \
  $(foreach block,$(PNR_BLOCKS_$(unit)),$(BUILD)/pnr/$(block)/layout.status))))

# A block is synthesized and laid out with the budgets and pin sides that its parent's netlist gives
# it (syn/block_ports.py), so the parent is synthesized first. A negative slack does not stop its
# synthesis, because the layout estimate counts a buffered wire at every port, where a port that
# meets the next block faces it across one channel, and the budgets are judged by the block's layout
# and its parent's.
define block_ports_rule
$(BUILD)/pnr/$(1)/ports.status: $(BUILD)/pnr/$(1)/synth.status syn/block_ports.py tools/box_names.py $(CONSTRAINTS)
	@rm -f $$@; folder=$(BUILD)/pnr/$(1); \
	if [ ! -s $$< ]; then echo "ports of the blocks of $(1): no netlist"; \
	elif [ -n "$(call named_blocks,$(1))" ] && ! $(call BOX_NAMES,$(BUILD)/pnr/$(1)/synth.log,$(call box_names,$(1)),\
	    $(foreach block,$(call named_blocks,$(1)),$(block):$(call pnr_module,$(block)) $(PNR_PARAMS_$(block)))); then \
	  echo "ports of the blocks of $(1): no names of its blocks"; \
	elif python3 syn/block_ports.py $(call names_option,$(1)) $(foreach block,$(filter $(PNR_SPREAD_PINS),\
	    $(PNR_BLOCKS_$(1))),--spread $(block)$(if $(PNR_SIDE_SHARE_$(block)),:$(PNR_SIDE_SHARE_$(block)))) \
	    $(foreach hub,$(PNR_HUBS_$(1)),--hub $(hub)) \
	    $(BUILD)/pnr/$(1)/synth/$(call pnr_module,$(1)).v $(CONSTRAINTS) $(BUILD)/pnr/$(1)/ports \
	    $(PNR_BLOCKS_$(1)) > $$@.part; then mv $$@.part $$@; \
	else echo "ports of the blocks of $(1): not written"; fi
$(foreach block,$(PNR_BLOCKS_$(1)),$(BUILD)/pnr/$(block)/synth.status): $(BUILD)/pnr/$(1)/ports.status
$(foreach block,$(PNR_BLOCKS_$(1)),$(BUILD)/pnr/$(block)/synth.status): private CONSTRAINTS = $(BUILD)/pnr/$(1)/ports/$$*.sdc
endef
$(foreach unit,$(PNR_UNITS),$(if $(PNR_BLOCKS_$(unit)),$(eval $(call block_ports_rule,$(unit)))))
$(BUILD)/pnr/%/layout.status: $(BUILD)/pnr/%/synth.status $(PNR_SETTINGS)
	@flow=$(BUILD)/pnr/$*; rm -f $@; \
	if [ ! -s $< ]; then echo "layout of $*: no netlist"; exit 0; fi; \
	for block in $(PNR_BLOCKS_$*); do \
	  [ -s $(BUILD)/pnr/$$block/layout.status ] || { echo "layout of $*: block $$block not laid out"; exit 0; }; \
	done; \
	if [ -n "$(PNR_BLOCKS_$*)" ] && ! python3 syn/block_views.py $(call names_option,$*) \
	    $(BUILD)/pnr/$*/synth/$(call pnr_module,$*).v \
	    $(call pnr_views,$*) $(foreach unit,$(PNR_BLOCKS_$*),$(call pnr_results,$(unit))); then \
	  echo "layout of $*: no views of its blocks"; exit 0; \
	fi; \
	if [ -f $$flow/flow.stamp ] && [ -f $(call pnr_results,$*)/1_2_yosys.v ] && \
	    [ -z "$$(find $^ -newer $$flow/flow.stamp)" ]; then \
	  echo "layout of $*: going on from $$(ls -t $(call pnr_results,$*) | head -n 1)"; \
	else \
	  rm -rf $$flow/results $$flow/logs $$flow/reports $$flow/objects; touch $$flow/flow.stamp; \
	  $(call PNR,$*,$(call pnr_module,$*),$(BUILD)/pnr/$*/synth/$(call pnr_module,$*).v,$(call pnr_role,$*) synth) \
	    > $$flow/flow.log 2>&1; \
	fi; \
	start=$$SECONDS; rc=0; \
	$(call PNR,$*,$(call pnr_module,$*),$(BUILD)/pnr/$*/synth/$(call pnr_module,$*).v,$(call pnr_role,$*) -o \
	  $(call pnr_results,$*)/1_2_yosys.v -o $(call pnr_results,$*)/1_2_yosys.sdc $(call pnr_targets,$*)) \
	  >> $$flow/flow.log 2>&1 || rc=$$?; \
	if [ $$rc -eq 0 ]; then \
	  { cat $<; echo "layout_s $$((SECONDS - start))"; } > $@; echo "layout of $*: done in $$((SECONDS - start)) s"; \
	else \
	  echo "layout of $*: the flow stopped (exit $$rc), see $$flow/flow.log"; \
	fi

# gate-level test, outside CI: the test configuration synthesized whole, and one top-level case run on
# its netlist from an unknown start with the cell and macro models. The checkers and the backdoor
# reach into the RTL hierarchy, so the netlist's own file list leaves them out.
GATE_CASE ?= mixed_churn
GATE_ARGS ?= +count=20 +updates=24
GATE_KINDS := route_add host_add acl_write ecmp_write
GATE_SEED ?= 1
GATE_TIMEOUT ?= 21600
GATE_NETLIST := $(BUILD)/gate/synth/pnj_lpm/pnj_lpm.v
ASAP7_CELLS := $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_STATUS := $(BUILD)/test/gate/$(GATE_CASE)/$(SIM_NAME).status

$(GATE_NETLIST): $(call list_files,rtl/lpm.f) syn/macros.f syn/pnj.sdc
	@$(MAKE) BUILD=$(BUILD)/gate $(BUILD)/gate/synth/pnj_lpm.log SYNTH_PARAMS=-GReduced=1

gate: TEST_TIMEOUT = $(GATE_TIMEOUT)
gate: $(GATE_NETLIST)
	@mkdir -p $(dir $(GATE_STATUS))
	@$(call run_one,gate/$(GATE_CASE),$(SIM_NAME),$(GATE_SEED),$(call GATE_RUN,dv/gate/tb.f,$(call \
	  c_sources,tb),$(GATE_SEED),$(GATE_NETLIST),$(ASAP7_CELLS)) +test=$(GATE_CASE) +trace_commands \
	  $(GATE_ARGS)) > $(GATE_STATUS)
	@cat $(GATE_STATUS)
	@log=$(BUILD)/test/gate/$(GATE_CASE)/$(SIM_NAME)-$(GATE_SEED).log; grep -h '^x start' $$log || true; \
	missing=0; for kind in $(GATE_KINDS); do \
	  count=$$(grep -c "completed 0: $${kind/_/ }" $$log || true); \
	  echo "$${kind/_/ }: $$count completed OK"; [ $$count -gt 0 ] || missing=1; \
	done; \
	grep -q '^PASS' $(GATE_STATUS) && [ $$missing -eq 0 ]

# equivalence of netlists to their RTL, outside CI. equiv-synth synthesizes each of EQUIV_UNITS alone
# and proves its netlist. A unit is a module, or MODULE__LABEL with the parameters EQUIV_PARAMS_UNIT,
# and the modules of EQUIV_BOXES_UNIT stay black boxes, compared at their pins. equiv proves the
# routed netlist of each layout unit of UNITS, found under PNR_DIR with the unit's parameters
# (PNR_PARAMS_UNIT), and takes the stages of the synthesis that the layout started from as hints.
EQUIV_BUDGET ?= 3600
EQUIV_MEMORY ?= 8
PNR_DIR ?= $(BUILD)/pnr

# the allocator in parts: its own logic with every sub-module boxed, then each sub-module alone, the
# size classes once for each set of parameters that the allocator gives them
ALLOC_PARTS := pnj_alloc_serve pnj_alloc_relist pnj_alloc_defer pnj_alloc_release pnj_alloc_issue \
  pnj_alloc_lost
ALLOC_CLASSES := $(ALLOC_CLASS_SETS)
ALLOC_SPLIT := pnj_alloc__own $(ALLOC_PARTS) $(addprefix pnj_alloc_class__,$(ALLOC_CLASSES))
EQUIV_BOXES_pnj_alloc__own := pnj_alloc_class $(ALLOC_PARTS)
class_value = $(word $(2),$(subst _, ,$(1)))
class_params = -GDepth=$(call class_value,$(1),1) -GBanked=$(call class_value,$(1),2) \
  -GReserve=$(call class_value,$(1),3) -GReserveExtra=$(call class_value,$(1),4) \
  -GGapOnly=$(call class_value,$(1),5)
$(foreach class,$(ALLOC_CLASSES),$(eval EQUIV_PARAMS_pnj_alloc_class__$(class) := $(call class_params,$(class))))

# the ACL matcher's own logic, with its blocks boxed as its layout takes them
EQUIV_BOXES_pnj_acl_matcher__boxed := $(call block_modules,pnj_acl_matcher)

EQUIV_UNITS ?= pnj_update_acl $(ALLOC_SPLIT)
equiv_module = $(call pnr_module,$(1))
equiv_params = $(if $(filter pnj_trie_stage_s%,$(1)),-GStage=$(patsubst pnj_trie_stage_s%,%,$(1))) \
  $(PNR_PARAMS_$(1)) $(addprefix -b,$(call block_modules,$(1)))
routed_netlist = $(PNR_DIR)/$(1)/results/asap7/$(1)/base/6_final.v
routed_stages = $(firstword $(wildcard $(PNR_DIR)/$(1)/synth/stages) -)

equiv-synth: $(foreach unit,$(EQUIV_UNITS),$(BUILD)/equiv/synth/$(unit).status)
	@cat $^
	@! grep -q -v '^PASS' $^

equiv: $(foreach unit,$(UNITS),$(BUILD)/equiv/routed/$(unit).status)
	@[ -n "$(strip $(UNITS))" ] || { echo "equiv: no units named in UNITS"; exit 1; }
	@cat $^
	@! grep -q -v '^PASS' $^

$(BUILD)/equiv/synth/%.status: FORCE
	@mkdir -p $(@D)/$*
	@module=$(call equiv_module,$*); boxes="$(addprefix -b,$(EQUIV_BOXES_$*))"; \
	if ! $(call SYNTH,$$module,$(@D)/$*/synth,rtl/lpm.f syn/macros.f,$(EQUIV_PARAMS_$*) -yrtl $$boxes) \
	    > $(@D)/$*/synth.log 2>&1; then \
	  echo "FAIL $* synthesized: synthesis failed, see $(@D)/$*/synth.log"; \
	elif $(call EQUIV,$$module,$(@D)/$*/synth/$$module.v,$(@D)/$*/synth/stages,$(@D)/$*/proof,$(EQUIV_PARAMS_$*) \
	    $$boxes) > $(@D)/$*.log 2>&1; then \
	  echo "PASS $* synthesized: $$(tail -n 1 $(@D)/$*.log)"; \
	else \
	  echo "FAIL $* synthesized: $$(tail -n 1 $(@D)/$*.log)"; \
	fi > $@

$(BUILD)/equiv/routed/%.status: FORCE
	@mkdir -p $(@D)
	@if [ ! -f $(call routed_netlist,$*) ]; then \
	  echo "FAIL $* routed: no netlist $(call routed_netlist,$*)"; \
	elif $(call EQUIV,$(call equiv_module,$*),$(call routed_netlist,$*),$(call routed_stages,$*),$(@D)/$*, \
	    $(call equiv_params,$*)) > $(@D)/$*.log 2>&1; then \
	  echo "PASS $* routed: $$(tail -n 1 $(@D)/$*.log)"; \
	else \
	  echo "FAIL $* routed: $$(tail -n 1 $(@D)/$*.log)"; \
	fi > $@
