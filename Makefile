# ============================================================================
# Makefile : lint, tests, elaboration, mutants and synthesis
# ============================================================================

SHELL        := /bin/bash
.SHELLFLAGS  := -o pipefail -c

TOP          := fw_rcs_top
RTL_F        := rtl/rcs.f
RAM_MACRO    := fakeram7_256x32
RAM_MODEL    := dv/models/$(RAM_MACRO).sv
SDC          := syn/constraints.sdc
SYNTH_DIR    := build/synth
JOBS         ?= $(shell n=$$(nproc); echo $$(( n > 1 ? n - 1 : 1 )))
RUN_TIMEOUT  ?= 300

# ============================================================================
# Builds
# ============================================================================

BUILDS       := large small
PARAMS_large :=
PARAMS_small := NUM_TX=2 MAX_DEV=2 NUM_PROFILES=4 TABLE_DEPTH=64 TS_DEPTH=8

include tools/flow.mk

# ============================================================================
# Testbenches
# ============================================================================

BENCHES      := top csync chain

BENCH_TOP_top   := tb_top
BENCH_TOP_csync := tb_csync
BENCH_TOP_chain := tb_chain

BENCH_C_top     := dv/model/fw_model.c
BENCH_C_csync   := dv/model/fw_chain_model.c
BENCH_C_chain   := dv/model/fw_chain_model.c

bench_sources = -f $(RTL_F) -f dv/$(1).f $(BENCH_C_$(1))

REGRESS_ARGS  = $(foreach b,$(BENCHES),--bench $(b) $(BENCH_TOP_$(b)) \
                  dv/tests/$(b).list '$(call bench_sources,$(b))') \
                $(foreach b,$(BUILDS),--build $(b) '$(PARAMS_$(b))') \
                --sim '$(SIM_RUN)' --param '$(SIM_PARAM)' \
                --build-error '$(SIM_BUILD_ERROR)' \
                --jobs $(JOBS) --timeout $(RUN_TIMEOUT)

# ============================================================================
# Targets
# ============================================================================

TOOLS        := verilator slang python3 shuf $(FLOW_TOOLS)

.PHONY: all check-tools lint test elab mutants synth clean

all: lint test elab mutants

check-tools:
	@status=0; \
	for tool in $(TOOLS); do \
	  command -v $$tool > /dev/null || { echo "$$tool is not on PATH"; status=1; }; \
	done; \
	exit $$status

# Each build counts as one check
lint_cmd = verilator --lint-only -Wall --top-module $(TOP) lint/waivers.vlt \
             -f $(RTL_F) $(RAM_MODEL) $(addprefix -G,$(PARAMS_$(1))); \
           status=$$?; \
           slang -q --top $(TOP) -f lint/slang.f -f $(RTL_F) $(RAM_MODEL) \
             $(foreach p,$(PARAMS_$(1)),-G $(p)) && [ $$status -eq 0 ]

elab_cmd = $(ELAB_CMD) $(foreach p,$(PARAMS_$(1)),$(call ELAB_PARAM,$(p))) \
             > build/elab/$(1).out 2>&1 && \
           ! $(call ELAB_FINDINGS,build/elab/$(1).out)

check = log=build/$(1)/$(2).log; \
        if { $(3); } > $$log 2>&1; then \
          echo "PASS     $(1) $(2)"; passed=$$((passed + 1)); \
        else \
          cat $$log; echo "FAIL     $(1) $(2) (see $$log)"; \
          failed=$$((failed + 1)); \
        fi;

summary = echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]

lint:
	@mkdir -p build/lint; passed=0; failed=0; \
	$(foreach b,$(BUILDS),$(call check,lint,$(b),$(call lint_cmd,$(b)))) \
	$(summary)

test:
	@mkdir -p build/test
	@dv/bin/regress $(REGRESS_ARGS) --out build/test \
	  --metrics build/test/metrics.txt --known dv/tests/known_issues.list

elab:
	@mkdir -p build/elab; passed=0; failed=0; \
	$(foreach b,$(BUILDS),$(call check,elab,$(b),$(call elab_cmd,$(b)))) \
	$(summary)

mutants:
	@dv/mutants/run --table dv/mutants/mutants.tsv \
	  --enabled dv/mutants/enabled_units --out build/mutants --jobs $(JOBS) \
	  -- $(REGRESS_ARGS)

synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must name the OpenROAD flow folder"; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	@$(SYNTH_CMD) > $(SYNTH_DIR)/synth.log 2>&1 || \
	  { tail -40 $(SYNTH_DIR)/synth.log; echo "synthesis failed, see $(SYNTH_DIR)/synth.log"; exit 1; }
	@cat $(SYNTH_DIR)/summary.txt

clean:
	rm -rf build
