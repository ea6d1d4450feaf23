# ============================================================================
# tools.mk : commands of the team's simulation and implementation tools
# ============================================================================

TEAM_SIM     ?= poppy
TEAM_SYNTH   ?= gatesyn
TEAM_PNR     ?= laypnr
TEAM_EQUIV   ?= eqcheck

# $(call team_sim_run,FILELIST,TOP,SEED,EXTRA) compiles and runs a testbench
team_sim_run = $(TEAM_SIM) sim -f $(1) --top $(2) --seed $(3) $(4)

# $(call team_elab,FILELIST,TOP,DEFINES) structural checks of a build
team_elab = $(TEAM_SYNTH) lint --top $(2) --rules chip --no-latches $(3) -f $(1)

# ----------------------------------------------------------------------------
# Synthesis and timing (settings in SYN_* of the environment, see syn/syn.mk)
# ----------------------------------------------------------------------------
# $(call team_synth,OUTDIR) builds SYN_TOP into OUTDIR/netlist.v
team_synth   = $(TEAM_SYNTH) tools/synth.tcl > $(1)/synth.log 2>&1

# $(call team_timing,OUTDIR) times OUTDIR/netlist.v and writes OUTDIR/summary.txt
team_timing  = $(TEAM_SYNTH) tools/timing.tcl > $(1)/timing.log 2>&1

# $(call team_estimate,OUTDIR) keeps the synthesis estimate of the layout
team_estimate = grep -h 'FLOW-04[012]' $(1)/synth.log > $(1)/estimate.txt || true

# $(call team_box_lib,TOP,DEFINES,FILELISTS,FILES,BOX,OUTDIR,MODEL) lists the
# black boxes of module BOX by their parameters and writes their pin models
# to OUTDIR/ram_boxes.lib (MODEL: options of tools/ram_box_lib.py)
team_box_lib = $(TEAM_SYNTH) ref --top $(1) $(addprefix -D,$(2)) --blackbox $(5) \
	--boxes-by-parameters --ignore-assertions $(addprefix -f ,$(3)) $(4) \
	-o $(6)/boxes_ref.v > $(6)/boxes_ref.log 2>&1 && \
	python3 tools/ram_box_lib.py $(6)/boxes_ref.v.boxes -o $(6)/ram_boxes.lib $(7)

# ----------------------------------------------------------------------------
# Equivalence of two RTL versions of one module
# ----------------------------------------------------------------------------
TEAM_EQUIV_LIBS ?= $(foreach lib,$(SYN_LIBS),$(if $(findstring fakeregfile,$(lib)),,$(lib)))

# $(call team_equiv_rtl,TOP,CLOCK,DEFINES,BOX,GOLD,GATE,DIR) synthesizes the
# GATE sources and proves the netlist equal to both the GOLD and the GATE RTL
# through equiv.sh, so the two RTL versions are equal. The design has one
# clock, which equiv.sh names. Only exit 0 of the checker is a proof.
team_equiv_rtl = rm -rf $(7) && mkdir -p $(7)/gold $(7)/gate && \
	$(TEAM_SYNTH) --top $(1) $(addprefix --lib ,$(TEAM_EQUIV_LIBS)) --threads 2 --same-polarity \
	  --stages $(7)/stages $(addprefix -D ,$(3)) --blackbox $(4) --boxes-by-parameters \
	  -o $(7)/net.v $(6) > $(7)/synth.log 2>&1 && \
	$(TEAM_SYNTH) ref --top $(1) $(addprefix -D ,$(3)) --blackbox $(4) --boxes-by-parameters \
	  -o $(7)/gold/ref.v $(5) > $(7)/gold_ref.log 2>&1 && \
	$(TEAM_SYNTH) ref --top $(1) $(addprefix -D ,$(3)) --blackbox $(4) --boxes-by-parameters \
	  -o $(7)/gate/ref.v $(6) > $(7)/gate_ref.log 2>&1 && \
	EQUIV_WALL_S=900 $(call team_equiv,$(7)/gold,$(1),$(7)/net.v,$(7)/stages,$(TEAM_EQUIV_LIBS)) && \
	EQUIV_WALL_S=900 $(call team_equiv,$(7)/gate,$(1),$(7)/net.v,$(7)/stages,$(TEAM_EQUIV_LIBS))

# $(call team_equiv_verdict,DIR) prints the verdict lines of both checks
team_equiv_verdict = grep -h 'Verdict:' $(1)/gold/equiv.log $(1)/gate/equiv.log 2>/dev/null | sed 's/^.*Verdict: //' | cut -c1-60

# ----------------------------------------------------------------------------
# Presence of the tools a run needs
# ----------------------------------------------------------------------------
.PHONY: check-tools
check-tools:
	@for tool in $(TEAM_SIM) $(TEAM_SYNTH) $(TEAM_EQUIV) verilator verilator_coverage slang sby; do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

# $(call team_verilate,ARGS) builds a Verilator-style C++ harness in the team simulator
team_verilate = $(TEAM_SIM) verilate $(1)

# ----------------------------------------------------------------------------
# Layout and equivalence
# ----------------------------------------------------------------------------
TEAM_PNR_EXE  = $(shell command -v $(TEAM_PNR))

# $(call team_flow,WORKDIR,CONFIG,CORES,SETTINGS) runs the stock flow to GDS with
# the router. The flow is its own make, so none of this make's flags reach it.
team_flow = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make --no-print-directory \
	-f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(2) WORK_HOME=$(1) \
	OPENROAD_EXE=$(TEAM_PNR_EXE) NUM_CORES=$(3) $(4)

# $(call team_equiv_ref,TOP,DEFINES,FILELISTS,LIBS,OUTDIR) writes the RTL reference
# OUTDIR/ref.v, with every macro of LIBS kept as a box
team_equiv_ref = $(TEAM_SYNTH) ref --top $(1) $(addprefix -D,$(2)) $(addprefix --lib ,$(4)) \
	--ignore-assertions $(addprefix -f ,$(3)) -o $(5)/ref.v --findings $(5)/ref_findings.txt \
	> $(5)/ref.log 2>&1

# $(call team_equiv,OUTDIR,TOP,NETLIST,STAGES,LIBS) proves NETLIST equal to OUTDIR/ref.v
team_equiv = TEAM_EQUIV=$(TEAM_EQUIV) tools/equiv.sh $(1) $(2) $(3) $(4) $(5)
