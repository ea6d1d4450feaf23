# ============================================================================
# strip.mk : top-level tests of per-strip poses
# ============================================================================

# Strips run at STRIP_MIN of each build. The motion scenes are 256 x 512 at
# the default build and 128 x 128 at the layout build, four strips each.
# The timing scenes turn from yaw to pitch to shift over frames of equal
# size: 1024 x 256 at the default build (two strips of 128 rows) and
# 128 x 256 at the layout build (eight strips of STRIP_PIX_MIN pixels).
STRIP_TIME_DEFAULT := --width 1024 --height 256
STRIP_TIME_LAYOUT  := --width 128 --height 256
STRIP_GAIN         := $(PYTHON) $(ROOT)/dv/scenes/strip_gain.py


# $(call strip_plain,NAME,CONFIG,SCENE) runs the model on the case with its strip keys removed,
# which warps the same references with the job's poses alone
define strip_plain
	@mkdir -p $(TOP_OUT)/$(1)/plain && cp $(TOP_OUT)/$(1)/$(3)/job*.txt $(TOP_OUT)/$(1)/$(3)/[rt]*.raw $(TOP_OUT)/$(1)/plain/
	@sed -i -e '/^STRIP_/d' -e '/^POSE[01]_ADDR/d' $(TOP_OUT)/$(1)/plain/job*.txt
	@$(TOP_OUT)/fdb_ref $(call top_model_opt,$(2)) $(TOP_OUT)/$(1)/plain > $(TOP_OUT)/$(1)/plain.log 2>&1 \
	  || { cat $(TOP_OUT)/$(1)/plain.log; exit 1; }
endef

# ----------------------------------------------------------------------------
# Head motion across the readout
# ----------------------------------------------------------------------------
# The model's double path must gain from the strip poses before the run, and
# the block's eye planes after it. Planes, positions and the Y-PSNR margin to
# the double path are the harness's own checks.
# $(call strip_motion_test,NAME,CONFIG,SCENE,OPTIONS)
define strip_motion_test
$(call top_case_rule,$(call top_case_key,$(2),$(3)),$(2),$(3))
.PHONY: test-top-$(1)
$(call top_goal,$(1),$(2))
test-top-$(1): top-build-$(2) top-case-$(call top_case_key,$(2),$(3)) $(TOP_OUT)/fdb_ref
	@rm -rf $(TOP_OUT)/$(1) && mkdir -p $(TOP_OUT)/$(1)
	@echo "test-top: $(1) ($(3) scene, build $(2))"
	@$(call top_case_link,$(1),$(call top_case_key,$(2),$(3)),$(3))
	@sed -n 's/^raycast: job /test-top: $(1) job /p' $(TOP_CASES)/$(call top_case_key,$(2),$(3))/scene.log
$(call strip_plain,$(1),$(2),$(3))
	@$(STRIP_GAIN) --name test-top-$(1) --case $(TOP_OUT)/$(1)/$(3) --plain $(TOP_OUT)/$(1)/plain
	@$(call strip_run,$(1),$(2),--case $(TOP_OUT)/$(1)/$(3) $(4),\
	  $(STRIP_GAIN) --name test-top-$(1) --case $(TOP_OUT)/$(1)/$(3) --plain $(TOP_OUT)/$(1)/plain --run $(TOP_OUT)/$(1)/run.log)
endef

$(eval $(call strip_motion_test,strip-headturn-default,default,strips_yaw,--isp paced))
$(eval $(call strip_motion_test,strip-headturn-layout,layout,strips_yaw,--isp paced))
$(eval $(call strip_motion_test,strip-pitch-layout,layout,strips_pitch,--isp paced))
$(eval $(call strip_motion_test,strip-combined-layout,layout,strips_combined,--isp paced))

# ----------------------------------------------------------------------------
# Ties between strips
# ----------------------------------------------------------------------------
# Job B, the pitch scene, gives equal codes from two strips in one target
# pixel (the scene fails unless its own projection finds some). It runs as
# jobs 0, 2 and 4: first, after a job of 16 strips and after one of 15 strips.
# Each run is compared with the model, and the eye planes that the block wrote
# for the three runs of B must be equal. The reset comes in job 3, and the
# plan then starts again with B, whose planes after the reset are compared.
STRIP_TIE_KEY := $(call top_case_key,b8d8,strips_tie)

# $(call strip_tie_test,NAME,OPTIONS)
define strip_tie_test
$(call top_case_rule,$(STRIP_TIE_KEY),b8d8,strips_tie)
.PHONY: test-top-$(1)
$(call top_goal,$(1),b8d8)
test-top-$(1): top-build-b8d8 top-case-$(STRIP_TIE_KEY)
	@rm -rf $(TOP_OUT)/$(1) && mkdir -p $(TOP_OUT)/$(1)/dump
	@echo "test-top: $(1) (strips_tie scene, build b8d8)"
	@$(call top_case_link,$(1),$(STRIP_TIE_KEY),strips_tie)
	@sed -n 's/^raycast: job /test-top: $(1) job /p' $(TOP_CASES)/$(STRIP_TIE_KEY)/scene.log
	@$(call strip_run,$(1),b8d8,--case $(TOP_OUT)/$(1)/strips_tie --dump $(TOP_OUT)/$(1)/dump $(2),$(call strip_same,$(1),$(TOP_OUT)/$(1)/dump/e,0,2 4))
endef

$(eval $(call strip_tie_test,strip-tie,--isp burst))
$(eval $(call strip_tie_test,strip-tie-reset,--isp burst --reset-in-frame 3))

# ----------------------------------------------------------------------------
# Frame time and eye-row latency
# ----------------------------------------------------------------------------
$(eval $(call top_test,strip-throughput-default,default,strips_frames,--isp burst --check-frame-time,$(STRIP_TIME_DEFAULT) --frames 2))
$(eval $(call top_test,strip-latency-default,default,strips_frames,--isp paced --check-latency,$(STRIP_TIME_DEFAULT) --frames 1))
$(eval $(call top_test,strip-throughput-layout,layout,strips_frames,--isp burst --check-frame-time,$(STRIP_TIME_LAYOUT) --frames 2))
$(eval $(call top_test,strip-latency-layout,layout,strips_frames,--isp paced --check-latency,$(STRIP_TIME_LAYOUT) --frames 1))
