# ============================================================================
# unit.mk : transform generator unit tests
# ============================================================================

XFM_DIR     := $(ROOT)/dv/unit/xfm
XFM_OUT     := $(BUILD)/xfm
XFM_FILES   := -f $(ROOT)/rtl/common.f -f $(ROOT)/rtl/xfm/xfm.f
XFM_VFLAGS  := --binary --assert --timing -Wall -O1 $(UNIT_VERILATOR_CC) \
               -CFLAGS "-ffp-contract=off -I$(XFM_DIR) -I$(ROOT)/dv/model" \
               $(XFM_DIR)/xfm_waivers.vlt $(COV_VFLAGS)


# Expected strip maps come from the model's transform generator
XFM_MODEL   := $(addprefix $(ROOT)/dv/model/,fdb_fixed.cpp fdb_double.cpp fdb_xfm_model.cpp fdb_model.cpp fdb_temporal.cpp)

# Builds: folder, defines
XFM_BUILDS  := d12:2048:32:12 d8:256:8:8

.PHONY: test-xfm test-xfm-fp test-xfm-sim xfm-rom-check
TEST_TARGETS += test-xfm

test-xfm: xfm-rom-check test-xfm-fp $(addprefix test-xfm-,$(foreach b,$(XFM_BUILDS),$(firstword $(subst :, ,$(b))))) test-xfm-sim
	@echo "xfm: all builds passed"

# The committed microcode must match its generator.
xfm-rom-check:
	@mkdir -p $(XFM_OUT)
	@python3 $(ROOT)/rtl/xfm/fdb_xfm_ucode.py $(XFM_OUT)/fdb_xfm_rom_pkg.sv > $(XFM_OUT)/ucode.log
	@cmp -s $(XFM_OUT)/fdb_xfm_rom_pkg.sv $(ROOT)/rtl/xfm/fdb_xfm_rom_pkg.sv || \
	  { echo "xfm: rtl/xfm/fdb_xfm_rom_pkg.sv differs from its generator"; exit 1; }
	@echo "xfm: microcode $$(cat $(XFM_OUT)/ucode.log)"

# Binary64 unit
test-xfm-fp:
	@set -e -o pipefail; mkdir -p $(XFM_OUT); cd $(ROOT); \
	$(VERILATOR) $(XFM_VFLAGS) --top-module fdb_xfm_fp_tb -Mdir $(XFM_OUT)/fp \
	  $(XFM_FILES) $(XFM_DIR)/fdb_xfm_fp_tb.sv $(XFM_DIR)/fp_ref.cpp > $(XFM_OUT)/fp_build.log 2>&1 || \
	  { cat $(XFM_OUT)/fp_build.log; exit 1; }; \
	$(XFM_OUT)/fp/Vfdb_xfm_fp_tb +verilator+seed+1 $(call cov_file,$(XFM_OUT)/fp/coverage.dat) | tee $(XFM_OUT)/fp_run.log | grep "^xfm_fp:"; \
	grep -q "xfm_fp: [0-9]* passed, 0 failed" $(XFM_OUT)/fp_run.log

# Transform generator at each build
define xfm_rule
.PHONY: test-xfm-$(1)
test-xfm-$(1):
	@set -e -o pipefail; mkdir -p $(XFM_OUT); cd $(ROOT); \
	$(VERILATOR) $(XFM_VFLAGS) --top-module fdb_xfm_tb -Mdir $(XFM_OUT)/$(1) \
	  +define+FDB_MAX_WIDTH=$(2) +define+FDB_BAND=$(3) +define+FDB_DEPTH_BITS=$(4) \
	  $(XFM_FILES) $(XFM_DIR)/fdb_xfm_tb.sv $(XFM_DIR)/xfm_ref.cpp $(XFM_MODEL) \
	  > $(XFM_OUT)/$(1)_build.log 2>&1 || \
	  { cat $(XFM_OUT)/$(1)_build.log; exit 1; }; \
	$(XFM_OUT)/$(1)/Vfdb_xfm_tb +verilator+seed+1 $$(call cov_file,$(XFM_OUT)/$(1)/coverage.dat) | tee $(XFM_OUT)/$(1)_run.log | grep "^xfm:"; \
	grep -q "xfm: DEPTH_BITS [0-9]* BAND [0-9]*: [0-9]* passed, 0 failed" $(XFM_OUT)/$(1)_run.log
endef

xfm_field = $(word $(2),$(subst :, ,$(1)))
$(foreach b,$(XFM_BUILDS),$(eval $(call xfm_rule,$(call xfm_field,$(b),1),$(call xfm_field,$(b),2),$(call xfm_field,$(b),3),$(call xfm_field,$(b),4))))

# Both testbenches in the team simulator
test-xfm-sim:
	@set -e; mkdir -p $(XFM_OUT); cd $(ROOT); \
	printf -- "-f rtl/common.f\n-f rtl/xfm/xfm.f\n$(XFM_DIR)/fdb_xfm_fp_tb.sv\n" > $(XFM_OUT)/sim_fp.f; \
	printf -- "-f rtl/common.f\n-f rtl/xfm/xfm.f\n$(XFM_DIR)/fdb_xfm_tb.sv\n" > $(XFM_OUT)/sim_xfm.f; \
	$(call team_sim_run,$(XFM_OUT)/sim_fp.f,fdb_xfm_fp_tb,1,-I$(XFM_DIR) $(XFM_DIR)/fp_ref.cpp) \
	  > $(XFM_OUT)/sim_fp.log 2>&1 || { cat $(XFM_OUT)/sim_fp.log; exit 1; }; \
	grep -q "xfm_fp: [0-9]* passed, 0 failed" $(XFM_OUT)/sim_fp.log; \
	echo "xfm: team simulator: $$(grep 'passed,' $(XFM_OUT)/sim_fp.log)"; \
	$(call team_sim_run,$(XFM_OUT)/sim_xfm.f,fdb_xfm_tb,1,-I$(XFM_DIR) -I$(ROOT)/dv/model $(XFM_DIR)/xfm_ref.cpp $(XFM_MODEL)) \
	  > $(XFM_OUT)/sim_xfm.log 2>&1 || { cat $(XFM_OUT)/sim_xfm.log; exit 1; }; \
	grep -q "xfm: DEPTH_BITS [0-9]* BAND [0-9]*: [0-9]* passed, 0 failed" $(XFM_OUT)/sim_xfm.log; \
	echo "xfm: team simulator: $$(grep 'passed,' $(XFM_OUT)/sim_xfm.log)"
