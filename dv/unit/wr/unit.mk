# ============================================================================
# unit.mk : write engine unit test
# ============================================================================

.PHONY: test-wr
TEST_TARGETS += test-wr

WR_OUT := $(BUILD)/wr

# Default build, then the small build where frames reach MAX_WIDTH
test-wr:
	@mkdir -p $(WR_OUT)
	@set -e -o pipefail; cd $(ROOT); \
	for b in default:2048:32:12 small:256:8:8; do \
	  IFS=: read -r n w band d <<< "$$b"; \
	  $(VERILATOR) --binary --timing --assert -Wall -j $(JOBS) $(COV_VFLAGS) \
	    -DFDB_MAX_WIDTH=$$w -DFDB_BAND=$$band -DFDB_DEPTH_BITS=$$d \
	    dv/unit/wr/tb.vlt -f dv/unit/wr/files.f --top-module tb_wr \
	    -Mdir $(WR_OUT)/$$n -o tb_wr > $(WR_OUT)/$$n.build.log 2>&1 \
	    || { cat $(WR_OUT)/$$n.build.log; exit 1; }; \
	  echo "wr: $$n build"; \
	  $(WR_OUT)/$$n/tb_wr $(call cov_file,$(WR_OUT)/$$n/coverage.dat) | tee $(WR_OUT)/$$n.log | grep "^tb_wr\|^wr:"; \
	done
	@set -o pipefail; cd $(ROOT) && $(call team_sim_run,dv/unit/wr/files.f,tb_wr,1,) \
	  > $(WR_OUT)/team_sim.log 2>&1 || { cat $(WR_OUT)/team_sim.log; exit 1; }
	@grep -q "^wr: [0-9]* passed, 0 failed" $(WR_OUT)/team_sim.log \
	  || { cat $(WR_OUT)/team_sim.log; exit 1; }
	@grep "^wr: [0-9]* passed" $(WR_OUT)/team_sim.log | sed "s/^wr:/wr (simulator rerun):/"
