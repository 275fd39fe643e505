include tools/tools.mk

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all

BUILD ?= build
JOBS ?= $(shell nproc)
SEEDS ?= 1 2
TEST_TIMEOUT ?= 1200
MAKEFLAGS += --jobs=$(JOBS) --output-sync=target --no-print-directory

# slow-corner libraries, macros last
ASAP7_LIB := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SLOW_LIBS := $(addprefix $(ASAP7_LIB)/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  fakeram7_2048x39.lib fakeram7_256x256.lib fakeregfile_128x64.lib)
MACRO_MODELS := $(wildcard dv/models/*.sv)

# file lists
list_files = $(foreach word,$(shell sed -e 's://.*::' -e 's/^[[:space:]]*-f[[:space:]]\{1,\}/@/' \
  -e '/^[[:space:]]*[+-]/d' -e '/^[[:space:]]*$$/d' $(1)),$(if $(filter @%,$(word)),$(call \
  list_files,$(patsubst @%,%,$(word))),$(word)))
list_modules = $(shell sed -n 's/^module \([A-Za-z0-9_]*\).*/\1/p' $(filter %.sv %.v,$(1)))
has_top = $(filter rtl/pnj_lpm.sv,$(call list_files,$(1)))
list_tops = $(if $(call has_top,$(1)),pnj_lpm,$(call list_modules,$(call list_files,$(1))))
macro_tops = $(if $(call has_top,rtl/lpm.f),pnj_lpm,pnj_ram_sp pnj_rf_1r1w)

.PHONY: all check-tools lint test test-long elab formal model mutants figures figures-full host-fill alloc-fill coverage synth-stage synth-units synth FORCE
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
	@if $(LINT_VERILATOR) $(addprefix -f ,$(call lint_lists,$*)) $(addprefix -v ,$(call build_models,$*)) \
	    --top-module $(notdir $*) > $@ 2>&1 && \
	  $(LINT_SLANG) $(addprefix -f ,$(call lint_lists,$*)) $(addprefix -v ,$(call build_models,$*)) \
	    --top $(notdir $*) >> $@ 2>&1; then \
	  echo "lint $*: clean"; \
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
LONG_FIRST := tb/acl_table_full tb/acl_random_scan tb/root_chunk_full tb/acl_rules tb/reset_random_point_tables \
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
log=$(BUILD)/test/$(1)/$(2)-$(3).log; rc=0; start=$$SECONDS; \
timeout $(TEST_TIMEOUT) $(4) > $$log 2> $$log.err || rc=$$?; time="$$((SECONDS - start)) s"; \
last=$$(grep -v -e '^- .*: Verilog \$$finish$$' $$log | tail -n 1 || true); \
if [ $$rc -eq 0 ] && [ "$$last" = "TEST PASSED" ]; then echo "PASS $(1) $(2) seed $(3) in $$time"; \
elif [ $$rc -eq 124 ]; then echo "FAIL $(1) $(2) seed $(3): time-out after $(TEST_TIMEOUT) s"; \
else echo "FAIL $(1) $(2) seed $(3) in $$time: exit $$rc, last line '$$last', see $$log and $$log.err"; fi
endef

# make passes over a run whose build is still going and starts every other ready job first, so the
# slowest runs of the team simulator fill the first builds and the rest waits for both
test: $(foreach test,$(LONG_FIRST),$(filter %/$(call test_folder,$(test))/verilator/build.status,$(BUILD_STATUS))) \
  $(filter $(foreach test,$(LONG_FIRST),%/$(test)/$(SIM_NAME).status),$(TEST_STATUS)) .WAIT \
  $(filter $(foreach test,$(LONG_FIRST),%/$(test)/verilator.status),$(TEST_STATUS)) $(BUILD_STATUS) $(TEST_STATUS)
	@passed=0; failed=0; \
	while read -r verdict name rest; do \
	  known=$$(grep -s -m 1 "^$$name[[:space:]]" $(KNOWN_FAILURES) || true); \
	  if [ "$$verdict" = BUILT ]; then \
	    echo "BUILT $$name $$rest"; \
	  elif [ "$$verdict" = PASS ]; then \
	    passed=$$((passed + 1)); echo "PASS $$name $$rest$${known:+ (listed as a known failure)}"; \
	  elif [ -n "$$known" ]; then \
	    echo "KNOWN FAILURE $$name $$rest"; echo "  reason: $${known#$$name}"; \
	  else \
	    failed=$$((failed + 1)); echo "FAIL $$name $$rest"; \
	  fi; \
	done < <(grep -h -s '^BUILT' $(BUILD_STATUS) /dev/null || true; cat /dev/null $(TEST_STATUS)); \
	if [ -z "$(strip $(TESTS))" ]; then echo "no tests found"; failed=1; fi; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# the long random and load cases at the counts of dv/tb/long.txt, outside CI, with the build of make test
LONG_TIMEOUT ?= 7200

test-long:
	@$(MAKE) test BUILD=$(BUILD)/long VERILATOR_BUILDS=$(BUILD)/test TEST_LIST=long.txt \
	  TESTS="$(call folder_tests,tb,long.txt)" TEST_TIMEOUT=$(LONG_TIMEOUT)

# one verilator build a folder; a build that fails is reported by every test of the folder
$(VERILATOR_BUILDS)/%/verilator/build.status: FORCE
	@mkdir -p $(@D)
	@start=$$SECONDS; \
	if $(VERILATOR_TEST) $(call coverage_build,$*) -f dv/$*/tb.f $(call c_sources,$*) -Mdir $(@D) \
	    > $(@D)/build.log 2>&1; then \
	  echo "BUILT $* verilator in $$((SECONDS - start)) s"; \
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
$(BUILD)/test/%/verilator.status: $$(foreach seed,$$(SEEDS),$$(@D)/verilator-$$(seed).run)
	@cat $^ > $@

$(BUILD)/test/%/$(SIM_NAME).status: $$(foreach seed,$$(SEEDS),$$(@D)/$(SIM_NAME)-$$(seed).run)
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
FIGURE_CASES := latency rate_share rate_burst memstats alloc_fill ecmp_groups slots_worst_shape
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

# long runs outside CI: both rate runs over 200,000 cycles in the test configuration, and memory per
# prefix of the nine IPv4 cases loaded through the command port in the default configuration
FULL_SIMULATOR ?= $(SIM_NAME)
FULL_TIMEOUT ?= 43200
FULL_CYCLES ?= 200000
FULL_COUNT ?= 262144
FULL_CASES ?= constant_one_sided constant_constant_step constant_random_step concentrated_one_sided \
  concentrated_constant_step concentrated_random_step random_one_sided random_constant_step random_random_step
FULL_RUNS := rate_share rate_burst $(addprefix memstats_,$(FULL_CASES))
full_args = $(if $(filter rate_%,$(1)),+test=$(1) +pattern=$(patsubst rate_%,%,$(1)) +cycles=$(FULL_CYCLES) \
  +max_cycles=0 +no_mid_reset,+test=memstats +case=$(patsubst memstats_%,%,$(1)) +count=$(FULL_COUNT) +max_cycles=0)
full_default = $(filter memstats_%,$(1))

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

# two verilator builds, the test configuration and the default one
$(BUILD)/test/full/verilator-%/build.status: FORCE
	@mkdir -p $(@D)
	@if $(VERILATOR_TEST) -GReduced=$(if $(filter default,$*),0,1) -f dv/tb/tb.f $(call c_sources,tb) -Mdir $(@D) \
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
COVER_POINTS := rsp_backpressure cpl_backpressure req_stall lookups_outstanding_152 recirculated_lookup \
  recirc_in_update commit_between_lookups delete_removes_node reset_in_traffic \
  $(addprefix status_,OK MALFORMED NOT_FOUND NO_MEMORY TABLE_FULL IN_USE PARITY UNSUPPORTED) \
  $(addprefix malformed_reason_,1 2 3 4 5 6 7 8) \
  $(addprefix lookup_parity_,vrf root wide_node compact_node result ecmp host acl) \
  $(addprefix reset_during_,route_add route_delete host_add host_delete ecmp_write acl_write acl_delete) \
  $(addprefix ecmp_,inflight_old inflight_new inflight_empty mix_visible count_1 count_64 member_first \
    member_last every_member_of_64 unwritten_miss empty_miss hit_after_write write_after_no_memory) \
  $(addprefix host_,hit_way0 hit_way1 hit_stash two_move_chain lookup_during_move stash_delete)
COVERAGE_TESTS = $(foreach test,$(TESTS),$(if $(filter $(call test_folder,$(test)),$(COVERAGE_FOLDERS)),$(test)))
COVERAGE_RUNS = $(foreach test,$(COVERAGE_TESTS),$(foreach seed,$(SEEDS),$(BUILD)/test/$(test)/verilator-$(seed)))

coverage: $(foreach test,$(COVERAGE_TESTS),$(BUILD)/test/$(test)/verilator.status)
	@mkdir -p $(BUILD)/coverage
	@data=; for run in $(COVERAGE_RUNS); do \
	  if [ -s $$run.dat ]; then data="$$data $$run.dat"; else echo "coverage: no data from $$run"; fi; \
	done; \
	[ -n "$$data" ] || { echo "coverage: no run wrote coverage data"; exit 1; }; \
	verilator_coverage --write $(BUILD)/coverage/merged.dat $$data > $(BUILD)/coverage/merge.log 2>&1; \
	verilator_coverage --annotate $(BUILD)/coverage/annotated $(BUILD)/coverage/merged.dat \
	  >> $(BUILD)/coverage/merge.log 2>&1; \
	perl dv/coverage.pl $(BUILD)/coverage/merged.dat $(COVERAGE_WAIVERS) $(COVERAGE_LIMIT) "$(COVER_POINTS)" \
	  $(addsuffix .log,$(COVERAGE_RUNS)) | tee $(BUILD)/coverage/summary.txt

# elaboration: no latch, loop, undriven or multiply driven net
ELAB_RUNS := $(foreach top,$(call list_tops,rtl/lpm.f),lpm/$(top)) $(foreach top,$(call macro_tops),macros/$(top))

elab: $(addprefix $(BUILD)/elab/,$(addsuffix .log,$(ELAB_RUNS)))
	@echo "elab: $(words $^) tops clean"

$(BUILD)/elab/%.log: FORCE
	@mkdir -p $(@D)
	@if $(call ELAB,$(notdir $*),$(call lint_lists,$*),$(call build_models,$*)) > $@ 2>&1; then \
	  echo "elab $*: clean"; \
	else \
	  cat $@; echo "elab $*: FAILED"; exit 1; \
	fi

# formal proofs: a folder of dv/formal is one proof, or one per task of its .sby file. The
# scheduler and reorder proofs read a package with 2-bit sequence numbers, written here.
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

$(BUILD)/formal/%.status: $(BUILD)/formal/pnj_pkg.sv FORCE
	@mkdir -p $(@D)
	@name=$(call formal_name,$*); task=$(call formal_task,$*); \
	mode=$(call formal_option,$(call formal_name,$*),$(call formal_task,$*),mode); \
	depth=$(call formal_option,$(call formal_name,$*),$(call formal_task,$*),depth); \
	engine=$(call formal_option,$(call formal_name,$*),$(call formal_task,$*),abc); \
	case "$$mode/$$engine" in prove/pdr) how="unbounded (PDR)";; prove/*) how="depth $$depth (k-induction)";; \
	  *) how="depth $$depth (bounded)";; esac; \
	sed 's|@BUILD@|$(BUILD)|' dv/formal/$$name/$$name.sby > $(BUILD)/formal/$*.sby; \
	start=$$SECONDS; rc=0; \
	timeout $(FORMAL_TIMEOUT) sby -f -d $(BUILD)/formal/$*.work $(BUILD)/formal/$*.sby $$task \
	  > $(BUILD)/formal/$*.log 2>&1 || rc=$$?; time="$$((SECONDS - start)) s"; \
	if [ $$rc -eq 0 ] && grep -q 'DONE (PASS' $(BUILD)/formal/$*.log; then echo "PASS $* $$how in $$time"; \
	elif [ $$rc -eq 124 ]; then echo "FAIL $*: time-out after $(FORMAL_TIMEOUT) s, see $(BUILD)/formal/$*.log"; \
	else echo "FAIL $* in $$time: $$(grep -o 'DONE ([A-Z]*' $(BUILD)/formal/$*.log | tail -n 1 \
	  | sed 's/DONE (//;s/^$$/no result/'), see $(BUILD)/formal/$*.log"; fi > $@

# murphi models, outside CI; the models' own script checks each model and its variants
model:
	@sh dv/murphi/run.sh $(BUILD)/model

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

$(BUILD)/mutants/%.status: FORCE
	@mkdir -p $(@D)
	@dv/mutants/run $* $(BUILD)/mutants/$* $(MUTANT_SIMULATOR) $(MUTANT_TIMEOUT) > $@

# synthesis at the slow corner; modules that the shipped list lacks are taken from rtl/NAME.sv
define synthesize
if ! grep -q -s "^module $(1)\b" $(call list_files,rtl/lpm.f) rtl/$(1).sv; then \
  echo "synthesis of $(1): no such module in rtl"; exit 1; \
fi; \
mkdir -p $(BUILD)/synth/$(1); \
if ! $(call SYNTH,$(1),$(BUILD)/synth/$(1),rtl/lpm.f syn/macros.f \
    $(if $(filter rtl/$(1).sv,$(call list_files,rtl/lpm.f)),,rtl/$(1).sv),$(2) -yrtl) > $(BUILD)/synth/$(1).log 2>&1; then \
  tail -n 30 $(BUILD)/synth/$(1).log; echo "synthesis of $(1): FAILED"; exit 1; \
fi; \
report=$$(grep '^worst setup slack' $(BUILD)/synth/$(1).log || true); \
slack=$$(sed -n 's/^worst setup slack \(-*[0-9.]*\) ps .*/\1/p' <<< "$$report"); \
[ -n "$$slack" ] || { echo "synthesis of $(1): no slack in $(BUILD)/synth/$(1).log"; exit 1; }; \
echo "synthesis of $(strip $(1) $(2)) at 575 MHz: $$report"; \
awk -v s="$$slack" 'BEGIN { exit !(s >= 0) }' || { echo "synthesis of $(1): negative slack"; exit 1; }
endef

$(BUILD)/synth/pnj_trie_stage.log: SYNTH_PARAMS := -GStage=1

synth-stage: $(BUILD)/synth/pnj_trie_stage.log $(BUILD)/synth/pnj_trie_root.log

# units of the lookup path outside the trie, each alone
synth-units: $(BUILD)/synth/pnj_sched.log $(BUILD)/synth/pnj_nexthop.log

# the whole block at full size, then its macros per RAM
synth: $(BUILD)/synth/pnj_lpm.log
	@python3 syn/macro_table.py $(BUILD)/synth/pnj_lpm/pnj_lpm.v $(SLOW_LIBS) | tee $(BUILD)/synth/pnj_lpm/macros.txt

$(BUILD)/synth/%.log: FORCE
	@$(call synthesize,$*,$(SYNTH_PARAMS))
