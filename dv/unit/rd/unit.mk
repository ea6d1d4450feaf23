# ============================================================================
# unit.mk : read engine unit test
# ============================================================================

RD_OUT     := $(BUILD)/rd
RD_RTL     := -f rtl/common.f -f rtl/rd/rd.f
RD_TB      := dv/unit/rd/tb_rd_pkg.sv dv/unit/rd/tb_rd_slave.sv dv/unit/rd/tb_fdb_rd.sv
RD_SEED    ?= 1

# Build name, MAX_WIDTH, BAND, DEPTH_BITS and MESH_ROWS of each run. The
# layout build has the smallest STRIP_MIN, so its pose tables reach 64 entries.
RD_BUILDS  := default:2048:32:12:32 small:256:8:8:32 layout:512:8:12:8

.PHONY: test-rd test-rd-verilator test-rd-sim
test-rd: test-rd-verilator test-rd-sim

# $(call rd_rule,NAME,MAX_WIDTH,BAND,DEPTH_BITS,MESH_ROWS) builds and runs one build as test-rd-NAME
define rd_rule
.PHONY: test-rd-$(1)
test-rd-verilator: test-rd-$(1)
test-rd-$(1):
	@mkdir -p $(RD_OUT)/$(1)
	@cd $(ROOT) && $(VERILATOR) --binary --timing --assert -Wall $(UNIT_VERILATOR_CC) $$(COV_VFLAGS) \
	  -DFDB_MAX_WIDTH=$(2) -DFDB_BAND=$(3) -DFDB_DEPTH_BITS=$(4) -DFDB_MESH_ROWS=$(5) \
	  dv/unit/rd/tb_rd.vlt $(RD_RTL) $(RD_TB) --top-module tb_fdb_rd \
	  -Mdir $(RD_OUT)/$(1)/obj -o tb_fdb_rd > $(RD_OUT)/$(1)/build.log 2>&1 \
	  || { cat $(RD_OUT)/$(1)/build.log; exit 1; }
	@echo "rd: build $(1)"
	@$(RD_OUT)/$(1)/obj/tb_fdb_rd +seed=$(RD_SEED) $$(call cov_file,$(RD_OUT)/$(1)/coverage.dat) > $(RD_OUT)/$(1)/run.log 2>&1 \
	  || { cat $(RD_OUT)/$(1)/run.log; exit 1; }
	@grep '^rd:' $(RD_OUT)/$(1)/run.log
endef

rd_field = $(word $(2),$(subst :, ,$(1)))
$(foreach b,$(RD_BUILDS),$(eval $(call rd_rule,$(call rd_field,$(b),1),$(call rd_field,$(b),2),$(call rd_field,$(b),3),$(call rd_field,$(b),4),$(call rd_field,$(b),5))))

# Same testbench in the team simulator, default build
test-rd-sim:
	@mkdir -p $(RD_OUT)/sim
	@cd $(ROOT) && cat rtl/common.f rtl/rd/rd.f > $(RD_OUT)/sim/files.f && \
	  printf '%s\n' $(RD_TB) >> $(RD_OUT)/sim/files.f
	cd $(ROOT) && $(call team_sim_run,$(RD_OUT)/sim/files.f,tb_fdb_rd,$(RD_SEED),) \
	  > $(RD_OUT)/sim/run.log 2>&1 || { cat $(RD_OUT)/sim/run.log; exit 1; }
	@grep '^rd:' $(RD_OUT)/sim/run.log

TEST_TARGETS += test-rd
