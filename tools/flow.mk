# ============================================================================
# flow.mk : simulator, synthesis, layout and equivalence commands
# ============================================================================

FLOW_TOOLS      = poppy gatesyn laypnr eqcheck

# ============================================================================
# Simulation
# ============================================================================

# One thread each, because the regression runs many simulations side by side
SIM_RUN         = poppy sim --threads 1 {sources} --top {top} {params} \
                  --seed {seed} {random} +TEST={test} +SEED={seed} \
                  --status {status}
SIM_PARAM       = -G {name}={value}
SIM_BUILD_ERROR = ^refused

# Random start of a list line marked random: {modules} holds one
# SIM_RANDOM_MODULE for each module of the design under test. Only those
# modules and everything below them run in two states, seeded by the line's
# seed, while the testbench keeps X.
SIM_RANDOM        = --two-state=random:{seed} {modules}
SIM_RANDOM_MODULE = --two-state-module {module}

# One run with a VCD of the design, arrays included: $(1) sources, options
# and plusargs, $(2) top, $(3) seed. SIM_VCD_PARAM gives one NAME=VALUE.
SIM_VCD         = poppy sim --threads 1 $(1) --top $(2) --seed $(3) +vcd_arrays
SIM_VCD_PARAM   = -G $(1)

# ============================================================================
# Elaboration check
# ============================================================================

# $(1) top, $(2) file list
ELAB_CMD        = gatesyn lint --top $(1) --rules chip --no-latches \
                  --blackbox fw_clkgate --blackbox $(RAM_MACRO) --blackbox $(RIM_MACRO) \
                  --ours $(RAM_MODEL) --ours $(RIM_MODEL) -f $(2)
ELAB_PARAM      = -G $(1)

# Warnings fail the check too, unless elab_waivers.txt waives them
ELAB_FINDINGS   = grep -E '^(Warning|ERROR):' $(1) | \
                  grep -v -E -f <(grep -v -e '^\#' -e '^$$' tools/elab_waivers.txt)

# ============================================================================
# Synthesis
# ============================================================================

ASAP7_LIB_DIR   = $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SS_LIBS   = $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

SYNTH_LIBS      = $(ASAP7_SS_LIBS) $(ASAP7_LIB_DIR)/$(RAM_MACRO).lib
SYNTH_DEFINES   = FW_ASIC_CELLS

SYNTH_ENV       = TMPDIR=/tmp \
                  SYNTH_TOP=$(TOP) \
                  SYNTH_FILE_LIST=$(RTL_F) \
                  SYNTH_SDC=$(SDC) \
                  SYNTH_LIBS="$(SYNTH_LIBS)" \
                  SYNTH_DONT_USE="*x1p*_ASAP7* *xp*_ASAP7* SDF*" \
                  SYNTH_DEFINES="$(SYNTH_DEFINES)" \
                  SYNTH_MACRO="$(RAM_MACRO)"
SYNTH_CMD       = $(SYNTH_ENV) SYNTH_THREADS=$(JOBS) SYNTH_OUT=$(SYNTH_DIR) \
                  gatesyn --run-record $(SYNTH_DIR)/run.json tools/synth.tcl

# ============================================================================
# Synthesis for layout
# ============================================================================

# The stages go where the equivalence check looks for its hints
PNR_SYNTH_CMD   = $(SYNTH_ENV) SYNTH_THREADS=$(PNR_CORES) \
                  SYNTH_OUT=$(PNR_DIR)/synth \
                  SYNTH_PARAMS="$(PARAMS_$(PNR_BUILD))" \
                  SYNTH_STAGES=$(PNR_DIR)/equiv/in/stages \
                  gatesyn --run-record $(PNR_DIR)/synth/run.json tools/synth.tcl
PNR_NETLIST     = $(PNR_DIR)/synth/$(TOP).v

# ============================================================================
# Layout
# ============================================================================

LAYOUT_CMD      = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
                  DESIGN_CONFIG=$(abspath syn/config.mk) \
                  FW_TOP=$(TOP) FW_FILE_LIST=$(RTL_F) FW_SDC=$(SDC) FW_MACRO=$(RAM_MACRO) \
                  WORK_HOME=$(abspath $(PNR_DIR)/layout) \
                  FLOW_VARIANT=$(PNR_BUILD) \
                  OPENROAD_EXE=$(shell command -v laypnr) \
                  SYNTH_NETLIST_FILES=$(abspath $(PNR_NETLIST)) \
                  NUM_CORES=$(PNR_CORES) \
                  finish

# ============================================================================
# Equivalence
# ============================================================================

# $(1) work folder, $(2) netlist, $(3) folder that the RTL file list is
# relative to, $(4) stages of synthesis written for another check. Twenty
# minutes is far above the half minute that each build takes.
EQUIV_RUN       = EQUIV_DIR=$(1) \
                  EQUIV_TOP=$(TOP) \
                  EQUIV_FILE_LIST=$(RTL_F) \
                  EQUIV_ROOT=$(3) \
                  EQUIV_STAGES=$(4) \
                  EQUIV_NETLIST=$(2) \
                  EQUIV_LIBS="$(SYNTH_LIBS)" \
                  EQUIV_DEFINES="$(SYNTH_DEFINES)" \
                  EQUIV_PARAMS="$(PARAMS_$(PNR_BUILD))" \
                  EQUIV_CLOCK=i_clk \
                  EQUIV_WALL=1200 \
                  EQUIV_THREADS=$(PNR_CORES) \
                  tools/equiv.sh

# The routed netlist against the RTL
EQUIV_CMD       = $(call EQUIV_RUN,$(PNR_DIR)/equiv,$(LAYOUT_RESULTS)/6_final.v,.,)

# ============================================================================
# Gate-level simulation
# ============================================================================

# Functional cell models, timing checks off. The typical-corner models are
# the only Verilog views that the platform ships.
ASAP7_CELL_DIR  = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
ASAP7_CELLS     = $(wildcard $(ASAP7_CELL_DIR)/asap7sc7p5t_*_RVT_TT_*.v) \
                  $(ASAP7_CELL_DIR)/empty.v

# $(1) netlist with its top renamed, $(2) testbench sources, $(3) top, $(4) plusargs
GATE_SIM        = poppy sim --threads 1 -nospecify $(GATE_PKG) $(1) $(ASAP7_CELLS) \
                  $(GATE_SHELL) $(2) --top $(3) \
                  $(foreach p,$(PARAMS_$(PNR_BUILD)),-G $(p)) --seed 1 $(4)
