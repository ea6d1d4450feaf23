# ============================================================================
# mesh.mk : top-level tests of the mesh output grid
# ============================================================================

# Each test renders the mesh scene with one job per listed mesh kind ("off"
# disables the mesh of that job), runs the model on it and then the harness.
# Frames are 256 or 512 pixels wide with 128 rows, or the full 2048 pixels of
# the default build, except where a mesh needs more rows.
MESH_SMALL   := --width 256 --height 128
MESH_LAYOUT  := --width 512 --height 128
MESH_DEFAULT := --width 2048 --height 128
comma        := ,

# $(call mesh_model_check,TEST,AWK CONDITION,WHAT) fails unless the model's counters over the
# case's jobs meet the condition (flag, drops, pace0, pace1)
mesh_model_check = awk '$$$$1 == "MESH_FLAG" && $$$$2 != 0 { flag = 1 } $$$$1 == "MESH_DROPS" { drops += $$$$2 } \
                     $$$$1 == "MESH_PACE0" && $$$$2 != 0 { pace0 = 1 } $$$$1 == "MESH_PACE1" && $$$$2 != 0 { pace1 = 1 } \
                     END { exit !($(2)) }' $(TOP_OUT)/$(1)/mesh/m*_counters.txt \
                   || { echo "test-top: $(1) FAIL, the model's mesh counters do not meet $(3)"; exit 1; }

# $(call mesh_report_check,TEST,KEY,WHAT) fails unless the harness report counts KEY
mesh_report_check = awk '$$$$1 == "$(2)" && $$$$2 > 0 { hit = 1 } END { exit !hit }' $(TOP_OUT)/$(1)/report.txt \
                    || { echo "test-top: $(1) FAIL, the run shows no $(3)"; exit 1; }

# One line of figures per test, from the harness report and the model counters
mesh_figures = awk -v name=$(1) '/^frame_time_ratio/ { ratio = $$$$2 } /^latency_rows_max/ { latency = $$$$2 } \
                 /^position_error_max_px/ { pos = $$$$2 } /^psnr_margin_min_db/ { psnr = $$$$2 } \
                 FILENAME ~ /counters/ && $$$$1 == "MESH_DROPS" { drops += $$$$2 } \
                 FILENAME ~ /counters/ && $$$$1 == "MESH_FLAG" { flag += $$$$2 } \
                 FILENAME ~ /counters/ && $$$$1 ~ /^MESH_PACE/ { pace += $$$$2 } \
                 END { printf "test-top: %s figures: frame time %s of W x H, latency %s rows, position error %s px, " \
                       "Y-PSNR margin %s dB, mesh drops %d, mesh flags %d, pace flags %d\n", \
                       name, ratio, latency, pos, psnr, drops, flag, pace }' $(2)/report.txt $(TOP_OUT)/$(1)/mesh/m*_counters.txt

# $(call mesh_run_check,NAME,CONFIG,FOLDER,OPTIONS,CHECK) runs the harness on the case, as a known
# failure if listed, and then CHECK
mesh_run_check = $$(call top_checked_run,$(1),$(TOP_OUT)/$(2)/obj,$(3),$(4)) && $(5)

# $(call mesh_run,NAME,CONFIG,FOLDER,OPTIONS) runs the harness on the case, as a known failure if listed
mesh_run = $(call mesh_run_check,$(1),$(2),$(3),$(4),true)

# $(call mesh_key,CONFIG,KINDS,SCENE_OPTIONS) names the shared case of the mesh scene
mesh_key = $(call top_case_key,$(1),mesh,--mesh $(2) $(3))

# $(call mesh_case,CONFIG,KINDS,SCENE_OPTIONS) defines the shared case
mesh_case = $(call top_case_rule,$(call mesh_key,$(1),$(2),$(3)),$(1),mesh,--mesh $(2) $(3))

# $(call mesh_scene,NAME,CONFIG,KINDS,SCENE_OPTIONS) links the shared case into the test folder
define mesh_scene
	@rm -rf $(TOP_OUT)/$(1) && mkdir -p $(TOP_OUT)/$(1)
	@echo "test-top: $(1) ($(3) mesh, build $(2))"
	@$(call top_case_link,$(1),$(call mesh_key,$(2),$(3),$(4)),mesh)
endef

# $(call mesh_plain,NAME,CONFIG,SED) copies the case with its job files edited by SED and without
# knots into FOLDER/plain, runs the model on it, and fails unless both give the same eye planes
define mesh_plain
	@mkdir -p $(TOP_OUT)/$(1)/plain && cp $(TOP_OUT)/$(1)/mesh/job*.txt $(TOP_OUT)/$(1)/mesh/[rt]*.raw $(TOP_OUT)/$(1)/plain/
	@sed -i $(3) $(TOP_OUT)/$(1)/plain/job*.txt
	@$(TOP_OUT)/fdb_ref $(call top_model_opt,$(2)) $(TOP_OUT)/$(1)/plain > $(TOP_OUT)/$(1)/plain.log 2>&1 \
	  || { cat $(TOP_OUT)/$(1)/plain.log; exit 1; }
	@for f in $(TOP_OUT)/$(1)/mesh/m*_[yc].raw; do cmp -s $$$$f $(TOP_OUT)/$(1)/plain/$$$${f##*/} || \
	  { echo "test-top: $(1) FAIL, the model's $$$${f##*/} differs from the case without the mesh"; exit 1; }; done
endef

# $(call mesh_test,NAME,CONFIG,KINDS,SCENE_OPTIONS,OPTIONS[,MODEL CHECK[,SECOND OPTIONS[,REPORT KEY]]])
# The second run, in FOLDER/second, serves a frame-time check that needs the ISP to deliver in bursts.
define mesh_test
$(call mesh_case,$(2),$(3),$(4))
.PHONY: test-top-$(1)
$(call top_goal,$(1),$(2))
test-top-$(1): top-build-$(2) top-case-$(call mesh_key,$(2),$(3),$(4))
$(call mesh_scene,$(1),$(2),$(3),$(4))
	@$(if $(6),$(call mesh_model_check,$(1),$(6),'$(6)'),true)
	@$(call mesh_run,$(1),$(2),$(TOP_OUT)/$(1),--case $(TOP_OUT)/$(1)/mesh $(5))
	@$(call mesh_figures,$(1),$(TOP_OUT)/$(1)) | tee $(TOP_OUT)/$(1)/figures.txt
	@$(if $(8),$(call mesh_report_check,$(1),$(8),$(8)),true)
	@$(if $(7),mkdir -p $(TOP_OUT)/$(1)/second && $(call mesh_run,$(1),$(2),$(TOP_OUT)/$(1)/second,--case $(TOP_OUT)/$(1)/mesh $(7)),true)
	@$(if $(7),$(call mesh_figures,$(1),$(TOP_OUT)/$(1)/second) | sed 's/figures/figures (second run)/',true)
endef

TOP_PACED    := --isp paced --check-latency
TOP_BURST    := --isp burst --check-frame-time

# ----------------------------------------------------------------------------
# Mesh disabled and identity mesh
# ----------------------------------------------------------------------------
# With the mesh disabled the harness writes OUT_SIZE and the mesh planes with
# values that an enabled push would refuse. Both cases must give the model the
# eye planes of the same case without mesh registers, or with the mesh off.
MESH_STRIP   := -e '/^MESH_EN/d' -e '/^OUT_/d' -e '/^PLANE1[01]_/d'
MESH_DISABLE := -e 's/^MESH_EN 1/MESH_EN 0/'

define mesh_plain_tests
$(call mesh_case,b32d12,off,$(MESH_SMALL))
$(call mesh_case,b32d12,identity,$(MESH_SMALL))
.PHONY: test-top-mesh-off test-top-mesh-identity
$(call top_goal,mesh-off,b32d12)
$(call top_goal,mesh-identity,b32d12)

test-top-mesh-off: top-build-b32d12 top-case-$(call mesh_key,b32d12,off,$(MESH_SMALL)) $(TOP_OUT)/fdb_ref
$(call mesh_scene,mesh-off,b32d12,off,$(MESH_SMALL))
$(call mesh_plain,mesh-off,b32d12,$(MESH_STRIP))
	@$(call mesh_run,mesh-off,b32d12,$(TOP_OUT)/mesh-off,--case $(TOP_OUT)/mesh-off/mesh $(TOP_PACED) --garbage-out-size)

test-top-mesh-identity: top-build-b32d12 top-case-$(call mesh_key,b32d12,identity,$(MESH_SMALL)) $(TOP_OUT)/fdb_ref
$(call mesh_scene,mesh-identity,b32d12,identity,$(MESH_SMALL))
$(call mesh_plain,mesh-identity,b32d12,$(MESH_DISABLE))
	@$(call mesh_run,mesh-identity,b32d12,$(TOP_OUT)/mesh-identity,--case $(TOP_OUT)/mesh-identity/mesh \
	  --expect $(TOP_OUT)/mesh-identity/plain $(TOP_PACED))
endef

$(eval $(call mesh_plain_tests))

# ----------------------------------------------------------------------------
# Lens pre-distortion
# ----------------------------------------------------------------------------
# The radial strength fills the ring at each build: the widest clamped row
# range is at most ZROWS - 1 rows. At 256 pixels and MESH_ROWS 64 the range
# cannot reach the ring, and the strength is capped at k = 0.5. The b32d12 test
# starts the ISP late, and the knots must be requested before any reference row.
# Radial meshes at the ring's limit are held to frame time and latency even
# where the model raises the pace flag for them.
# Known failures: a radial mesh at the ring's limit falls behind the forward
# path and misses the latency and frame time targets at the default build and
# the frame time target at the layout build (doc/known_issues.rst)
TOP_KNOWN_FAIL += mesh-radial-default:latency mesh-radial-default:frame-time mesh-radial-layout:frame-time

# Known failure: at the default build a range of ZROWS rows near the foot of
# the frame leaves more rows to walk after the last reference row than the
# latency target allows (doc/known_issues.rst)
TOP_KNOWN_FAIL += mesh-zrows:latency

$(eval $(call mesh_test,mesh-radial,b32d12,radial,$(MESH_SMALL),--isp paced --isp-delay 20000 --check-mesh-ahead))
$(eval $(call mesh_test,mesh-radial8,b8d8,radial,$(MESH_SMALL),--isp paced))
$(eval $(call mesh_test,mesh-radial-default,default,radial$(comma)radial,$(MESH_DEFAULT),$(TOP_PACED) --pace-targets,,\
  $(TOP_BURST) --pace-targets,cover_mesh_ring_limit_rows))
$(eval $(call mesh_test,mesh-radial-layout,layout,radial$(comma)radial,$(MESH_LAYOUT),$(TOP_PACED) --pace-targets,,\
  $(TOP_BURST) --pace-targets,cover_mesh_ring_limit_rows))
$(eval $(call mesh_test,mesh-frames,b32d12,radial$(comma)radial$(comma)radial,$(MESH_SMALL),--isp burst))
$(eval $(call mesh_test,mesh-pincushion,b32d12,pincushion,$(MESH_SMALL),$(TOP_PACED)))

# ----------------------------------------------------------------------------
# Minification and offsets
# ----------------------------------------------------------------------------
# The separable minifying mesh has unit scale at the centre and halves the
# output in both directions. The 16x mesh needs 256 rows for 16 output rows.
$(eval $(call mesh_test,mesh-minify-default,default,minify$(comma)minify,$(MESH_DEFAULT),$(TOP_PACED),,$(TOP_BURST)))
$(eval $(call mesh_test,mesh-minify-layout,layout,minify$(comma)minify,$(MESH_LAYOUT),$(TOP_PACED),,$(TOP_BURST)))
$(eval $(call mesh_test,mesh-minify16,b32d12,minify16,--width 256 --height 256,$(TOP_PACED)))

# p = (X, Y + 40), and a centred inset half as wide at Y + 512, whose 64
# output rows need a frame of 576 rows. The inset runs 256 pixels wide at the
# default build, because the release order it checks does not depend on the
# width, and 2048 x 576 took eight times as long.
$(eval $(call mesh_test,mesh-offset40-default,default,offset40,$(MESH_DEFAULT),$(TOP_PACED)))
$(eval $(call mesh_test,mesh-offset40-layout,layout,offset40,$(MESH_LAYOUT),$(TOP_PACED)))
$(eval $(call mesh_test,mesh-offset512-default,default,offset512,--width 256 --height 576,$(TOP_PACED)))
$(eval $(call mesh_test,mesh-offset512-layout,layout,offset512,--width 512 --height 576,$(TOP_PACED)))

# ----------------------------------------------------------------------------
# Ring limits
# ----------------------------------------------------------------------------
# Slanted meshes whose row range is exactly ZROWS rows (held whole) and
# ZROWS + 1 rows (flag and drops), and a mesh rolled until its range exceeds
# the ring by 8 rows.
$(eval $(call mesh_test,mesh-zrows,default,zrows,$(MESH_DEFAULT),$(TOP_PACED),!flag && drops == 0))
$(eval $(call mesh_test,mesh-zrows1,layout,zrows1,$(MESH_LAYOUT),--isp paced,flag && drops > 0))
$(eval $(call mesh_test,mesh-rolled32,b32d12,rolled,$(MESH_SMALL),--isp paced,flag && drops > 0))
$(eval $(call mesh_test,mesh-rolled8,b8d8,rolled,$(MESH_SMALL),--isp paced,flag && drops > 0))
$(eval $(call mesh_test,mesh-back,b32d12,back,$(MESH_SMALL),--isp paced,flag && drops > 0))

# ----------------------------------------------------------------------------
# Placement of the two eyes
# ----------------------------------------------------------------------------
# The apart meshes put eye 1 half a frame (64 rows) below eye 0, beyond the
# ring of the b8d8 build. The guard-band mesh magnifies eye 0 by 1.25 and
# must raise the pace flag of eye 0 only; its frame time is reported.
$(eval $(call mesh_test,mesh-partial,b32d12,partial,$(MESH_SMALL),$(TOP_PACED),,,cover_mesh_outside_pixels))
$(eval $(call mesh_test,mesh-apart,b8d8,apart,$(MESH_SMALL),--isp paced))
$(eval $(call mesh_test,mesh-guard,b8d8,guard$(comma)guard,$(MESH_SMALL),--isp burst,pace0 && !pace1))

# ----------------------------------------------------------------------------
# Frames with no lit row
# ----------------------------------------------------------------------------
# Two jobs map every output pixel of both eyes 256 rows below the view, so
# they need no reference row, and two ordinary jobs follow, all queued. The
# ISP starts late, and the write side finishes both unlit frames before the
# forward path has had a row of the first.
$(eval $(call mesh_test,mesh-unlit,b32d12,unlit$(comma)unlit$(comma)identity$(comma)off,$(MESH_SMALL),\
  $(TOP_PACED) --isp-delay 100000))

# ----------------------------------------------------------------------------
# Errors, job changes and reset
# ----------------------------------------------------------------------------
# Failed mesh bursts read as zero, so the model runs on the case with those
# knots zeroed. The change test queues a disabled job, a minified job and a
# partly outside job behind a radial one, each later frame delivered late.
MESH_RD_ERRORS := --rd-err 0:10:1:0 --rd-err 0:11:2:0 --rd-err 0:2:40:0

# $(call mesh_zeroed,NAME,CONFIG,ERRORS) runs the model on a copy of the case whose failed bursts are zeroed
define mesh_zeroed
	@mkdir -p $(TOP_OUT)/$(1)/zeroed
	@cp $(TOP_OUT)/$(1)/mesh/job*.txt $(TOP_OUT)/$(1)/mesh/t*.raw $(TOP_OUT)/$(1)/zeroed/
	@$(TOP_OUT)/$(2)/obj/Vfdb_top --case $(TOP_OUT)/$(1)/mesh \
	  --prepare-error-case $(TOP_OUT)/$(1)/zeroed $(3)
	@$(TOP_OUT)/fdb_ref $(call top_model_opt,$(2)) $(TOP_OUT)/$(1)/zeroed \
	  > $(TOP_OUT)/$(1)/model.log 2>&1 || { cat $(TOP_OUT)/$(1)/model.log; exit 1; }
endef

# $(call mesh_error_test,NAME,CONFIG,KINDS,SCENE_OPTIONS,ERRORS,FAILED BURSTS)
define mesh_error_test
$(call mesh_case,$(2),$(3),$(4))
.PHONY: test-top-$(1)
$(call top_goal,$(1),$(2))
test-top-$(1): top-build-$(2) top-scene-$(call mesh_key,$(2),$(3),$(4)) $(TOP_OUT)/fdb_ref
$(call mesh_scene,$(1),$(2),$(3),$(4))
$(call mesh_zeroed,$(1),$(2),$(5))
	@$(call mesh_run_check,$(1),$(2),$(TOP_OUT)/$(1),--case $(TOP_OUT)/$(1)/mesh --expect $(TOP_OUT)/$(1)/zeroed \
	  --isp paced $(5),{ awk '$$$$1 == "mesh_read_errors" && $$$$2 == $(6) { hit = 1 } END { exit !hit }' \
	  $(TOP_OUT)/$(1)/report.txt || { echo "test-top: $(1) FAIL$(comma) $(6) mesh bursts should have failed"; false; }; })
endef

$(eval $(call mesh_error_test,mesh-readerror,b32d12,radial,$(MESH_SMALL),$(MESH_RD_ERRORS),2))

# Job 0 lights its output rows through row 32 and leaves the rows below unlit,
# so its reverse warpers hold the texture band's free limit until they finish
# the frame, after its last depth burst. Its last read burst is then CbCr row 35
# of reference 1, which its output does not need, and that burst fails after
# 2,000 cycles. The harness fails unless it is the job's last read burst, and
# DONE_INFO must give RD_ERR to job 0 and not to job 2, the next job of the
# same bank.
MESH_LATE_KINDS := upper$(comma)off$(comma)off
MESH_LATE_SCENE := --width 64 --height 72
MESH_LATE_ERROR := --rd-err 0:4:35:0 --rd-slow 0:4:35:0:2000

define mesh_late_error_test
$(call mesh_case,b8d8,$(MESH_LATE_KINDS),$(MESH_LATE_SCENE))
.PHONY: test-top-mesh-lateerror
$(call top_goal,mesh-lateerror,b8d8)
test-top-mesh-lateerror: top-build-b8d8 top-scene-$(call mesh_key,b8d8,$(MESH_LATE_KINDS),$(MESH_LATE_SCENE)) $(TOP_OUT)/fdb_ref
$(call mesh_scene,mesh-lateerror,b8d8,$(MESH_LATE_KINDS),$(MESH_LATE_SCENE))
$(call mesh_zeroed,mesh-lateerror,b8d8,$(MESH_LATE_ERROR))
	@$(call mesh_run_check,mesh-lateerror,b8d8,$(TOP_OUT)/mesh-lateerror,--case $(TOP_OUT)/mesh-lateerror/mesh \
	  --expect $(TOP_OUT)/mesh-lateerror/zeroed --isp burst $(MESH_LATE_ERROR),\
	  grep -E "of latency|last read burst|the RLAST of" $(TOP_OUT)/mesh-lateerror/run.log) \
	  || { grep -E "of latency|last read burst|the RLAST of" $(TOP_OUT)/mesh-lateerror/run.log; false; }
endef

$(eval $(call mesh_late_error_test))

# ----------------------------------------------------------------------------
# Meshes with strips
# ----------------------------------------------------------------------------
# Every job is a yaw turn across the readout with strips at STRIP_MIN. At the
# layout build the mesh at the ring's limit, a range wider than the ring and a
# mesh that goes back run on 128 x 128 frames (four strips). The offset mesh
# on eye 1 and the crop meshes finish both eyes' frames while later strips of
# the frame are still to be formed, three frames of 128 x 256 back to back
# (eight strips each). At the default build a failed knot burst of each eye
# sends rows back above released rows on 256 x 512 frames (four strips).
MESH_STRIPS_LAYOUT := --width 128 --height 128 --strips yaw
MESH_STRIPS_TALL   := --width 128 --height 256 --strips yaw
MESH_STRIPS_ERRORS := --rd-err 0:10:14:0 --rd-err 0:11:6:0

$(eval $(call mesh_test,strip-zrows-layout,layout,zrows,$(MESH_STRIPS_LAYOUT),--isp paced,!flag && drops == 0))
$(eval $(call mesh_test,strip-rolled-layout,layout,rolled,$(MESH_STRIPS_LAYOUT),--isp paced,flag && drops > 0))
$(eval $(call mesh_test,strip-back-layout,layout,back,$(MESH_STRIPS_LAYOUT),--isp paced,flag && drops > 0))
$(eval $(call mesh_test,strip-offset-layout,layout,offset1$(comma)offset1$(comma)offset1,$(MESH_STRIPS_TALL),--isp burst))
$(eval $(call mesh_test,strip-crop-layout,layout,crop$(comma)crop$(comma)crop,$(MESH_STRIPS_TALL),--isp burst))
$(eval $(call mesh_error_test,strip-knotback-default,default,identity,--width 256 --height 512 --strips yaw,\
  $(MESH_STRIPS_ERRORS),2))

$(eval $(call mesh_test,mesh-change,b32d12,radial$(comma)off$(comma)minify$(comma)partial,$(MESH_SMALL),\
  --isp burst --late-from 1 --late-delay 2000 --late-pace 400))
$(eval $(call mesh_test,mesh-reset,b8d8,radial$(comma)radial$(comma)radial,$(MESH_SMALL),--isp 150 --reset-after-reads 400))
