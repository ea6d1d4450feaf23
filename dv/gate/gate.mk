# ============================================================================
# gate.mk : gate-level tests of the synthesized layout build
# ============================================================================

GATE_DV       := $(ROOT)/dv/gate
GATE_OUT      := $(PNR_DIR)/gate
GATE_SYNTH    := $(PNR_SYN)/fdb_top/summary.txt
GATE_DEFINES  := -DFDB_MAX_WIDTH=512 -DFDB_BAND=8 -DFDB_DEPTH_BITS=12
GATE_MODEL    := --max-width 512 --band 8 --depth-bits 12
GATE_SEED     ?= 1

# ASAP7 cell models. The platform's flip-flop models stand in for those of the
# kit, whose tables Verilator cannot read.
GATE_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS    := $(filter-out %_SEQ_RVT_TT_220101.v,$(wildcard $(GATE_CELL_DIR)/*_RVT_*.v)) \
                 $(GATE_CELL_DIR)/dff.v $(GATE_CELL_DIR)/empty.v
GATE_SOURCES  := $(PNR_SYN)/fdb_top/netlist.v $(GATE_CELLS) -f $(ROOT)/rtl/common/macros/macros.f

.PHONY: pnr-gate pnr-gate-general pnr-gate-xstart

pnr-gate: pnr-gate-general pnr-gate-xstart

# ----------------------------------------------------------------------------
# General scene through the top-level harness
# ----------------------------------------------------------------------------
# The position monitor is bound into the projective evaluator, which the flat
# netlist no longer has, so positions are not checked here (--pos-mask 0). The
# eye-row latency is left to the RTL tests.
$(GATE_OUT)/obj/Vfdb_top: $(GATE_SYNTH) $(TOP_CPP) $(TOP_MODEL) $(wildcard $(TOP_DV)/*.h) $(GATE_DV)/gate.mk
	@mkdir -p $(GATE_OUT)
	@echo "pnr-gate: build the harness around the netlist"
	@cd $(ROOT) && $(call team_verilate,$(TOP_VFLAGS) -Wno-lint -Wno-style -Mdir $(GATE_OUT)/obj \
	  $(GATE_DEFINES) -CFLAGS "$(TOP_CXXFLAGS) $(GATE_DEFINES)" rtl/common/fdb_pkg.sv $(GATE_SOURCES) \
	  $(TOP_CPP) $(TOP_MODEL)) > $(GATE_OUT)/build.log 2>&1 || { tail -n 40 $(GATE_OUT)/build.log; exit 1; }
	@touch $@

pnr-gate-general: $(GATE_OUT)/obj/Vfdb_top $(TOP_OUT)/fdb_ref
	@rm -rf $(GATE_OUT)/general && mkdir -p $(GATE_OUT)/general
	@echo "pnr-gate: general scene on the netlist"
	@$(PYTHON) $(ROOT)/dv/scenes/raycast.py --out $(GATE_OUT)/general --scene general \
	  --depth-bits 12 --band 8 > $(GATE_OUT)/general/scene.log 2>&1 \
	  || { cat $(GATE_OUT)/general/scene.log; exit 1; }
	@$(TOP_OUT)/fdb_ref $(GATE_MODEL) $(GATE_OUT)/general/general > $(GATE_OUT)/general/model.log 2>&1 \
	  || { cat $(GATE_OUT)/general/model.log; exit 1; }
	@$(call top_run,$(GATE_OUT)/obj,$(GATE_OUT)/general,--case $(GATE_OUT)/general/general --isp paced --pos-mask 0)

# ----------------------------------------------------------------------------
# Reset from X in the simulator
# ----------------------------------------------------------------------------
pnr-gate-xstart: $(GATE_SYNTH)
	@rm -rf $(GATE_OUT)/xstart && mkdir -p $(GATE_OUT)/xstart
	@echo "pnr-gate: reset from X on the netlist"
	@cd $(ROOT) && $(call team_sim_run,$(GATE_DV)/xstart.f,tb_xstart,$(GATE_SEED),$(GATE_DEFINES) -nospecify \
	  $(GATE_SOURCES)) > $(GATE_OUT)/xstart/run.log 2>&1 \
	  && grep -q '^PASS' $(GATE_OUT)/xstart/run.log \
	  && tail -n 3 $(GATE_OUT)/xstart/run.log \
	  || { grep -m 20 -i 'error' $(GATE_OUT)/xstart/run.log; tail -n 10 $(GATE_OUT)/xstart/run.log; exit 1; }
