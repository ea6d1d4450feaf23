# ============================================================================
# unit.mk : hole filler unit test
# ============================================================================

.PHONY: test-hfill
TEST_TARGETS += test-hfill

HFILL_OUT := $(BUILD)/hfill

# Default build, then the small build where frames reach MAX_WIDTH
test-hfill:
	@mkdir -p $(HFILL_OUT)
	@set -e -o pipefail; cd $(ROOT); \
	for b in default:2048:32:12 small:256:8:8; do \
	  IFS=: read -r n w band d <<< "$$b"; \
	  $(VERILATOR) --binary --timing --assert -Wall -j $(JOBS) $(COV_VFLAGS) \
	    -DFDB_MAX_WIDTH=$$w -DFDB_BAND=$$band -DFDB_DEPTH_BITS=$$d \
	    dv/unit/hfill/tb.vlt -f dv/unit/hfill/files.f --top-module tb_hfill \
	    -Mdir $(HFILL_OUT)/$$n -o tb_hfill > $(HFILL_OUT)/$$n.build.log 2>&1 \
	    || { cat $(HFILL_OUT)/$$n.build.log; exit 1; }; \
	  echo "hfill: $$n build"; \
	  $(HFILL_OUT)/$$n/tb_hfill $(call cov_file,$(HFILL_OUT)/$$n/coverage.dat) | tee $(HFILL_OUT)/$$n.log | grep "^tb_hfill\|^hfill:"; \
	done
	@set -o pipefail; cd $(ROOT) && $(call team_sim_run,dv/unit/hfill/files.f,tb_hfill,1,) \
	  > $(HFILL_OUT)/team_sim.log 2>&1 || { cat $(HFILL_OUT)/team_sim.log; exit 1; }
	@grep -q "^hfill: [0-9]* passed, 0 failed" $(HFILL_OUT)/team_sim.log \
	  || { cat $(HFILL_OUT)/team_sim.log; exit 1; }
	@grep "^hfill: [0-9]* passed" $(HFILL_OUT)/team_sim.log | sed "s/^hfill:/hfill (simulator rerun):/"
