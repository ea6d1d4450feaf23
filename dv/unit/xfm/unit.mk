# ============================================================================
# unit.mk : transform generator unit tests
# ============================================================================

XFM_DIR     := $(ROOT)/dv/unit/xfm
XFM_OUT     := $(BUILD)/xfm
XFM_FILES   := -f $(ROOT)/rtl/common.f -f $(ROOT)/rtl/xfm/xfm.f
XFM_VFLAGS  := --binary --assert --timing -Wall -O1 -j $(JOBS) \
               -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
               -CFLAGS "-ffp-contract=off -I$(XFM_DIR)" $(XFM_DIR)/xfm_waivers.vlt $(COV_VFLAGS)

# Builds: folder, defines
XFM_BUILDS  := d12:2048:32:12 d8:256:8:8

.PHONY: test-xfm xfm-rom-check
TEST_TARGETS += test-xfm

# The committed microcode must match its generator.
xfm-rom-check:
	@mkdir -p $(XFM_OUT)
	@python3 $(ROOT)/rtl/xfm/fdb_xfm_ucode.py $(XFM_OUT)/fdb_xfm_rom_pkg.sv > $(XFM_OUT)/ucode.log
	@cmp -s $(XFM_OUT)/fdb_xfm_rom_pkg.sv $(ROOT)/rtl/xfm/fdb_xfm_rom_pkg.sv || \
	  { echo "xfm: rtl/xfm/fdb_xfm_rom_pkg.sv differs from its generator"; exit 1; }
	@echo "xfm: microcode $$(cat $(XFM_OUT)/ucode.log)"

test-xfm: xfm-rom-check
	@set -e; mkdir -p $(XFM_OUT); cd $(ROOT); \
	$(VERILATOR) $(XFM_VFLAGS) --top-module fdb_xfm_fp_tb -Mdir $(XFM_OUT)/fp \
	  $(XFM_FILES) $(XFM_DIR)/fdb_xfm_fp_tb.sv $(XFM_DIR)/fp_ref.cpp > $(XFM_OUT)/fp_build.log 2>&1 || \
	  { cat $(XFM_OUT)/fp_build.log; exit 1; }; \
	$(XFM_OUT)/fp/Vfdb_xfm_fp_tb +verilator+seed+1 $(call cov_file,$(XFM_OUT)/fp/coverage.dat) | tee $(XFM_OUT)/fp_run.log | grep "^xfm_fp:"; \
	grep -q "xfm_fp: [0-9]* passed, 0 failed" $(XFM_OUT)/fp_run.log; \
	for b in $(XFM_BUILDS); do \
	  IFS=: read -r n w band d <<< "$$b"; \
	  $(VERILATOR) $(XFM_VFLAGS) --top-module fdb_xfm_tb -Mdir $(XFM_OUT)/$$n \
	    +define+FDB_MAX_WIDTH=$$w +define+FDB_BAND=$$band +define+FDB_DEPTH_BITS=$$d \
	    $(XFM_FILES) $(XFM_DIR)/fdb_xfm_tb.sv $(XFM_DIR)/xfm_ref.cpp > $(XFM_OUT)/$${n}_build.log 2>&1 || \
	    { cat $(XFM_OUT)/$${n}_build.log; exit 1; }; \
	  $(XFM_OUT)/$$n/Vfdb_xfm_tb +verilator+seed+1 $(call cov_file,$(XFM_OUT)/$$n/coverage.dat) | tee $(XFM_OUT)/$${n}_run.log | grep "^xfm:"; \
	  grep -q "xfm: DEPTH_BITS [0-9]* BAND [0-9]*: [0-9]* passed, 0 failed" $(XFM_OUT)/$${n}_run.log; \
	done; \
	printf -- "-f rtl/common.f\n-f rtl/xfm/xfm.f\n$(XFM_DIR)/fdb_xfm_fp_tb.sv\n" > $(XFM_OUT)/sim_fp.f; \
	printf -- "-f rtl/common.f\n-f rtl/xfm/xfm.f\n$(XFM_DIR)/fdb_xfm_tb.sv\n" > $(XFM_OUT)/sim_xfm.f; \
	$(call team_sim_run,$(XFM_OUT)/sim_fp.f,fdb_xfm_fp_tb,1,-I$(XFM_DIR) $(XFM_DIR)/fp_ref.cpp) \
	  > $(XFM_OUT)/sim_fp.log 2>&1 || { cat $(XFM_OUT)/sim_fp.log; exit 1; }; \
	grep -q "xfm_fp: [0-9]* passed, 0 failed" $(XFM_OUT)/sim_fp.log; \
	echo "xfm: team simulator: $$(grep 'passed,' $(XFM_OUT)/sim_fp.log)"; \
	$(call team_sim_run,$(XFM_OUT)/sim_xfm.f,fdb_xfm_tb,1,-I$(XFM_DIR) $(XFM_DIR)/xfm_ref.cpp) \
	  > $(XFM_OUT)/sim_xfm.log 2>&1 || { cat $(XFM_OUT)/sim_xfm.log; exit 1; }; \
	grep -q "xfm: DEPTH_BITS [0-9]* BAND [0-9]*: [0-9]* passed, 0 failed" $(XFM_OUT)/sim_xfm.log; \
	echo "xfm: team simulator: $$(grep 'passed,' $(XFM_OUT)/sim_xfm.log)"
	@echo "xfm: all builds passed"
