# ============================================================================
# gate.mk : gate-level tests of the synthesized layout build
# ============================================================================

GATE_DV       := $(ROOT)/dv/gate
GATE_OUT      := $(PNR_DIR)/gate
GATE_SYNTH    := $(PNR_SYN)/fdb_top/summary.txt
GATE_DEFINES  := $(call top_defines,layout)
GATE_MODEL    := $(call top_model_opt,layout)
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

# $(call gate_scene,TEST,SCENE[,SCENE_OPTIONS]) renders SCENE into TEST's folder
gate_scene = rm -rf $(GATE_OUT)/$(1) && mkdir -p $(GATE_OUT)/$(1) && \
	$(PYTHON) $(ROOT)/dv/scenes/raycast.py --out $(GATE_OUT)/$(1) --scene $(2) $(3) \
	  --depth-bits $(call top_field,layout,4) --band $(call top_field,layout,3) \
	  --mesh-rows $(call top_field,layout,5) > $(GATE_OUT)/$(1)/scene.log 2>&1 \
	  || { cat $(GATE_OUT)/$(1)/scene.log; exit 1; }

# $(call gate_model,CASE,LOG) runs the reference model on CASE
gate_model = $(TOP_OUT)/fdb_ref $(GATE_MODEL) $(1) > $(2) 2>&1 || { cat $(2); exit 1; }

# $(call gate_counts,TEST,CASE) fails unless the harness compared every frame,
# DONE_INFO entry and eye row of CASE, and saw write bursts. A job with the
# mesh registers writes OUT_HEIGHT rows per eye.
gate_counts = jobs=$$(ls $(2)/job*.txt | wc -l); \
	rows=$$(awk '$$1 == "HEIGHT" { height[FILENAME] = $$2 } $$1 == "OUT_HEIGHT" { out[FILENAME] = $$2 } \
	  END { for (f in height) rows += 2 * (f in out ? out[f] : height[f]); print rows + 0 }' $(2)/job*.txt); \
	awk -v jobs=$$jobs -v rows=$$rows '{ value[$$1] = $$2 } END { \
	  ok = value["frames_compared"] == jobs && value["done_info_compared"] == jobs && rows > 0 && \
	       value["eye_rows_checked"] == rows && value["write_bursts"] > 0 && value["bytes_written_outside"] == 0; \
	  printf "pnr-gate: $(1) compared %d frames, %d DONE_INFO entries, %d of %d eye rows and %d write bursts\n", \
	    value["frames_compared"], value["done_info_compared"], value["eye_rows_checked"], rows, value["write_bursts"]; \
	  printf "pnr-gate: $(1) CNT_BAND %d, CNT_WIN %d, %d source pixels to the z-test in the model, %d mesh bursts\n", \
	    value["cnt_band"], value["cnt_win"], value["model_ztests"], value["mesh_bursts"]; \
	  exit !ok }' $(GATE_OUT)/$(1)/report.txt \
	|| { echo "pnr-gate: $(1) FAIL, the harness did not check every frame, DONE_INFO entry and eye row"; exit 1; }

# $(call gate_report_check,TEST,AWK CONDITION) fails unless the report values meet the condition
gate_report_check = awk '{ value[$$1] = $$2 } END { exit !($(2)) }' $(GATE_OUT)/$(1)/report.txt \
	|| { echo 'pnr-gate: $(1) FAIL, the report does not meet $(2)'; exit 1; }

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
# Scenes posed for the layout build
# ----------------------------------------------------------------------------
# The general scene above was posed for BAND 32, so at BAND 8 a quarter of its
# forward pixels are band drops. Sized for BAND 8, every row shift stays
# within 0.7 of the band, so no pixel may be dropped. The mesh scene runs a
# minifying mesh and then a radial one whose row range fills the ring of
# MESH_ROWS 8. Frames are 512 x 128, the top-level tests' size for the layout
# build, which keeps each run within about 15 minutes.

# $(call gate_test,TEST,SCENE,OPTIONS,SCENE_OPTIONS,AWK CONDITION ON THE REPORT)
define gate_test
.PHONY: pnr-gate-$(1)
pnr-gate: pnr-gate-$(1)
pnr-gate-$(1): $(GATE_OUT)/obj/Vfdb_top $(TOP_OUT)/fdb_ref
	@echo "pnr-gate: $(1) ($(2) scene) on the netlist"
	@$$(call gate_scene,$(1),$(2),$(4))
	@$$(call gate_model,$(GATE_OUT)/$(1)/$(2),$(GATE_OUT)/$(1)/model.log)
	@$$(call top_run,$(GATE_OUT)/obj,$(GATE_OUT)/$(1),--case $(GATE_OUT)/$(1)/$(2) $(3) --pos-mask 0)
	@$$(call gate_counts,$(1),$(GATE_OUT)/$(1)/$(2))
	@$$(call gate_report_check,$(1),$(5))
endef

$(eval $(call gate_test,band8,general,$(TOP_PACED),$(MESH_LAYOUT),value["cnt_band"] == 0 && value["model_ztests"] > 0))
$(eval $(call gate_test,mesh,mesh,$(TOP_PACED),--mesh minify$$(comma)radial $(MESH_LAYOUT),\
  value["mesh_bursts"] > 0 && value["cover_mesh_ring_limit_rows"] > 0 && value["cover_mesh_smaller_frames"] > 0))

# A fast head turn at STRIP_MIN: two frames of eight strips at 128 x 256, the
# first turning in yaw and the second in pitch across the readout, each strip
# with poses of its own. The timing scene of the strip tests, checked here for
# eye-row latency against the paced ISP.
$(eval $(call gate_test,strip,strips_frames,$(TOP_PACED),$(STRIP_TIME_LAYOUT) --frames 2,\
  value["pose_bursts"] > 0 && value["cover_strip_frames"] == 2 && value["model_ztests"] > 0))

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
