# ============================================================================
# Makefile : Lint, tests, elaboration, models and synthesis
# ============================================================================

SHELL       := bash
.SHELLFLAGS := -eu -o pipefail -c
.SUFFIXES:
.SECONDEXPANSION:

BUILD        ?= build
VARIANTS     ?= aw_attn_b16 aw_attn_i8 aw_attn_f8
RTL_LISTS    ?= rtl
MACRO_MODELS := rtl/lib/macros/
WAIVERS      := rtl/lint/waivers.vlt
REGS_VH      := rtl/include/aw_regs.vh
REGS_HEADER  := sw/aw_attn_regs.h
SDC          := syn/aw_attn.sdc
KNOWN_FAIL   := dv/tests/known_failing.txt
KNOWN_CHECKS := coverage
MODELS       ?= $(wildcard dv/murphi/*.m)
JOBS         ?= $(shell nproc)
TEST_TIMEOUT ?= 1200
PYTHON       ?= python3

include tools/tools.mk

.PHONY: all lint test long elab model formal synth synth-unit gls mutants coverage clean regs FORCE
all: lint test elab

# ---- Test list ----
# Each line of dv/tests.mk reads:
#   $(call test, name, file list, top, seed, simulator, plusargs, random start)
# The simulator is sim, verilator or both. Random start names the modules
# that the simulator starts from random two-state values (Verilator always
# does). A line that calls long_test instead of test takes the same fields
# and runs only with make long.
define test_template
ifneq ($$(findstring .,$(1)),)
  $$(error test $(1): a name holds no dot)
endif
ifneq ($$(filter $(1),$$(TEST_NAMES)),)
  $$(error test $(1) is defined twice)
endif
ifeq ($$(filter $(5),sim verilator both),)
  $$(error test $(1): simulator '$(5)' is not sim, verilator or both)
endif
TEST_NAMES   += $(1)
$(8)         += $(if $(filter sim both,$(5)),$(1).sim) $(if $(filter verilator both,$(5)),$(1).vl)
ALL_RUNS     += $(if $(filter sim both,$(5)),$(1).sim) $(if $(filter verilator both,$(5)),$(1).vl)
$(1).list    := $(2)
$(1).top     := $(3)
$(1).seed    := $(4)
$(1).args    := $(6)
$(1).random  := $(7)
$(1).vl_key  := $(subst /,_,$(basename $(2)))__$(3)
VL_KEYS      += $$($(1).vl_key)
vl.$$($(1).vl_key).list := $(2)
vl.$$($(1).vl_key).top  := $(3)
endef

test = $(eval $(call test_template,$(strip $(1)),$(strip $(2)),$(strip $(3)),$(strip $(4)),$(strip $(5)),$(strip $(6)),$(strip $(7)),TEST_RUNS))
long_test = $(eval $(call test_template,$(strip $(1)),$(strip $(2)),$(strip $(3)),$(strip $(4)),$(strip $(5)),$(strip $(6)),$(strip $(7)),LONG_TESTS))

TEST_NAMES :=
TEST_RUNS  :=
LONG_TESTS :=
ALL_RUNS   :=
VL_KEYS    :=
include dv/tests.mk

# ---- NumPy cross-check of the model ----
# The cases in dv/tests/cases are written by the model's dump program.
TEST_RUNS += model_crosscheck.py
ALL_RUNS  += model_crosscheck.py

$(BUILD)/test/model_crosscheck.py/result: FORCE
	@mkdir -p $(@D)
	@echo "run    model_crosscheck.py"
	@rc=0; $(PYTHON) dv/scripts/crosscheck.py > $(@D)/log 2>&1 || rc=$$?; \
	if [ $$rc = 0 ] && tail -n 1 $(@D)/log | grep -Eq '^[0-9]+ passed, 0 failed$$'; then \
	  echo PASS > $(@D)/result; else echo FAIL > $(@D)/result; fi

# ---- Lint ----
lint: $(VARIANTS:%=lint-verilator-%) $(VARIANTS:%=lint-slang-%) lint-regs

lint-verilator-%: FORCE
	@test -f $(RTL_LISTS)/$*.f || { echo "missing file list $(RTL_LISTS)/$*.f"; exit 1; }
	$(call vl_lint,$(RTL_LISTS)/$*.f,$*,$(WAIVERS))

lint-slang-%: FORCE
	@test -f $(RTL_LISTS)/$*.f || { echo "missing file list $(RTL_LISTS)/$*.f"; exit 1; }
	$(call slang_lint,$(RTL_LISTS)/$*.f,$*)

lint-regs: FORCE
	@mkdir -p $(BUILD)/sw
	$(PYTHON) sw/gen_regs_header.py $(REGS_VH) -o $(BUILD)/sw/aw_attn_regs.h
	diff -u $(REGS_HEADER) $(BUILD)/sw/aw_attn_regs.h

regs:
	$(PYTHON) sw/gen_regs_header.py $(REGS_VH) -o $(REGS_HEADER)

# ---- Elaboration ----
elab: $(VARIANTS:%=elab-%)

elab-%: FORCE
	@test -f $(RTL_LISTS)/$*.f || { echo "missing file list $(RTL_LISTS)/$*.f"; exit 1; }
	@mkdir -p $(BUILD)/elab
	$(call elab_run,$(RTL_LISTS)/$*.f,$*,$(BUILD)/elab/$*.json)

# ---- Known failing list ----
# Shell functions shared by the test, coverage and gate-level rules.
# known_reason prints the reason listed for a run or a check and fails when
# none is listed. A line may name the run (one_page.vl) or the test, which
# covers both simulators. known_check reports every line that has no reason or names no
# test or check, and then fails.
KNOWN_FUNCTIONS = \
  known_lines() { sed -e 's/\#.*//' -e '/^[[:space:]]*$$/d' $(KNOWN_FAIL); }; \
  known_reason() { known_lines | awk -v run="$$1" '{ split(run, part, "."); \
    if (!found && ($$1 == run || $$1 == part[1])) { found = 1; $$1 = ""; sub(/^ /, ""); print } } \
    END { exit !found }'; }; \
  known_check() { local bad=0 name reason; \
    while read -r name reason; do \
      if [ -z "$$reason" ]; then echo "$(KNOWN_FAIL): $$name has no reason"; bad=1; fi; \
      case " $(TEST_NAMES) $(ALL_RUNS) $(KNOWN_CHECKS) " in *" $$name "*) ;; \
        *) echo "$(KNOWN_FAIL): $$name is no test"; bad=1;; esac; \
    done < <(known_lines); return $$bad; }

# ---- Goal order ----
# The goals of a make call without -j run one after another. Where test
# runs ahead of coverage or mutants in such a call, as in CI, those two take
# test's runs instead of repeating them. Verilator then builds test's runs
# with coverage on.
goals_after = $(if $(2),$(if $(filter $(1),$(firstword $(2))),$(wordlist 2,$(words $(2)),$(2)),$(call goals_after,$(1),$(wordlist 2,$(words $(2)),$(2)))))
AFTER_TEST   := $(if $(filter -j%,$(MAKEFLAGS)),,$(call goals_after,test,$(MAKECMDGOALS)))
COVER_REUSE  := $(if $(filter coverage,$(AFTER_TEST)),1)
MUTANT_REUSE := $(if $(filter mutants,$(AFTER_TEST)),1)
ifeq ($(COVER_REUSE),1)
  VL_COVERAGE := 1
endif

# ---- Tests ----
# Every run writes PASS or FAIL into its result file and its wall time in
# seconds beside it, and every Verilator build writes its wall time into its
# own folder. A run that cannot build or start leaves no result, and counts
# as failed. The top-level Verilator builds take longest, so they start
# first.
TOP_BENCH    := tb_aw_attn
TOP_VL_KEYS   = $(sort $(foreach run,$(filter %.vl,$(TEST_RUNS)),$(if $(filter $(TOP_BENCH),$($(run:%.vl=%).top)),$($(run:%.vl=%).vl_key))))
VL_FIRST     ?= $(TOP_VL_KEYS)

test:
	@test -n "$(strip $(TEST_RUNS))" || { echo "dv/tests.mk defines no test"; exit 1; }
	@rm -rf $(BUILD)/test
	@$(MAKE) --no-print-directory -k $(if $(filter -j%,$(MAKEFLAGS)),,-j$(JOBS)) -O \
	    VL_COVERAGE=$(VL_COVERAGE) $(VL_FIRST:%=$(BUILD)/vl/%/sim) \
	    $(TEST_RUNS:%=$(BUILD)/test/%/result) || true
	@passed=0; failed=0; blocking=0; $(KNOWN_FUNCTIONS); \
	known_check || blocking=1; \
	for run in $(TEST_RUNS); do \
	  result=$$(cat $(BUILD)/test/$$run/result 2>/dev/null || echo FAIL); \
	  reason=$$(known_reason $$run) || true; \
	  if [ "$$result" = PASS ]; then \
	    passed=$$((passed + 1)); \
	    printf 'PASS   %s%s\n' "$$run" "$${reason:+ (listed as known failing)}"; \
	  else \
	    failed=$$((failed + 1)); \
	    if [ -n "$$reason" ]; then printf 'KNOWN  %s: %s\n' "$$run" "$$reason"; \
	    else printf 'FAIL   %s, see %s\n' "$$run" "$(BUILD)/test/$$run/log"; blocking=1; fi; \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	exit $$blocking

# Long runs, in a build folder of their own with a longer timeout. The
# simulator runs of two_level_full take longest and start first, ahead of
# the Verilator builds, in the order of dv/tests.mk. LONG_ONLY keeps only
# the long runs whose names begin with its value (LONG_ONLY=soak).
LONG_TIMEOUT ?= 14400
LONG_ONLY    ?=
LONG_RUNS     = $(if $(LONG_ONLY),$(filter $(LONG_ONLY:%=%%),$(LONG_TESTS)),$(LONG_TESTS))

long:
	@test -n "$(strip $(LONG_RUNS))" || { echo "dv/tests.mk defines no long test$(if $(LONG_ONLY), whose name begins with $(LONG_ONLY))"; exit 1; }
	@$(MAKE) --no-print-directory BUILD=$(BUILD)/long TEST_TIMEOUT=$(LONG_TIMEOUT) \
	    TEST_RUNS='$(LONG_RUNS)' VL_FIRST= test

# A run's log keeps its first LOG_HEAD_BYTES and its last LOG_TAIL_BYTES,
# with a marker line between them. A checker that fires in every cycle of
# a hung run can otherwise write gigabytes before the watchdog ends it.
LOG_HEAD_BYTES ?= 33554432
LOG_TAIL_BYTES ?= 1048576
log_cap = { head -c $(LOG_HEAD_BYTES); tail -c $(LOG_TAIL_BYTES) | sed '1i --- log cut here ---'; }

# Simulator runs
$(BUILD)/test/%.sim/result: FORCE
	@mkdir -p $(@D)
	@echo "run    $*.sim"
	@start=$$(date +%s); rc=0; timeout $(TEST_TIMEOUT) \
	    $(call sim_run,$($*.list),$($*.top),$($*.seed),$($*.args),$($*.random)) \
	    2>&1 | $(log_cap) > $(@D)/log || rc=$$?; \
	echo $$(( $$(date +%s) - start )) > $(@D)/seconds; \
	$(call judge,$(@D),$$rc)

# Verilator runs, one build for each file list and top
$(BUILD)/test/%.vl/result: $(BUILD)/vl/$$($$*.vl_key)/sim FORCE
	@mkdir -p $(@D)
	@echo "run    $*.vl"
	@start=$$(date +%s); rc=0; timeout $(TEST_TIMEOUT) \
	    $(call vl_run,$(BUILD)/vl/$($*.vl_key),$($*.seed),$($*.args),$(@D)) \
	    2>&1 | $(log_cap) > $(@D)/log || rc=$$?; \
	echo $$(( $$(date +%s) - start )) > $(@D)/seconds; \
	$(call judge,$(@D),$$rc)

$(BUILD)/vl/%/sim: FORCE
	@mkdir -p $(@D)
	@echo "build  $(vl.$*.list) $(vl.$*.top)"
	@start=$$(date +%s); \
	$(call vl_build,$(vl.$*.list),$(vl.$*.top),$(@D)) > $(@D)/build.log 2>&1 || \
	    { tail -n 30 $(@D)/build.log; rm -f $@; exit 1; }; \
	echo $$(( $$(date +%s) - start )) > $(@D)/seconds

# folder, exit code
judge = if [ "$(2)" = 0 ] && grep -q 'TEST PASSED' $(1)/log && \
    ! grep -Eq '$(SIM_FAIL_PATTERN)' $(1)/log; then echo PASS > $(1)/result; \
    else echo FAIL > $(1)/result; fi

# ---- Coverage ----
# Every Verilator run of dv/tests.mk, built with coverage on. After test in
# the same make call the runs of test are merged. Alone, the target runs
# them again in a build folder of its own. Only runs that pass are merged,
# and each must leave a coverage file. A failed run fails the target unless
# it is known failing. A shortfall passes only while the known failing list
# holds a coverage line.
COVER_BUILD      = $(BUILD)/coverage
COVER_RUNS       = $(filter %.vl,$(TEST_RUNS))
COVER_RUN_BUILD  = $(if $(COVER_REUSE),$(BUILD),$(COVER_BUILD))
COVER_EXCLUSIONS := dv/coverage/exclusions.txt
COVER_POINTS     := dv/coverage/cover_points.txt
VL_COVER_TOOL    ?= verilator_coverage

coverage: FORCE
	@test -n "$(strip $(COVER_RUNS))" || { echo "dv/tests.mk defines no Verilator test"; exit 1; }
	@rm -rf $(COVER_BUILD)/merged.dat $(COVER_BUILD)/report.txt
ifneq ($(COVER_REUSE),1)
	@rm -rf $(COVER_BUILD)/test
	@$(MAKE) --no-print-directory -k $(if $(filter -j%,$(MAKEFLAGS)),,-j$(JOBS)) -O \
	    BUILD=$(COVER_BUILD) VL_COVERAGE=1 \
	    $(TOP_VL_KEYS:%=$(COVER_BUILD)/vl/%/sim) $(COVER_RUNS:%=$(COVER_BUILD)/test/%/result) || true
endif
	@mkdir -p $(COVER_BUILD); $(KNOWN_FUNCTIONS); \
	files=(); failed=(); broken=0; \
	for run in $(COVER_RUNS); do \
	  folder=$(COVER_RUN_BUILD)/test/$$run; \
	  if [ "$$(cat $$folder/result 2>/dev/null)" != PASS ]; then \
	    failed+=($$run); \
	    known_reason $$run > /dev/null || \
	      { echo "coverage: $$run failed and is not known failing, see $$folder/log"; broken=1; }; \
	    continue; \
	  fi; \
	  if [ ! -s $$folder/coverage.dat ]; then echo "coverage: $$run left no coverage file"; broken=1; fi; \
	  files+=($$folder/coverage.dat); \
	done; \
	[ $${#failed[@]} = 0 ] || echo "coverage: not merged, because the run failed: $${failed[*]}"; \
	[ $$broken = 0 ] && [ $${#files[@]} -gt 0 ] || { echo "FAIL   coverage"; exit 1; }; \
	$(VL_COVER_TOOL) --write $(COVER_BUILD)/merged.dat "$${files[@]}" > $(COVER_BUILD)/merge.log 2>&1 || \
	    { cat $(COVER_BUILD)/merge.log; echo "FAIL   coverage, the merge did not run"; exit 1; }; \
	rc=0; $(PYTHON) dv/coverage/report.py $(COVER_BUILD)/merged.dat --exclusions $(COVER_EXCLUSIONS) \
	    --points $(COVER_POINTS) --report $(COVER_BUILD)/report.txt \
	    --runs $$(for file in "$${files[@]}"; do basename $$(dirname $$file); done) || rc=$$?; \
	reason=$$(known_reason coverage) || true; \
	echo "report $(COVER_BUILD)/report.txt"; \
	if [ $$rc = 0 ]; then echo "PASS   coverage$${reason:+ (listed as known failing)}"; \
	elif [ $$rc = 1 ] && [ -n "$$reason" ]; then echo "KNOWN  coverage: $$reason"; \
	else echo "FAIL   coverage"; exit 1; fi

# ---- Mutants ----
# Every row of the mutant table whose unit is enabled runs its test on a
# copy of rtl/ that holds the row's change. The copy stands in a root of
# its own beside links to the rest of the tree, so the file lists and the
# test rules above serve unchanged. A kill is a failure by the test's own
# checks, never a build error or a run stopped by MUTANT_TIMEOUT. Each test
# also runs on an unchanged copy, except after test in the same make call,
# where that test's own run and time are judged instead.
MUTANT_TABLE   := dv/mutants/mutants.tsv
MUTANT_UNITS   := dv/mutants/enabled.txt
MUTANT_OUT     := $(abspath $(BUILD))/mutants/run
MUTANT_TIMEOUT ?= 600

mutants: FORCE
	@rm -rf $(MUTANT_OUT)
	@$(PYTHON) dv/mutants/run.py prepare $(MUTANT_TABLE) $(MUTANT_UNITS) $(MUTANT_OUT)
	@runs=$$(cat $(MUTANT_OUT)/runs); [ -z "$$runs" ] || \
	  $(MAKE) --no-print-directory -k $(if $(filter -j%,$(MAKEFLAGS)),,-j$(JOBS)) -O \
	      MUTANT_REUSE=$(MUTANT_REUSE) $$runs || true
	@$(PYTHON) dv/mutants/run.py report $(MUTANT_TABLE) $(MUTANT_UNITS) $(MUTANT_OUT)

# One row: its test on the copy, then the verdict
$(MUTANT_OUT)/%/verdict: FORCE
	@echo "mutant $*"
	@start=$$(date +%s); run=$$(cat $(@D)/run); taken=$(BUILD)/test/$$run; \
	if [ "$(MUTANT_REUSE)" = 1 ] && [[ $* == base-* ]] && [ -f $$taken/result ] && [ -f $$taken/seconds ]; then \
	  mkdir -p $(@D)/build/test/$$run; cp $$taken/result $$taken/log $(@D)/build/test/$$run/; \
	  seconds=$$(cat $$taken/seconds); \
	else \
	  $(MAKE) --no-print-directory -C $(@D)/root BUILD=$(@D)/build TEST_TIMEOUT=$(MUTANT_TIMEOUT) \
	      $(@D)/build/test/$$run/result > $(@D)/make.log 2>&1 || true; \
	  seconds=$$(( $$(date +%s) - start )); \
	fi; \
	$(PYTHON) dv/mutants/run.py judge $(@D) $$seconds $(MUTANT_TIMEOUT)

# ---- Murphi models ----
# Each model is translated, compiled and checked in a folder of its own. A
# step that fails, a check that runs past MODEL_TIMEOUT or a log without the
# pass line fails that model, and the target fails once all have run.
model: FORCE
	@test -n "$(strip $(MODELS))" || { echo "no model in dv/murphi"; exit 1; }
	@failed=0; \
	for model in $(MODELS); do \
	  out=$(BUILD)/model/$$(basename $$model .m); rm -rf $$out; mkdir -p $$out; \
	  echo "model  $$model"; \
	  start=$$(date +%s); rc=0; \
	  ( $(call model_run,$$model,$$out) ) > $$out/log 2>&1 || rc=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  states=$$(sed -n $(MODEL_STATES) $$out/log | tail -n 1); \
	  if [ $$rc = 0 ] && grep -q '$(MODEL_PASS)' $$out/log && [ -n "$$states" ]; then \
	    echo "PASS   $$model, $$states states, $$seconds s"; \
	  else \
	    echo "FAIL   $$model, exit code $$rc, see $$out/log"; failed=1; \
	  fi; \
	done; \
	exit $$failed

# ---- Formal proofs ----
# Every task of every .sby file in dv/formal is one run. A run passes only
# when SymbiYosys ends with PASS; FAIL, UNKNOWN, ERROR and TIMEOUT fail.
SBY            ?= sby
FORMAL_DIR     ?= dv/formal
FORMAL_TIMEOUT ?= 1260
FORMAL_PROOFS  ?= $(basename $(notdir $(wildcard $(FORMAL_DIR)/*.sby)))
FORMAL_OUT      = $(abspath $(BUILD))/formal

formal:
	@test -n "$(strip $(FORMAL_PROOFS))" || { echo "no proof in $(FORMAL_DIR)"; exit 1; }
	@runs=$$(for proof in $(FORMAL_PROOFS); do \
	  for task in $$(cd $(FORMAL_DIR) && $(SBY) --dumptasks $$proof.sby); do echo $$proof.$$task; done; done); \
	test -n "$$runs" || { echo "no task in $(FORMAL_DIR)"; exit 1; }; \
	mkdir -p $(FORMAL_OUT); \
	$(MAKE) --no-print-directory -k $(if $(filter -j%,$(MAKEFLAGS)),,-j$(JOBS)) -O \
	    $$(for run in $$runs; do echo $(FORMAL_OUT)/$$run/result; done) || true; \
	failed=0; \
	for run in $$runs; do \
	  result=$$(cat $(FORMAL_OUT)/$$run/result 2>/dev/null || echo "ERROR no result"); \
	  printf '%-28s %s\n' "$$run" "$$result"; \
	  case "$$result" in PASS*) ;; *) failed=1;; esac; \
	done; \
	exit $$failed

# One task: status word and the wall time in seconds
$(FORMAL_OUT)/%/result: FORCE
	@rm -f $@; proof=$(basename $*); task=$(patsubst .%,%,$(suffix $*)); \
	echo "prove  $$proof $$task"; \
	start=$$(date +%s); rc=0; \
	( cd $(FORMAL_DIR) && timeout $(FORMAL_TIMEOUT) $(SBY) -f $$proof.sby -d $(FORMAL_OUT)/$*.run $$task ) \
	    > $(FORMAL_OUT)/$*.log 2>&1 || rc=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	status=$$(cut -d' ' -f1 $(FORMAL_OUT)/$*.run/status 2>/dev/null || echo ERROR); \
	if [ $$rc -ne 0 ] && [ "$$status" = PASS ]; then status=ERROR; fi; \
	if [ $$rc -eq 124 ]; then status=TIMEOUT; fi; \
	mkdir -p $(@D); echo "$$status $${seconds}s" > $@

# ---- Synthesis ----
synth: $(VARIANTS:%=synth-%)

synth-%: FORCE
	@test -f $(RTL_LISTS)/$*.f || { echo "missing file list $(RTL_LISTS)/$*.f"; exit 1; }
	@test -n "$${FLOW_HOME:-}" || { echo "FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(BUILD)/synth/$*
	grep -v -F '$(MACRO_MODELS)' $(RTL_LISTS)/$*.f > $(BUILD)/synth/$*/sources.f
	$(call synth_run,$(BUILD)/synth/$*/sources.f,$*,$(SDC),$(BUILD)/synth/$*) \
	    2>&1 | tee $(BUILD)/synth/$*/log
	@grep '$(SYN_SUMMARY)' $(BUILD)/synth/$*/log
	@echo "$$(grep -c '$(SYN_ENDPOINT)' $(BUILD)/synth/$*/failing.txt) endpoints with negative slack, the worst below"
	@cat $(BUILD)/synth/$*/endpoints.txt
	@! grep -E '$(SYN_FAIL_PATTERN)' $(BUILD)/synth/$*/log

# ---- Unit synthesis ----
# One unit or sub-block (aw_qk_row, for example) with the library and every
# unit file, the macros as black boxes. VARIANT is passed only to a top
# that declares it. UNIT_PARAMS replaces the overrides (ROWS=2 VARIANT=1).
UNIT        ?=
VARIANT     ?= 0
UNIT_SDC    := syn/aw_unit.sdc
UNIT_OUT     = $(BUILD)/synth-unit/$(UNIT)_v$(VARIANT)
UNIT_FILES   = $(sort $(wildcard rtl/lib/*.v rtl/units/*.v))
UNIT_PARAMS ?= $(if $(shell grep -lE 'parameter +VARIANT\b' rtl/units/$(UNIT).v 2>/dev/null),VARIANT=$(VARIANT))

synth-unit: FORCE
	@test -f rtl/units/$(UNIT).v || { echo "UNIT=$(UNIT) is no module in rtl/units"; exit 1; }
	@test -n "$${FLOW_HOME:-}" || { echo "FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(UNIT_OUT)
	@echo "synth  $(UNIT) $(or $(UNIT_PARAMS),with no parameter override)"
	@$(call synth_unit_run,$(UNIT_FILES),rtl/include,$(UNIT),$(UNIT_PARAMS),$(UNIT_SDC),$(UNIT_OUT)) \
	    > $(UNIT_OUT)/log 2>&1 || { tail -n 20 $(UNIT_OUT)/log; exit 1; }
	@grep -E '$(SYN_SUMMARY)\]' $(UNIT_OUT)/log
	@grep -E '$(SYN_PATH_LINE)' $(UNIT_OUT)/log
	@! grep -E '$(SYN_FAIL_PATTERN)' $(UNIT_OUT)/log

# ---- Gate-level simulation ----
# The netlist of make synth runs one top-level test of each variant with
# the cell and macro models, from unknown start values. The bound checkers
# are left out of the file list, because the units they bind to are gone
# from the flat netlist. The X check of dv/gls is bound to the top instead.
# Each run gives two verdicts, the scoreboard's and the X check's, and the
# target fails if either fails, known failing or not.
GLS_OUT      = $(BUILD)/gls
GLS_LIST    := dv/gls/tb_aw_attn_gls.f
GLS_TIMEOUT ?= 3600
GLS_CHECKS  := $(foreach variant,$(VARIANTS),gls-$(variant).scoreboard gls-$(variant).xcheck)
KNOWN_CHECKS += $(GLS_CHECKS)

gls.aw_attn_b16 := one_page
gls.aw_attn_i8  := one_page_i8
gls.aw_attn_f8  := one_page_f8

# Every variant runs even when an earlier one fails
gls:
	@$(MAKE) --no-print-directory -k $(VARIANTS:%=gls-%)

gls-%: FORCE
	@test -n "$(gls.$*)" || { echo "no gate-level test for $*"; exit 1; }
	@netlist=$(BUILD)/synth/$*/$*.v; \
	test -s $$netlist || { echo "no netlist $$netlist, run make synth-$*"; exit 1; }; \
	newer=$$(find $$(grep -v '^+' $(RTL_LISTS)/$*.f) rtl/include -newer $$netlist | head -n 1); \
	test -z "$$newer" || { echo "$$newer is newer than $$netlist, run make synth-$*"; exit 1; }
	@mkdir -p $(GLS_OUT)/$*
	@{ cat $(GLS_LIST); grep -F '$(MACRO_MODELS)' $(RTL_LISTS)/$*.f; \
	   grep -v -e '^-f ' -e '^dv/checkers/' $($(gls.$*).list); } > $(GLS_OUT)/$*/sources.f
	@echo "run    gls-$* $(gls.$*)"
	@folder=$(GLS_OUT)/$*; rm -f $$folder/result; start=$$(date +%s); rc=0; \
	timeout $(GLS_TIMEOUT) \
	    $(call gls_run,$$folder/sources.f,$(BUILD)/synth/$*/$*.v,$($(gls.$*).top),$($(gls.$*).seed),$($(gls.$*).args)) \
	    > $$folder/log 2>&1 || rc=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	scoreboard=FAIL; xcheck=FAIL; \
	if [ $$rc = 0 ] && grep -q 'TEST PASSED' $$folder/log && \
	    ! grep -Eq '$(SIM_FAIL_PATTERN)' $$folder/log; then scoreboard=PASS; fi; \
	if grep -q '^X CHECK PASSED' $$folder/log && ! grep -q '^X CHECK FAILED' $$folder/log; then xcheck=PASS; fi; \
	{ echo "gls-$*.scoreboard $$scoreboard $${seconds}s"; echo "gls-$*.xcheck $$xcheck"; } > $$folder/result; \
	$(KNOWN_FUNCTIONS); \
	printf '%-6s gls-%s.scoreboard: %s on the netlist, exit code %s, %s s\n' $$scoreboard $* $(gls.$*) $$rc $$seconds; \
	printf '%-6s gls-%s.xcheck: %s\n' $$xcheck $* "$$(grep -E '^X CHECK' $$folder/log || echo 'no verdict')"; \
	for check in scoreboard xcheck; do \
	  if known_reason gls-$*.$$check > /dev/null; then echo "       gls-$*.$$check is listed as known failing"; fi; \
	done; \
	echo "log    $$folder/log"; \
	[ $$scoreboard = PASS ] && [ $$xcheck = PASS ]
# ---- Place and route ----
# One unit or sub-block per run, from syn/config.mk and syn/aw_unit.sdc.
# UNIT names the top module (aw_csr, or a sub-block such as aw_qk_row),
# PNR_PARAMS its parameter overrides as NAME=VALUE words, PNR_FLOW_VARS
# any flow variables for this module alone (CORE_UTILIZATION=35), and
# PNR_TAG the run folder. A run passes only when syn/check_layout.py finds
# every check met and the routed netlist proved equal to the RTL.
PNR_PARAMS    ?= VARIANT=$(VARIANT)
PNR_TAG       ?= $(UNIT)$(subst $(space),,$(foreach override,$(PNR_PARAMS),_$(subst =,,$(override))))
PNR_FLOW_VARS ?=
PNR_CORES     ?= 4
PNR_TIMEOUT   ?= 5400
PNR_OUT        = $(abspath $(BUILD))/pnr/$(PNR_TAG)
PNR_FILES      = $(sort $(wildcard rtl/lib/*.v rtl/units/*.v))
PNR_MODELS     = $(wildcard $(MACRO_MODELS)*.v)
PNR_CONFIG    := syn/config.mk
PNR_HOOKS      = syn/layout_report.tcl syn/repair_hold.tcl $(PNR_TOOL_HOOKS)
PNR_RESULTS    = $(PNR_OUT)/flow/results/asap7/$(UNIT)/base
PNR_REPORTS    = $(PNR_OUT)/flow/reports/asap7/$(UNIT)/base
empty         :=
space         := $(empty) $(empty)

.PHONY: pnr pnr-synth pnr-flow pnr-equiv

pnr: $(PNR_OUT)/equiv/result
	@$(PYTHON) syn/check_layout.py --unit $(UNIT) --size '$(PNR_PARAMS)' \
	    --reports $(PNR_REPORTS) --equiv $(PNR_OUT)/equiv \
	    --seconds $(PNR_OUT)/synth/seconds $(PNR_OUT)/flow/seconds \
	    --figures $(PNR_OUT)/figures.txt

# Unit synthesis, with the inner stages kept for the proof
pnr-synth: $(PNR_OUT)/synth/$(UNIT).v

$(PNR_OUT)/synth/$(UNIT).v: $(PNR_FILES) $(UNIT_SDC)
	@test -n "$(UNIT)" || { echo "UNIT is not set"; exit 1; }
	@test -n "$${FLOW_HOME:-}" || { echo "FLOW_HOME is not set"; exit 1; }
	@rm -rf $(@D); mkdir -p $(@D)
	@echo "synth  $(UNIT) $(PNR_PARAMS)"
	@start=$$(date +%s); \
	$(call pnr_synth_run,$(PNR_FILES),rtl/include,$(UNIT),$(PNR_PARAMS),$(UNIT_SDC),$(@D)) \
	    > $(@D)/log 2>&1 || { tail -n 20 $(@D)/log; rm -f $@; exit 1; }; \
	echo $$(( $$(date +%s) - start )) > $(@D)/seconds
	@grep -E '$(SYN_SUMMARY)\]' $(@D)/log
	@! grep -E '$(SYN_FAIL_PATTERN)' $(@D)/log || { rm -f $@; exit 1; }

# The flow variables of the last run are kept, so that a change of them
# starts the layout again.
$(PNR_OUT)/flow-vars: FORCE
	@mkdir -p $(@D)
	@echo '$(PNR_FLOW_VARS)' | cmp -s - $@ || echo '$(PNR_FLOW_VARS)' > $@

# The stock flow from the netlist to the final report. The flow's own
# make must not see this make's variables, so MAKEFLAGS is cleared.
pnr-flow: $(PNR_RESULTS)/6_final.v

$(PNR_RESULTS)/6_final.v: $(PNR_OUT)/synth/$(UNIT).v $(PNR_OUT)/flow-vars $(PNR_CONFIG) $(PNR_HOOKS) $(UNIT_SDC)
	@rm -rf $(PNR_OUT)/flow; mkdir -p $(PNR_OUT)/flow
	@echo "layout $(UNIT) on $(PNR_CORES) cores, log in $(PNR_OUT)/flow/log"
	@start=$$(date +%s); rc=0; \
	MAKEFLAGS= timeout $(PNR_TIMEOUT) $(MAKE) -f $${FLOW_HOME}/Makefile \
	    DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) WORK_HOME=$(PNR_OUT)/flow \
	    AW_UNIT=$(UNIT) AW_NETLIST=$< NUM_CORES=$(PNR_CORES) $(PNR_TOOL_VARS) \
	    $(PNR_FLOW_VARS) finish > $(PNR_OUT)/flow/log 2>&1 || rc=$$?; \
	echo $$(( $$(date +%s) - start )) > $(PNR_OUT)/flow/seconds; \
	if [ $$rc != 0 ]; then tail -n 30 $(PNR_OUT)/flow/log; rm -f $@; exit 1; fi

# Equivalence of the routed netlist with the RTL. The result file holds
# the exit code of the reference or of the proof, and is judged with the
# layout's reports by make pnr.
pnr-equiv: $(PNR_OUT)/equiv/result
	@echo "exit code $$(cat $<)"; grep -qx 0 $<

$(PNR_OUT)/equiv/result: $(PNR_RESULTS)/6_final.v
	@rm -rf $(@D); mkdir -p $(@D)/in
	@echo "equiv  $(UNIT) routed netlist against the RTL"
	@start=$$(date +%s); rc=0; \
	$(call eq_ref_run,$(PNR_FILES) $(PNR_MODELS),rtl/include,$(UNIT),$(PNR_PARAMS),$(@D)/in/ref.v) \
	    > $(@D)/ref.log 2>&1 || rc=$$?; \
	if [ $$rc = 0 ]; then \
	  cp $< $(@D)/in/routed.v; \
	  cp -r $(PNR_OUT)/synth/stages $(@D)/in/stages; \
	  $(call eq_job,$(UNIT),$(EQ_CELL_LIBS)) > $(@D)/job.yaml; \
	  ( $(call eq_run,$(@D)) ) > $(@D)/log 2>&1 || rc=$$?; \
	fi; \
	echo $$(( $$(date +%s) - start )) > $(@D)/seconds; \
	echo $$rc > $@

clean:
	rm -rf $(BUILD)

FORCE:
