# ============================================================================
# Makefile : lint, tests, elaboration, coverage, mutants, synthesis, layout
# ============================================================================

SHELL        := /bin/bash
.SHELLFLAGS  := -o pipefail -c

TOP          := fw_rcs_top
RTL_F        := rtl/rcs.f
RLC_TOP      := fw_rlc_top
RLC_F        := rtl/rlc.f
RIM_TOP      := fw_rim_top
RIM_F        := rtl/rim.f
RAM_MACRO    := fakeram7_256x32
RAM_MODEL    := dv/models/$(RAM_MACRO).sv
RIM_MACRO    := fakeregfile_128x64
RIM_MODEL    := dv/models/$(RIM_MACRO).sv
SDC          := syn/constraints.sdc
SYNTH_DIR    := build/synth
JOBS         ?= $(shell n=$$(nproc); echo $$(( n > 1 ? n - 1 : 1 )))
RUN_TIMEOUT  ?= 300
FORMAL_TIMEOUT ?= 240
TEST_OUT     ?= build/test
ONLY         ?=

# ============================================================================
# Builds
# ============================================================================

BUILDS       := large small
PARAMS_large :=
PARAMS_small := NUM_TX=2 MAX_DEV=2 NUM_PROFILES=4 TABLE_DEPTH=64 TS_DEPTH=8

# ============================================================================
# Layout
# ============================================================================

# Each build is laid out whole, from the same settings. The engine's builds
# take its own top, file list and constraints.
PNR_BUILDS     ?= $(BUILDS) rlc_large rlc_small rim_large rim_small
PNR_BUILD      ?= small
PARAMS_rlc_large :=
PARAMS_rlc_small := NUM_PROFILES=4
PARAMS_rim_large :=
PARAMS_rim_small := NUM_RX=2
RLC_BLOCK      := TOP=fw_rlc_top RTL_F=$(RLC_F) SDC=syn/rlc_constraints.sdc \
                  SYNTH_DIR=build/synth_rlc GATE_BLOCK=rlc
RIM_BLOCK      := TOP=fw_rim_top RTL_F=$(RIM_F) SDC=syn/rim_constraints.sdc \
                  SYNTH_DIR=build/synth_rim GATE_BLOCK=rim RAM_MACRO=$(RIM_MACRO)

# Gate-level shells and benches of each block
GATE_BLOCK          ?= rcs
GATE_PKG_rcs        := rtl/fw_pkg.sv
GATE_PKG_rlc        := rtl/rlc/fw_rlc_pkg.sv
GATE_PKG_rim        := rtl/rim/fw_rim_pkg.sv
GATE_SHELL_rcs      := dv/gate/fw_rcs_top_gates.sv
GATE_SHELL_rlc      := dv/gate/fw_rlc_top_gates.sv
GATE_SHELL_rim      := dv/gate/fw_rim_top_gates.sv
GATE_BENCH_rcs       = -f dv/top.f $(BENCH_C_top)
GATE_BENCH_rlc       = -f dv/rlc.f $(BENCH_C_rlc)
GATE_BENCH_rim       = -f dv/rim.f $(BENCH_C_rim)
GATE_TB_rcs         := tb_top
GATE_TB_rlc         := tb_rlc
GATE_TB_rim         := tb_rim
GATE_TEST_rcs       := smoke
GATE_TEST_rlc       := smoke
GATE_TEST_rim       := smoke
GATE_RESET_TB_rcs   := tb_gate
GATE_RESET_TB_rlc   := tb_rlc_gate
GATE_RESET_TB_rim   := tb_rim_gate
GATE_PKG             = $(GATE_PKG_$(GATE_BLOCK))
GATE_SHELL           = $(GATE_SHELL_$(GATE_BLOCK))
PNR_DIR         = build/pnr/$(PNR_BUILD)
PNR_CORES      ?= $(shell n=$$(nproc); echo $$(( n > 4 ? 4 : n )))
LAYOUT_RESULTS  = $(PNR_DIR)/layout/results/asap7/flatworm_rcs/$(PNR_BUILD)
LAYOUT_REPORTS  = $(PNR_DIR)/layout/reports/asap7/flatworm_rcs/$(PNR_BUILD)
SIGNOFF         = $(LAYOUT_REPORTS)/signoff.txt

include tools/flow.mk

# ============================================================================
# Testbenches
# ============================================================================

BENCHES      := top csync chain rlc rlc_conv rlc_int rim rim_scene rim_int \
                rim_regs rim_detect rim_store rim_out rim_ram

BENCH_TOP_top      := tb_top
BENCH_TOP_csync    := tb_csync
BENCH_TOP_chain    := tb_chain
BENCH_TOP_rlc      := tb_rlc
BENCH_TOP_rlc_conv := tb_rlc_conv
BENCH_TOP_rlc_int  := tb_rlc_int
BENCH_TOP_rim      := tb_rim
BENCH_TOP_rim_scene := tb_rim_scene
BENCH_TOP_rim_int  := tb_rim_int
BENCH_TOP_rim_regs   := tb_rim_regs
BENCH_TOP_rim_detect := tb_rim_detect
BENCH_TOP_rim_store  := tb_rim_store
BENCH_TOP_rim_out    := tb_rim_out
BENCH_TOP_rim_ram    := tb_ram_2p

# The calibration engine benches build the engine alone, except the
# integration bench, which adds the engine's units to the sequencer
BENCH_RTL_rlc      := $(RLC_F)
BENCH_RTL_rlc_conv := $(RLC_F)
BENCH_RTL_rlc_int  := $(RTL_F)

# The interference block's benches build the block alone, except the
# integration bench, which adds the sequencer. Its unit benches take the
# block's file list too.
BENCH_RTL_rim        := $(RIM_F)
BENCH_RTL_rim_scene  := $(RIM_F)
BENCH_RTL_rim_int    := $(RTL_F) -f $(RIM_F)
BENCH_RTL_rim_regs   := $(RIM_F)
BENCH_RTL_rim_detect := $(RIM_F)
BENCH_RTL_rim_store  := $(RIM_F)
BENCH_RTL_rim_out    := $(RIM_F)
BENCH_RTL_rim_ram    := $(RIM_F)

# Build overrides of the engine benches
RLC_BENCHES        := rlc rlc_conv rlc_int
RLC_PARAMS_large   :=
RLC_PARAMS_small   := NUM_PROFILES=4

# Build overrides of the interference block's benches
RIM_BENCHES        := rim rim_scene rim_int rim_regs rim_detect rim_store rim_out
RIM_PARAMS_large   :=
RIM_PARAMS_small   := NUM_RX=2

# Build overrides of the RAM wrapper's bench, as wide as the store of each
# build: the register-file macro in the large build, flops in the small
RIM_RAM_BENCHES      := rim_ram
RIM_RAM_PARAMS_large := WIDTH=64
RIM_RAM_PARAMS_small := WIDTH=32

# Groups of benches with build overrides of their own, each given by its
# <group>_BENCHES and <group>_PARAMS_<build>
BUILD_GROUPS       := RLC RIM RIM_RAM

BENCH_C_top     := dv/model/fw_model.c dv/model/fw_model_pwr.c dv/model/fw_model_ts.c
BENCH_C_csync   := dv/model/fw_chain_model.c
BENCH_C_chain   := dv/model/fw_chain_model.c
BENCH_C_rlc     := dv/model/fw_rlc_model.c
BENCH_C_rlc_int := dv/model/fw_rlc_model.c
BENCH_C_rim     := dv/model/fw_rim_model.c
BENCH_C_rim_scene := dv/model/fw_rim_model.c dv/model/fw_rim_scene.c
BENCH_C_rim_int   := dv/model/fw_rim_model.c dv/model/fw_rim_scene.c
BENCH_C_rim_regs  := dv/rim_unit/regs/tb_rim_regs_header.c

# Modules that a list line marked random starts from random values
BENCH_DUT_top      := fw_rcs_top
BENCH_DUT_csync    := fw_csync
BENCH_DUT_chain    := fw_rcs_top
BENCH_DUT_rlc      := fw_rlc_top
BENCH_DUT_rlc_conv := fw_rlc_top
BENCH_DUT_rlc_int  := fw_rcs_top fw_rlc_top
BENCH_DUT_rim      := fw_rim_top
BENCH_DUT_rim_scene := fw_rim_top
BENCH_DUT_rim_int  := fw_rcs_top fw_rim_top
BENCH_DUT_rim_regs   := fw_rim_regs
BENCH_DUT_rim_detect := fw_rim_in fw_rim_detect
BENCH_DUT_rim_store  := fw_rim_store fw_rim_mask
BENCH_DUT_rim_out    := fw_rim_out
BENCH_DUT_rim_ram    := fw_ram_2p

# The proved properties also run in the top-level and the engine's simulations
BENCH_F_top      := -f dv/formal_binds.f
BENCH_F_rlc      := -f dv/rlc_formal_binds.f
BENCH_F_rlc_conv := -f dv/rlc_formal_binds.f
BENCH_F_rlc_int  := -f dv/rlc_formal_binds.f
BENCH_F_rim      := -f dv/rim_formal_binds.f

bench_sources = -f $(or $(BENCH_RTL_$(1)),$(RTL_F)) -f dv/$(1).f $(BENCH_F_$(1)) $(BENCH_C_$(1))

bench_builds  = $(foreach g,$(BUILD_GROUPS),$(foreach b,$(filter $($(g)_BENCHES),$(BENCHES)), \
                  $(foreach n,$(BUILDS),--bench-build $(b) $(n) '$($(g)_PARAMS_$(n))')))

REGRESS_ARGS  = $(foreach b,$(BENCHES),--bench $(b) $(BENCH_TOP_$(b)) \
                  dv/tests/$(b).list '$(call bench_sources,$(b))') \
                $(foreach b,$(BUILDS),--build $(b) '$(PARAMS_$(b))') \
                $(bench_builds) \
                $(foreach b,$(BENCHES),--dut $(b) '$(BENCH_DUT_$(b))') \
                --sim '$(SIM_RUN)' --param '$(SIM_PARAM)' \
                --random '$(SIM_RANDOM)' --random-module '$(SIM_RANDOM_MODULE)' \
                --build-error '$(SIM_BUILD_ERROR)' \
                --jobs $(JOBS) --timeout $(RUN_TIMEOUT)

# ============================================================================
# Coverage
# ============================================================================

COV_DIR         := build/coverage
COV_BUILD        = verilator --binary --timing --timescale 1ps/1fs --assert \
                     --coverage-line --coverage-user -Wno-fatal -Wno-lint \
                     -Wno-style --top-module {top} {params} -Mdir {dir} -o sim \
                     -j {jobs} -CFLAGS '{cflags}' {sources} -f $(COV_COVER)
COV_PARAM        = -G{name}={value}

# Benches whose runs are short are compiled without optimization. The
# interference bench's stream group is one 26 MB function that takes the C++
# compiler about six times as long at -O1, for runs of a few seconds.
COV_CFLAGS_top   := -O1
COV_CFLAGS_csync := -O0
COV_CFLAGS_chain := -O1
COV_CFLAGS_rim   := -O0

# The top-level tests of the sequencer and of the interference block are
# built one group at a time, because all of them in one model give a
# coroutine that the C++ compiler takes many minutes over. Each dispatch task
# run_test_<group> names a group and its tests.
COV_GROUPS_top   := dv/tb/fw_tb_tests.svh dv/tb/fw_tb_tests_pwr.svh \
                    dv/tb/fw_tb_tests_time.svh dv/tb/fw_tb_tests_cover.svh \
                    dv/tb/fw_tb_tests_run.svh
COV_GROUPS_rim   := dv/rim/fw_rim_tb_tests.svh dv/rim/fw_rim_tb_tests_stream.svh \
                    dv/rim/fw_rim_tb_tests_apply.svh dv/rim/fw_rim_tb_tests_gap.svh
COV_DEFINE       = +define+FW_TB_GROUP_{group}

# Each block is measured over its own RTL, with its own benches, cover
# points and exclusions
COV_BLOCKS        := rcs rlc rim
COV_BENCHES_rcs   := top csync chain
COV_BENCHES_rlc   := $(RLC_BENCHES)
COV_BENCHES_rim   := rim
COV_RTL_rcs       := rtl
COV_RTL_rlc       := rtl/rlc
COV_RTL_rim       := rtl/rim
COV_COVER_rcs     := dv/cover.f
COV_COVER_rlc     := dv/rlc_cover.f
COV_COVER_rim     := dv/rim_cover.f
COV_WAIVERS_rcs   := lint/coverage_waivers
COV_WAIVERS_rlc   := lint/rlc_coverage_waivers
COV_WAIVERS_rim   := lint/rim_coverage_waivers
COV_OUT_rcs       := $(COV_DIR)
COV_OUT_rlc       := $(COV_DIR)_rlc
COV_OUT_rim       := $(COV_DIR)_rim
COV_BLOCK         ?= rcs
COV_COVER          = $(COV_COVER_$(COV_BLOCK))

COVERAGE_ARGS    = $(foreach b,$(COV_BENCHES_$(COV_BLOCK)),--bench $(b) $(BENCH_TOP_$(b)) \
                     dv/tests/$(b).list '$(call bench_sources,$(b))' \
                     --cflags '$(b)=$(or $(COV_CFLAGS_$(b)),-O1)' \
                     $(if $(COV_GROUPS_$(b)),--groups $(b) '$(COV_GROUPS_$(b))')) \
                   $(foreach b,$(BUILDS),--build $(b) '$(PARAMS_$(b))') \
                   $(bench_builds) \
                   --compile='$(COV_BUILD)' --param='$(COV_PARAM)' \
                   --define='$(COV_DEFINE)' --rtl $(COV_RTL_$(COV_BLOCK)) \
                   --waivers $(COV_WAIVERS_$(COV_BLOCK)) --known dv/tests/known_issues.list \
                   --out $(COV_OUT_$(COV_BLOCK)) \
                   --jobs $(JOBS) --timeout $(RUN_TIMEOUT)

# ============================================================================
# Deep-idle toggle rate
# ============================================================================

IDLE_SEED       := 32
TOGGLE_DIR      := build/toggle

# ============================================================================
# Formal proofs
# ============================================================================

FORMAL_PROOFS := $(sort $(basename $(notdir $(wildcard formal/*.sby))))

# ============================================================================
# Targets
# ============================================================================

TOOLS        := verilator verilator_coverage slang verible-verilog-format sby yosys python3 shuf \
                $(FLOW_TOOLS)

.PHONY: all check-tools lint test sweep elab mutants coverage formal idle synth synth-block pnr coverage-block \
        pnr-build equiv-base equiv-base-build clean

all: lint test elab mutants

check-tools:
	@status=0; \
	for tool in $(TOOLS); do \
	  command -v $$tool > /dev/null || { echo "$$tool is not on PATH"; status=1; }; \
	done; \
	exit $$status

# Each build counts as one check: $(1) top, $(2) file list, $(3) parameters,
# $(4) RAM model
lint_cmd = verilator --lint-only -Wall --top-module $(1) lint/waivers.vlt \
             -f $(2) $(or $(4),$(RAM_MODEL)) $(addprefix -G,$(3)); \
           status=$$?; \
           slang -q --top $(1) -f lint/slang.f -f $(2) $(or $(4),$(RAM_MODEL)) \
             $(foreach p,$(3),-G $(p)) && [ $$status -eq 0 ]

# Every RTL file must equal the formatter's output with the committed
# settings. A parse error fails too, since the formatter then keeps the text.
RTL_SOURCES  := $(sort $(wildcard rtl/*.sv rtl/*/*.sv))
FORMAT_FLAGS := lint/format.flags

format_cmd = status=0; \
             [ -n "$(RTL_SOURCES)" ] || { echo "no RTL file found"; status=1; }; \
             for file in $(RTL_SOURCES); do \
               verible-verilog-format --flagfile=$(FORMAT_FLAGS) --failsafe_success=false \
                 $$file > build/lint/formatted.sv || { echo "$$file: formatter failed"; status=1; continue; }; \
               cmp -s $$file build/lint/formatted.sv || \
                 { echo "$$file differs from the formatter's output:"; \
                   diff $$file build/lint/formatted.sv | head -20; status=1; }; \
             done; \
             [ $$status -eq 0 ]

# Each proof runs in its own folder, ABC needs a writable TMPDIR
formal_cmd = (cd formal && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) \
               sby -f -d ../build/formal/$(1) $(1).sby)

# The deep_idle test dumps a window of quiet deep idle, whose flop toggle
# share must stay under 2%
idle_cmd = $(call SIM_VCD,-f $(RTL_F) -f dv/top.f $(BENCH_C_top) \
             $(foreach p,$(PARAMS_$(1)),$(call SIM_VCD_PARAM,$(p))) \
             +TEST=deep_idle +SEED=$(IDLE_SEED) +VCD=$(TOGGLE_DIR)/$(1).vcd,tb_top,$(IDLE_SEED)) && \
           grep -q '^RESULT PASS' build/idle/$(1).log && \
           dv/bin/toggle_rate $(TOGGLE_DIR)/$(1).vcd

# $(1) check name, $(2) top, $(3) file list, $(4) parameters
elab_cmd = $(call ELAB_CMD,$(2),$(3)) $(foreach p,$(4),$(call ELAB_PARAM,$(p))) \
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

# A step whose input is missing fails like any other, so nothing is skipped
STEP_TARGET ?= pnr
pnr_step = start=$$SECONDS; log=$(PNR_DIR)/$(1).log; \
           if { $(2); } > $$log 2>&1; then \
             echo "PASS     $(STEP_TARGET) $(1) ($$((SECONDS - start)) s)"; passed=$$((passed + 1)); \
           else \
             tail -20 $$log; echo "FAIL     $(STEP_TARGET) $(1) (see $$log)"; \
             failed=$$((failed + 1)); \
           fi;

# Every net routed, no router violation, no negative slack at either corner
signoff_cmd = cat $(SIGNOFF) && awk ' \
                $$1 == "routed"         { routed = ($$2 == "yes") } \
                $$1 == "drc_violations" { clean = ($$2 == "0") } \
                $$1 ~ /_slack_/         { slacks++; if ($$2 !~ /^[0-9.]+$$/) negative++ } \
                END { exit !(routed && clean && slacks == 4 && !negative) }' $(SIGNOFF)

# The netlist has no parameters, so its top is renamed and the shell in
# dv/gate takes its place under the testbenches
gate_netlist = sed 's/^module $(TOP)\b/module $(TOP)_netlist/' $(1) \
                 > $(PNR_DIR)/gate/$(2).v && \
               grep -q '^module $(TOP)_netlist' $(PNR_DIR)/gate/$(2).v

gate_smoke = $(call gate_netlist,$(1),$(2)) && \
             $(call GATE_SIM,$(PNR_DIR)/gate/$(2).v,$(GATE_BENCH_$(GATE_BLOCK)), \
               $(GATE_TB_$(GATE_BLOCK)),+TEST=$(GATE_TEST_$(GATE_BLOCK)) +SEED=1) && \
             grep -q '^RESULT PASS' $(PNR_DIR)/gate_smoke_$(2).log

gate_reset = $(call gate_netlist,$(1),$(2)) && \
             $(call GATE_SIM,$(PNR_DIR)/gate/$(2).v, \
               $(RAM_MODEL) dv/gate/$(GATE_RESET_TB_$(GATE_BLOCK)).sv, \
               $(GATE_RESET_TB_$(GATE_BLOCK)),) && \
             grep -q '^RESULT PASS' $(PNR_DIR)/gate_reset_$(2).log

lint:
	@mkdir -p build/lint; passed=0; failed=0; \
	$(foreach b,$(BUILDS),$(call check,lint,$(b),$(call lint_cmd,$(TOP),$(RTL_F),$(PARAMS_$(b))))) \
	$(foreach b,$(BUILDS),$(call check,lint,rlc_$(b),$(call lint_cmd,$(RLC_TOP),$(RLC_F),$(RLC_PARAMS_$(b))))) \
	$(foreach b,$(BUILDS),$(call check,lint,rim_$(b),$(call lint_cmd,$(RIM_TOP),$(RIM_F),$(RIM_PARAMS_$(b)),$(RIM_MODEL)))) \
	$(call check,lint,rim_weights,python3 rtl/rim/fw_rim_weights.py --check) \
	$(call check,lint,format,$(format_cmd)) \
	$(summary)

# make test BENCHES=csync TEST_OUT=build/mine ONLY="csync large csync_wrap 1"
# A fifth word in ONLY, random, starts the design from random values
test:
	@mkdir -p $(TEST_OUT)
	@dv/bin/regress $(REGRESS_ARGS) --out $(TEST_OUT) $(if $(ONLY),--only $(ONLY)) \
	  --metrics $(TEST_OUT)/metrics.txt --known dv/tests/known_issues.list

# Outside CI: many seeds of the chain tests nearest the 250 ps target, the
# worst frame-start error of each test and its mean residual per hop
SWEEP_OUT    ?= build/sweep
SWEEP_SEEDS  ?= 100
SWEEP_TESTS  ?= chain8_asym chain8_asym_neg chain_wrap

sweep:
	@mkdir -p $(SWEEP_OUT)
	@for test in $(SWEEP_TESTS); do \
	  for seed in $$(seq $(SWEEP_SEEDS)); do echo "$$test large $$seed"; done; \
	done > $(SWEEP_OUT)/sweep.list
	@status=0; \
	dv/bin/regress --bench chain $(BENCH_TOP_chain) $(SWEEP_OUT)/sweep.list \
	  '$(call bench_sources,chain)' --build large '$(PARAMS_large)' \
	  --sim '$(SIM_RUN)' --param '$(SIM_PARAM)' --build-error '$(SIM_BUILD_ERROR)' \
	  --jobs $(JOBS) --timeout $(RUN_TIMEOUT) --out $(SWEEP_OUT) \
	  --metrics $(SWEEP_OUT)/metrics.txt --known dv/tests/known_issues.list || status=1; \
	dv/bin/sweep_summary $(SWEEP_OUT)/metrics.txt || status=1; \
	exit $$status

elab:
	@mkdir -p build/elab; passed=0; failed=0; \
	$(foreach b,$(BUILDS),$(call check,elab,$(b),$(call elab_cmd,$(b),$(TOP),$(RTL_F),$(PARAMS_$(b))))) \
	$(foreach b,$(BUILDS),$(call check,elab,rlc_$(b),$(call elab_cmd,rlc_$(b),$(RLC_TOP),$(RLC_F),$(RLC_PARAMS_$(b))))) \
	$(foreach b,$(BUILDS),$(call check,elab,rim_$(b),$(call elab_cmd,rim_$(b),$(RIM_TOP),$(RIM_F),$(RIM_PARAMS_$(b))))) \
	$(summary)

# The tables of the sequencer, the engine and the interference block, each
# with its own enabled units
MUTANT_TABLES := mutants rlc_mutants rim_mutants

mutants:
	@passed=0; failed=0; \
	for table in $(MUTANT_TABLES); do \
	  log=build/mutants/$$table.log; mkdir -p build/mutants; \
	  dv/mutants/run --table dv/mutants/$$table.tsv \
	    --enabled dv/mutants/$${table%mutants}enabled_units --out build/mutants/$$table \
	    --jobs $(JOBS) -- $(REGRESS_ARGS) | tee $$log; \
	  summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -1); \
	  if [ -z "$$summary" ]; then failed=$$((failed + 1)); continue; fi; \
	  passed=$$((passed + $${summary%% passed*})); \
	  rest=$${summary#*, }; failed=$$((failed + $${rest%% failed*})); \
	done; \
	$(summary)

# The blocks run side by side, because each spends most of its time in
# one long serial compile
coverage:
	@passed=0; failed=0; mkdir -p build; \
	for block in $(COV_BLOCKS); do \
	  $(MAKE) --no-print-directory coverage-block COV_BLOCK=$$block \
	    > build/coverage_$$block.log 2>&1 & \
	done; wait; \
	for block in $(COV_BLOCKS); do \
	  log=build/coverage_$$block.log; cat $$log; \
	  summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -1); \
	  if [ -z "$$summary" ]; then failed=$$((failed + 1)); continue; fi; \
	  passed=$$((passed + $${summary%% passed*})); \
	  rest=$${summary#*, }; failed=$$((failed + $${rest%% failed*})); \
	done; \
	$(summary)

coverage-block:
	@dv/bin/coverage $(COVERAGE_ARGS)

idle:
	@mkdir -p build/idle $(TOGGLE_DIR); passed=0; failed=0; \
	$(foreach b,$(BUILDS),$(call check,idle,$(b),$(call idle_cmd,$(b))) \
	  grep -h '^METRIC deep_idle_toggle' build/idle/$(b).log;) \
	$(summary)

formal:
	@mkdir -p build/formal; passed=0; failed=0; \
	$(foreach p,$(FORMAL_PROOFS),$(call check,formal,$(p),$(call formal_cmd,$(p)))) \
	$(summary)

# Outside CI: the full-size sequencer, engine and interference block
synth:
	@$(MAKE) --no-print-directory synth-block && \
	  $(MAKE) --no-print-directory synth-block $(RLC_BLOCK) && \
	  $(MAKE) --no-print-directory synth-block $(RIM_BLOCK)

synth-block:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must name the OpenROAD flow folder"; exit 1; }
	@echo "synthesis of $(TOP)"
	@mkdir -p $(SYNTH_DIR)
	@$(SYNTH_CMD) > $(SYNTH_DIR)/synth.log 2>&1 || \
	  { tail -40 $(SYNTH_DIR)/synth.log; echo "synthesis failed, see $(SYNTH_DIR)/synth.log"; exit 1; }
	@cat $(SYNTH_DIR)/summary.txt

# Outside CI: synthesis, layout to a routed design, sign-off figures,
# equivalence of the routed netlist and gate-level runs, for every build
pnr:
	@status=0; \
	for build in $(PNR_BUILDS); do \
	  case $$build in rlc_*) block="$(RLC_BLOCK)" ;; rim_*) block="$(RIM_BLOCK)" ;; *) block="" ;; esac; \
	  $(MAKE) --no-print-directory pnr-build PNR_BUILD=$$build $$block || status=1; \
	done; \
	exit $$status

pnr-build:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must name the OpenROAD flow folder"; exit 1; }
	@rm -rf $(PNR_DIR); mkdir -p $(PNR_DIR)/synth $(PNR_DIR)/gate; passed=0; failed=0; \
	echo "build $(PNR_BUILD) of $(TOP) $(PARAMS_$(PNR_BUILD))"; \
	$(call pnr_step,synth,$(PNR_SYNTH_CMD) && cat $(PNR_DIR)/synth/summary.txt) \
	$(call pnr_step,layout,$(LAYOUT_CMD)) \
	$(call pnr_step,signoff,$(signoff_cmd)) \
	$(call pnr_step,equiv,$(EQUIV_CMD)) \
	$(call pnr_step,gate_smoke_synth,$(call gate_smoke,$(PNR_NETLIST),synth)) \
	$(call pnr_step,gate_reset_synth,$(call gate_reset,$(PNR_NETLIST),synth)) \
	$(call pnr_step,gate_smoke_routed,$(call gate_smoke,$(LAYOUT_RESULTS)/6_final.v,routed)) \
	$(call pnr_step,gate_reset_routed,$(call gate_reset,$(LAYOUT_RESULTS)/6_final.v,routed)) \
	test -f $(SIGNOFF) && cat $(SIGNOFF); \
	$(summary)

# Outside CI: the RTL of every build proved equal to that of an earlier
# revision, for changes that must keep behaviour. The current RTL is
# synthesized, and the netlist is proved equal to the current RTL and to the
# RTL of EQUIV_BASE.
EQUIV_BASE      ?= HEAD
EQUIV_BUILDS    ?= $(PNR_BUILDS)
EQUIV_BASE_DIR  := build/equiv_base
EQUIV_BASE_TREE := $(EQUIV_BASE_DIR)/tree

equiv-base:
	@rm -rf $(EQUIV_BASE_TREE) $(addprefix $(EQUIV_BASE_DIR)/,$(EQUIV_BUILDS)); \
	mkdir -p $(EQUIV_BASE_TREE); \
	git archive $(EQUIV_BASE) rtl | tar -x -C $(EQUIV_BASE_TREE) || exit 1; \
	status=0; \
	for build in $(EQUIV_BUILDS); do \
	  case $$build in rlc_*) block="$(RLC_BLOCK)" ;; rim_*) block="$(RIM_BLOCK)" ;; *) block="" ;; esac; \
	  $(MAKE) --no-print-directory equiv-base-build PNR_BUILD=$$build \
	    PNR_DIR=$(EQUIV_BASE_DIR)/$$build $$block || status=1; \
	done; \
	exit $$status

equiv-base-build: STEP_TARGET := equiv-base
equiv-base-build: BASE_ROOT   := $(abspath $(EQUIV_BASE_TREE))
equiv-base-build: BASE_STAGES  = $(PNR_DIR)/equiv/in/stages
equiv-base-build:
	@mkdir -p $(PNR_DIR)/synth; passed=0; failed=0; \
	echo "build $(PNR_BUILD) of $(TOP) against $(EQUIV_BASE)"; \
	$(call pnr_step,synth,$(PNR_SYNTH_CMD)) \
	$(call pnr_step,equiv_current,$(call EQUIV_RUN,$(PNR_DIR)/equiv,$(PNR_NETLIST),.,)) \
	$(call pnr_step,equiv_base,$(call EQUIV_RUN,$(PNR_DIR)/equiv_base,$(PNR_NETLIST),$(BASE_ROOT),$(BASE_STAGES))) \
	$(summary)

clean:
	rm -rf build
