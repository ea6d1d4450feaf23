# ============================================================================
# random.mk : seeded random and window-drop top-level tests
# ============================================================================

# Seeds: seed:build:kind, kind being band (poses kept inside the band), beyond,
# edge (small frames whose holes reach the frame edges, poses inside the band),
# mesh (poses inside the band, a mesh per job) or strip (poses inside two
# thirds of the band, STRIP_ROWS, height and a head motion per job)
TOP_RANDOM_SEEDS := 101:b32d12:band 102:b32d12:band 103:b32d12:band 104:b32d12:band 105:b32d12:band \
                    106:b32d12:band 107:b8d8:band 108:b8d8:band 109:b8d8:band 110:b8d8:band \
                    111:b32d12:beyond 112:b8d8:beyond 113:b32d12:beyond
TOP_RANDOM_SEEDS += 114:b8d8:edge 115:b8d8:edge 116:b8d8:edge
TOP_RANDOM_SEEDS += 117:b32d12:edge 118:b32d12:edge 119:b32d12:edge

# Seeds at the default and layout builds, chosen from the generator's draws
# alone for a paced ISP and at most about 300,000 pixels per case
TOP_RANDOM_SEEDS += 204:default:band 214:default:beyond 201:layout:band 212:layout:beyond

# Seeds whose jobs each draw a mesh kind and output size from a stream of their own
TOP_RANDOM_SEEDS += 301:b32d12:mesh 302:b8d8:mesh 303:b32d12:mesh 304:b8d8:mesh 305:b32d12:mesh 306:b8d8:mesh

# Seeds with strips, chosen from the generator's draws alone for at most about
# 70,000 pixels per case
TOP_RANDOM_SEEDS += 408:b8d8:strip 409:b8d8:strip 414:layout:strip 420:layout:strip


TOP_RANDOM_NAMES := $(foreach s,$(TOP_RANDOM_SEEDS),random$(firstword $(subst :, ,$(s))))

.PHONY: test-top-random
test-top: test-top-random
test-top-random:
	@cat $(foreach n,$(filter-out $(TOP_REGRESS),$(TOP_RANDOM_NAMES)),$(TOP_OUT)/$(n)/figures.txt)

# $(call top_counters_check,FOLDER,TEST,AWK CONDITION,WHAT) fails unless some job's
# model counters meet the condition
top_counters_check = awk '$$$$1 == "POSE" && $$$$2 != 0 { pose = 1 } $$$$1 == "BAND_DROPS" && $$$$2 > 0 { band = 1 } \
                       $$$$1 == "WIN_DROPS" && $$$$2 > 0 { win = 1 } END { exit !($(3)) }' $(1)/m*_counters.txt \
                     || { echo "test-top: $(2) FAIL, the model reports no $(4) for this case"; exit 1; }

# One line of figures per test, from the harness report and the model counters
top_figures = awk -v name=$(2) '/^position_error_max_px/ { pos = $$$$2 } /^psnr_margin_min_db/ { psnr = $$$$2 } \
                FILENAME ~ /counters/ && $$$$1 == "BAND_DROPS" { band += $$$$2 } \
                FILENAME ~ /counters/ && $$$$1 == "WIN_DROPS" { win += $$$$2 } \
                FILENAME ~ /counters/ && $$$$1 == "POSE" { pose += $$$$2 } \
                END { printf "test-top: %s figures: position error %s px, Y-PSNR margin %s dB, band drops %d, window drops %d, pose flags %d\n", \
                      name, pos, psnr, band, win, pose }' $(1)/report.txt $(1)/case/m*_counters.txt

# $(call top_run_listed,NAME,CONFIG,OPTIONS) runs the harness on FOLDER/case, as a known failure if listed
define top_run_listed
	@$$(call top_checked_run,$(1),$(TOP_OUT)/$(2)/obj,$(TOP_OUT)/$(1),$(3))
	@$(call top_figures,$(TOP_OUT)/$(1),$(1)) | tee $(TOP_OUT)/$(1)/figures.txt
endef

# ----------------------------------------------------------------------------
# Random seeds
# ----------------------------------------------------------------------------
# $(call top_random_test,SEED,CONFIG,KIND)
define top_random_test
.PHONY: test-top-random$(1)
$(call top_goal,random$(1),$(2),test-top-random)
test-top-random$(1): TOP_SEED := $(1)
test-top-random$(1): top-build-$(2) $(TOP_OUT)/fdb_ref
	@rm -rf $(TOP_OUT)/random$(1) && mkdir -p $(TOP_OUT)/random$(1)
	@$(PYTHON) $(ROOT)/dv/scenes/random_scene.py --out $(TOP_OUT)/random$(1)/case --seed $(1) \
	  --max-width $(call top_field,$(2),2) --band $(call top_field,$(2),3) --depth-bits $(call top_field,$(2),4) \
	  $(if $(filter beyond,$(3)),--beyond-band) $(if $(filter edge,$(3)),--edge) \
	  $(if $(filter mesh,$(3)),--mesh --mesh-rows $(call top_field,$(2),5)) \
	  $(if $(filter strip,$(3)),--strips --mesh-rows $(call top_field,$(2),5)) \
	  > $(TOP_OUT)/random$(1)/scene.log 2>&1 \
	  || { cat $(TOP_OUT)/random$(1)/scene.log; exit 1; }
	@echo "test-top: random$(1) (build $(2)) $$$$(sed 's/^random_scene: //' $(TOP_OUT)/random$(1)/scene.log)"
	@$(TOP_OUT)/fdb_ref $(call top_model_opt,$(2)) $(TOP_OUT)/random$(1)/case > $(TOP_OUT)/random$(1)/model.log 2>&1 \
	  || { cat $(TOP_OUT)/random$(1)/model.log; exit 1; }
	@$(if $(filter beyond,$(3)),$(call top_counters_check,$(TOP_OUT)/random$(1)/case,random$(1),pose && band,band drop with the pose flag),true)
	$(call top_run_listed,random$(1),$(2),--case $(TOP_OUT)/random$(1)/case --check-latency $$$$(cat $(TOP_OUT)/random$(1)/case/options.txt))
endef

$(foreach s,$(TOP_RANDOM_SEEDS),$(eval $(call top_random_test,$(word 1,$(subst :, ,$(s))),$(word 2,$(subst :, ,$(s))),$(word 3,$(subst :, ,$(s))))))

# ----------------------------------------------------------------------------
# Reverse window drops
# ----------------------------------------------------------------------------
# $(call top_window_test,NAME,CONFIG)
define top_window_test
.PHONY: test-top-$(1)
$(call top_goal,$(1),$(2))
test-top-$(1): top-build-$(2) $(TOP_OUT)/fdb_ref
	@rm -rf $(TOP_OUT)/$(1) && mkdir -p $(TOP_OUT)/$(1)
	@echo "test-top: $(1) (window scene, build $(2))"
	@$(PYTHON) $(ROOT)/dv/scenes/window_scene.py --out $(TOP_OUT)/$(1)/case \
	  --depth-bits $(call top_field,$(2),4) > $(TOP_OUT)/$(1)/scene.log 2>&1 \
	  || { cat $(TOP_OUT)/$(1)/scene.log; exit 1; }
	@$(TOP_OUT)/fdb_ref $(call top_model_opt,$(2)) $(TOP_OUT)/$(1)/case > $(TOP_OUT)/$(1)/model.log 2>&1 \
	  || { cat $(TOP_OUT)/$(1)/model.log; exit 1; }
	@$(call top_counters_check,$(TOP_OUT)/$(1)/case,$(1),win,window drop)
	$(call top_run_listed,$(1),$(2),--case $(TOP_OUT)/$(1)/case --isp paced)
endef

$(eval $(call top_window_test,window,b32d12))
$(eval $(call top_window_test,window8,b8d8))
