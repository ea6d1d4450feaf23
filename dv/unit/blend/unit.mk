# ============================================================================
# unit.mk : blender unit test
# ============================================================================

.PHONY: test-blend
TEST_TARGETS += test-blend

BLEND_OUT := $(BUILD)/blend

# Default build, then the small build where frames reach MAX_WIDTH
test-blend:
	@mkdir -p $(BLEND_OUT)
	@set -e -o pipefail; cd $(ROOT); \
	for b in default:2048:32:12 small:256:8:8; do \
	  IFS=: read -r n w band d <<< "$$b"; \
	  $(VERILATOR) --binary --timing --assert -Wall -j $(JOBS) $(COV_VFLAGS) \
	    -DFDB_MAX_WIDTH=$$w -DFDB_BAND=$$band -DFDB_DEPTH_BITS=$$d \
	    dv/unit/blend/tb.vlt -f dv/unit/blend/files.f --top-module tb_blend \
	    -Mdir $(BLEND_OUT)/$$n -o tb_blend > $(BLEND_OUT)/$$n.build.log 2>&1 \
	    || { cat $(BLEND_OUT)/$$n.build.log; exit 1; }; \
	  echo "blend: $$n build"; \
	  $(BLEND_OUT)/$$n/tb_blend $(call cov_file,$(BLEND_OUT)/$$n/coverage.dat) | tee $(BLEND_OUT)/$$n.log | grep "^tb_blend\|^blend:"; \
	done
	@set -o pipefail; cd $(ROOT) && $(call team_sim_run,dv/unit/blend/files.f,tb_blend,1,) \
	  > $(BLEND_OUT)/team_sim.log 2>&1 || { cat $(BLEND_OUT)/team_sim.log; exit 1; }
	@grep -q "^blend: [0-9]* passed, 0 failed" $(BLEND_OUT)/team_sim.log \
	  || { cat $(BLEND_OUT)/team_sim.log; exit 1; }
	@grep "^blend: [0-9]* passed" $(BLEND_OUT)/team_sim.log | sed "s/^blend:/blend (simulator rerun):/"
