# ============================================================================
# unit.mk : read engine unit test
# ============================================================================

RD_OUT     := $(BUILD)/rd
RD_RTL     := -f rtl/common.f -f rtl/rd/rd.f
RD_TB      := dv/unit/rd/tb_rd_pkg.sv dv/unit/rd/tb_rd_slave.sv dv/unit/rd/tb_fdb_rd.sv
RD_SEED    ?= 1

# Build name, MAX_WIDTH, BAND and DEPTH_BITS of each run
RD_BUILDS  := default:2048:32:12 small:256:8:8

.PHONY: test-rd test-rd-verilator test-rd-sim
test-rd: test-rd-verilator test-rd-sim

test-rd-verilator:
	@set -e; cd $(ROOT); for b in $(RD_BUILDS); do \
	  IFS=: read -r n w band d <<< "$$b"; \
	  defs="-DFDB_MAX_WIDTH=$$w -DFDB_BAND=$$band -DFDB_DEPTH_BITS=$$d"; \
	  mkdir -p $(RD_OUT)/$$n; \
	  ( $(VERILATOR) --binary --timing --assert -Wall $$defs -j $(JOBS) $(COV_VFLAGS) \
	    dv/unit/rd/tb_rd.vlt $(RD_RTL) $(RD_TB) --top-module tb_fdb_rd \
	    -Mdir $(RD_OUT)/$$n/obj -o tb_fdb_rd > $(RD_OUT)/$$n/build.log 2>&1 ) & \
	done; \
	status=0; for job in $$(jobs -p); do wait $$job || status=1; done; \
	for b in $(RD_BUILDS); do \
	  n=$${b%%:*}; \
	  [ $$status -eq 0 ] || { cat $(RD_OUT)/$$n/build.log; exit 1; }; \
	  echo "rd: build $$n"; \
	  $(RD_OUT)/$$n/obj/tb_fdb_rd +seed=$(RD_SEED) $(call cov_file,$(RD_OUT)/$$n/coverage.dat) > $(RD_OUT)/$$n/run.log 2>&1 \
	    || { cat $(RD_OUT)/$$n/run.log; exit 1; }; \
	  grep '^rd:' $(RD_OUT)/$$n/run.log; \
	done

# Same testbench in the team simulator, default build
test-rd-sim:
	@mkdir -p $(RD_OUT)/sim
	@cd $(ROOT) && cat rtl/common.f rtl/rd/rd.f > $(RD_OUT)/sim/files.f && \
	  printf '%s\n' $(RD_TB) >> $(RD_OUT)/sim/files.f
	cd $(ROOT) && $(call team_sim_run,$(RD_OUT)/sim/files.f,tb_fdb_rd,$(RD_SEED),) \
	  > $(RD_OUT)/sim/run.log 2>&1 || { cat $(RD_OUT)/sim/run.log; exit 1; }
	@grep '^rd:' $(RD_OUT)/sim/run.log

TEST_TARGETS += test-rd
