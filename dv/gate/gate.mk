# ============================================================================
# gate.mk : gate-level tests of the synthesized layout build
# ============================================================================

GATE_DV       := $(ROOT)/dv/gate
GATE_OUT      := $(PNR_DIR)/gate
GATE_SYNTH    := $(PNR_SYN)/fdb_top/summary.txt
GATE_DEFINES  := -DFDB_MAX_WIDTH=512 -DFDB_BAND=8 -DFDB_DEPTH_BITS=12 -DFDB_MESH_ROWS=8
GATE_MODEL    := --max-width 512 --band 8 --depth-bits 12
GATE_SEED     ?= 1

# The simulator's harness build starts one compiler per core unless told, and
# its front end alone needs about 6 GB for this netlist, so the C++ compile is
# held to two jobs.
GATE_BUILD_JOBS ?= 2

# ASAP7 cell models. The platform's flip-flop models stand in for those of the
# kit, whose tables Verilator cannot read.
GATE_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS    := $(filter-out %_SEQ_RVT_TT_220101.v,$(wildcard $(GATE_CELL_DIR)/*_RVT_*.v)) \
                 $(GATE_CELL_DIR)/dff.v $(GATE_CELL_DIR)/empty.v
GATE_SOURCES  := $(PNR_SYN)/fdb_top/netlist.v $(GATE_CELLS) -f $(ROOT)/rtl/common/macros/macros.f

.PHONY: pnr-gate pnr-gate-general pnr-gate-xstart

pnr-gate: pnr-gate-general pnr-gate-xstart

# ----------------------------------------------------------------------------
# Scenes through the top-level harness
# ----------------------------------------------------------------------------
# Besides the samples, the harness checks every write address against the eye
# planes, the eye row counters with their latency, and each DONE_INFO entry.
# The position monitor is bound into the projective evaluator, which the flat
# netlist no longer has, so positions are not checked (--pos-mask 0).
$(GATE_OUT)/obj/Vfdb_top: $(GATE_SYNTH) $(TOP_CPP) $(TOP_MODEL) $(wildcard $(TOP_DV)/*.h) $(GATE_DV)/gate.mk
	@mkdir -p $(GATE_OUT)
	@echo "pnr-gate: build the harness around the netlist"
	@cd $(ROOT) && $(call team_verilate,$(TOP_VFLAGS) --build-jobs $(GATE_BUILD_JOBS) -Wno-lint -Wno-style -Mdir $(GATE_OUT)/obj \
	  $(GATE_DEFINES) -CFLAGS "$(TOP_CXXFLAGS) $(GATE_DEFINES)" rtl/common/fdb_pkg.sv $(GATE_SOURCES) \
	  $(TOP_CPP) $(TOP_MODEL)) > $(GATE_OUT)/build.log 2>&1 || { tail -n 40 $(GATE_OUT)/build.log; exit 1; }
	@touch $@

# $(call gate_scene,TEST,SCENE) renders SCENE into TEST's folder
gate_scene = rm -rf $(GATE_OUT)/$(1) && mkdir -p $(GATE_OUT)/$(1) && \
	$(PYTHON) $(ROOT)/dv/scenes/raycast.py --out $(GATE_OUT)/$(1) --scene $(2) \
	  --depth-bits 12 --band 8 > $(GATE_OUT)/$(1)/scene.log 2>&1 \
	  || { cat $(GATE_OUT)/$(1)/scene.log; exit 1; }

# $(call gate_model,CASE,LOG) runs the reference model on CASE
gate_model = $(TOP_OUT)/fdb_ref $(GATE_MODEL) $(1) > $(2) 2>&1 || { cat $(2); exit 1; }

# $(call gate_counts,TEST,CASE) fails unless the harness compared every frame,
# DONE_INFO entry and eye row of CASE, and saw write bursts
gate_counts = jobs=$$(ls $(2)/job*.txt | wc -l); \
	rows=$$(awk '$$1 == "HEIGHT" { rows += 2 * $$2 } END { print rows + 0 }' $(2)/job*.txt); \
	awk -v jobs=$$jobs -v rows=$$rows '{ value[$$1] = $$2 } END { \
	  ok = value["frames_compared"] == jobs && value["done_info_compared"] == jobs && rows > 0 && \
	       value["eye_rows_checked"] == rows && value["write_bursts"] > 0 && value["bytes_written_outside"] == 0; \
	  printf "pnr-gate: $(1) compared %d frames, %d DONE_INFO entries, %d of %d eye rows and %d write bursts\n", \
	    value["frames_compared"], value["done_info_compared"], value["eye_rows_checked"], rows, value["write_bursts"]; \
	  exit !ok }' $(GATE_OUT)/$(1)/report.txt \
	|| { echo "pnr-gate: $(1) FAIL, the harness did not check every frame, DONE_INFO entry and eye row"; exit 1; }

pnr-gate-general: $(GATE_OUT)/obj/Vfdb_top $(TOP_OUT)/fdb_ref
	@echo "pnr-gate: general scene on the netlist"
	@$(call gate_scene,general,general)
	@$(call gate_model,$(GATE_OUT)/general/general,$(GATE_OUT)/general/model.log)
	@$(call top_run,$(GATE_OUT)/obj,$(GATE_OUT)/general,--case $(GATE_OUT)/general/general --isp paced \
	  --check-latency --pos-mask 0)
	@$(call gate_counts,general,$(GATE_OUT)/general/general)
	@echo "pnr-gate: read and write errors on the netlist"
	@$(call gate_scene,errors,invalid_row)
	@mkdir -p $(GATE_OUT)/errors/zeroed
	@cp $(GATE_OUT)/errors/invalid_row/job*.txt $(GATE_OUT)/errors/invalid_row/t*.raw $(GATE_OUT)/errors/zeroed/
	@$(GATE_OUT)/obj/Vfdb_top --case $(GATE_OUT)/errors/invalid_row --prepare-error-case $(GATE_OUT)/errors/zeroed \
	  $(TOP_RD_ERRORS)
	@$(call gate_model,$(GATE_OUT)/errors/zeroed,$(GATE_OUT)/errors/model.log)
	@$(call top_run,$(GATE_OUT)/obj,$(GATE_OUT)/errors,--case $(GATE_OUT)/errors/invalid_row \
	  --expect $(GATE_OUT)/errors/zeroed $(TOP_RD_ERRORS) --pos-mask 0)
	@$(call gate_counts,errors,$(GATE_OUT)/errors/invalid_row)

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
