# ============================================================================
# flow.mk : simulator, elaboration and synthesis commands
# ============================================================================

FLOW_TOOLS      = poppy gatesyn

# ============================================================================
# Simulation
# ============================================================================

# One thread each, because the regression runs many simulations side by side
SIM_RUN         = poppy sim --threads 1 {sources} --top {top} {params} \
                  --seed {seed} +TEST={test} +SEED={seed} --status {status}
SIM_PARAM       = -G {name}={value}
SIM_BUILD_ERROR = ^refused

# ============================================================================
# Elaboration check
# ============================================================================

ELAB_CMD        = gatesyn lint --top $(TOP) --rules chip --no-latches \
                  --blackbox fw_clkgate --blackbox $(RAM_MACRO) \
                  --ours $(RAM_MODEL) -f $(RTL_F)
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

SYNTH_ENV       = TMPDIR=/tmp \
                  SYNTH_TOP=$(TOP) \
                  SYNTH_FILE_LIST=$(RTL_F) \
                  SYNTH_SDC=$(SDC) \
                  SYNTH_LIBS="$(ASAP7_SS_LIBS) $(ASAP7_LIB_DIR)/$(RAM_MACRO).lib" \
                  SYNTH_DONT_USE="*x1p*_ASAP7* *xp*_ASAP7* SDF*" \
                  SYNTH_DEFINES="FW_ASIC_CELLS" \
                  SYNTH_MACRO="$(RAM_MACRO)" \
                  SYNTH_THREADS=$(JOBS) \
                  SYNTH_OUT=$(SYNTH_DIR)
SYNTH_CMD       = $(SYNTH_ENV) gatesyn --run-record $(SYNTH_DIR)/run.json \
                  tools/synth.tcl
