# ============================================================================
# unit.mk : filtered depth ring unit test
# ============================================================================

ZRING_OUT    := $(BUILD)/zring
ZRING_SEED   ?= 1

# Build name, MAX_WIDTH, BAND, DEPTH_BITS and MESH_ROWS of each run
ZRING_BUILDS := small:256:8:8:16 layout:512:8:12:8 default:2048:32:12:32 b32d12:256:32:12:64

.PHONY: test-zring test-zring-sim
TEST_TARGETS += test-zring
test-zring: test-zring-sim

# $(call zring_rule,NAME,MAX_WIDTH,BAND,DEPTH_BITS,MESH_ROWS) runs one build as test-zring-NAME
define zring_rule
.PHONY: test-zring-$(1)
test-zring: test-zring-$(1)
test-zring-$(1):
	@mkdir -p $(ZRING_OUT)/$(1)
	@cd $(ROOT) && $(VERILATOR) --binary --timing --assert -Wall $(UNIT_VERILATOR_CC) $$(COV_VFLAGS) \
	  -DFDB_MAX_WIDTH=$(2) -DFDB_BAND=$(3) -DFDB_DEPTH_BITS=$(4) -DFDB_MESH_ROWS=$(5) \
	  dv/unit/zring/tb.vlt -f dv/unit/zring/files.f --top-module tb_fdb_zring \
	  -Mdir $(ZRING_OUT)/$(1)/obj -o tb_fdb_zring > $(ZRING_OUT)/$(1)/build.log 2>&1 \
	  || { cat $(ZRING_OUT)/$(1)/build.log; exit 1; }
	@echo "zring: build $(1)"
	@$(ZRING_OUT)/$(1)/obj/tb_fdb_zring +seed=$(ZRING_SEED) $$(call cov_file,$(ZRING_OUT)/$(1)/coverage.dat) \
	  > $(ZRING_OUT)/$(1)/run.log 2>&1 || { cat $(ZRING_OUT)/$(1)/run.log; exit 1; }
	@grep -q '^zring: [0-9]* passed, 0 failed' $(ZRING_OUT)/$(1)/run.log || { cat $(ZRING_OUT)/$(1)/run.log; exit 1; }
	@grep '^zring:' $(ZRING_OUT)/$(1)/run.log | sed 's/^zring:/zring $(1):/'
endef

zring_field = $(word $(2),$(subst :, ,$(1)))
$(foreach b,$(ZRING_BUILDS),$(eval $(call zring_rule,$(call zring_field,$(b),1),$(call zring_field,$(b),2),$(call zring_field,$(b),3),$(call zring_field,$(b),4),$(call zring_field,$(b),5))))

# Same testbench in the team simulator, small build
test-zring-sim:
	@mkdir -p $(ZRING_OUT)/sim
	cd $(ROOT) && $(call team_sim_run,dv/unit/zring/files.f,tb_fdb_zring,$(ZRING_SEED),-D FDB_MAX_WIDTH=256 -D FDB_BAND=8 -D FDB_DEPTH_BITS=8 -D FDB_MESH_ROWS=16) \
	  > $(ZRING_OUT)/sim/run.log 2>&1 || { cat $(ZRING_OUT)/sim/run.log; exit 1; }
	@grep -q '^zring: [0-9]* passed, 0 failed' $(ZRING_OUT)/sim/run.log || { cat $(ZRING_OUT)/sim/run.log; exit 1; }
	@grep '^zring:' $(ZRING_OUT)/sim/run.log | sed 's/^zring:/zring (simulator rerun):/'
