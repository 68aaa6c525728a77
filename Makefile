# ============================================================================
# Makefile : Lint, tests, elaboration, models and synthesis
# ============================================================================

SHELL       := bash
.SHELLFLAGS := -eu -o pipefail -c
.SUFFIXES:
.SECONDEXPANSION:

BUILD        ?= build
VARIANTS     ?= aw_attn_b16 aw_attn_i8
RTL_LISTS    ?= rtl
MACRO_MODELS := rtl/lib/macros/
WAIVERS      := rtl/lint/waivers.vlt
REGS_VH      := rtl/include/aw_regs.vh
REGS_HEADER  := sw/aw_attn_regs.h
SDC          := syn/aw_attn.sdc
KNOWN_FAIL   := dv/tests/known_failing.txt
MODELS       ?= $(wildcard dv/murphi/*.m)
JOBS         ?= $(shell nproc)
TEST_TIMEOUT ?= 1200
PYTHON       ?= python3

include tools/tools.mk

.PHONY: all lint test elab model synth clean regs FORCE
all: lint test elab

# ---- Test list ----
# Each line of dv/tests.mk reads:
#   $(call test, name, file list, top, seed, simulator, plusargs, random start)
# The simulator is sim, verilator or both. Random start names the modules
# that the simulator starts from random two-state values (Verilator always
# does).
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
TEST_RUNS    += $(if $(filter sim both,$(5)),$(1).sim) $(if $(filter verilator both,$(5)),$(1).vl)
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

test = $(eval $(call test_template,$(strip $(1)),$(strip $(2)),$(strip $(3)),$(strip $(4)),$(strip $(5)),$(strip $(6)),$(strip $(7))))

TEST_NAMES :=
TEST_RUNS  :=
VL_KEYS    :=
include dv/tests.mk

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

# ---- Tests ----
# Every run writes PASS or FAIL into its result file. A run that cannot
# build or start leaves none, and counts as failed.
test:
	@test -n "$(strip $(TEST_RUNS))" || { echo "dv/tests.mk defines no test"; exit 1; }
	@rm -rf $(BUILD)/test
	@$(MAKE) --no-print-directory -k $(if $(filter -j%,$(MAKEFLAGS)),,-j$(JOBS)) -O \
	    $(TEST_RUNS:%=$(BUILD)/test/%/result) || true
	@passed=0; failed=0; blocking=0; \
	known=$$(sed -e 's/#.*//' -e '/^[[:space:]]*$$/d' $(KNOWN_FAIL)); \
	while read -r name reason; do \
	  [ -z "$$name" ] && continue; \
	  if [ -z "$$reason" ]; then echo "$(KNOWN_FAIL): $$name has no reason"; blocking=1; fi; \
	  case " $(TEST_NAMES) $(TEST_RUNS) " in *" $$name "*) ;; \
	    *) echo "$(KNOWN_FAIL): $$name is no test"; blocking=1;; esac; \
	done <<< "$$known"; \
	for run in $(TEST_RUNS); do \
	  result=$$(cat $(BUILD)/test/$$run/result 2>/dev/null || echo FAIL); \
	  reason=$$(awk -v run="$$run" '{ split(run, part, "."); \
	    if ($$1 == run || $$1 == part[1]) { $$1 = ""; sub(/^ /, ""); print; exit } }' <<< "$$known"); \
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

# Simulator runs
$(BUILD)/test/%.sim/result: FORCE
	@mkdir -p $(@D)
	@echo "run    $*.sim"
	@rc=0; timeout $(TEST_TIMEOUT) \
	    $(call sim_run,$($*.list),$($*.top),$($*.seed),$($*.args),$($*.random)) \
	    > $(@D)/log 2>&1 || rc=$$?; \
	$(call judge,$(@D),$$rc)

# Verilator runs, one build for each file list and top
$(BUILD)/test/%.vl/result: $(BUILD)/vl/$$($$*.vl_key)/sim FORCE
	@mkdir -p $(@D)
	@echo "run    $*.vl"
	@rc=0; timeout $(TEST_TIMEOUT) \
	    $(call vl_run,$(BUILD)/vl/$($*.vl_key),$($*.seed),$($*.args),$(@D)) \
	    > $(@D)/log 2>&1 || rc=$$?; \
	$(call judge,$(@D),$$rc)

$(BUILD)/vl/%/sim: FORCE
	@mkdir -p $(@D)
	@echo "build  $(vl.$*.list) $(vl.$*.top)"
	@$(call vl_build,$(vl.$*.list),$(vl.$*.top),$(@D)) > $(@D)/build.log 2>&1 || \
	    { tail -n 30 $(@D)/build.log; rm -f $@; exit 1; }

# folder, exit code
judge = if [ "$(2)" = 0 ] && grep -q 'TEST PASSED' $(1)/log && \
    ! grep -Eq '$(SIM_FAIL_PATTERN)' $(1)/log; then echo PASS > $(1)/result; \
    else echo FAIL > $(1)/result; fi

# ---- Murphi models ----
model:
	@test -n "$(strip $(MODELS))" || { echo "no model in dv/murphi"; exit 1; }
	@for model in $(MODELS); do \
	  out=$(BUILD)/model/$$(basename $$model .m); mkdir -p $$out; \
	  echo "model  $$model"; \
	  $(call model_run,$$model,$$out); \
	done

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
	@! grep -E '$(SYN_FAIL_PATTERN)' $(BUILD)/synth/$*/log

clean:
	rm -rf $(BUILD)

FORCE:
