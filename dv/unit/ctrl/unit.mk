# ============================================================================
# unit.mk : control unit testbench
# ============================================================================

CTRL_BUILD   := $(BUILD)/ctrl
CTRL_SEED    ?= 1
CTRL_LIST    := dv/unit/ctrl/tb_fdb_ctrl.f
CTRL_SOURCES := $(shell cat rtl/common.f rtl/ctrl/fdb_ctrl.f) dv/unit/ctrl/tb_fdb_ctrl.sv \
                dv/unit/ctrl/fdb_regs_check.c sw/fdb_regs.h
CTRL_VFLAGS  := --binary --timing --assert -Wall -Wno-fatal --timescale 1ns/1ps --top-module tb_fdb_ctrl \
                $(VERILATOR_CC) --Mdir $(CTRL_BUILD)/obj -o Vtb_fdb_ctrl \
                rtl/lint/waivers.vlt dv/unit/ctrl/waivers.vlt $(COV_VFLAGS)

.PHONY: test-ctrl test-ctrl-sim

$(CTRL_BUILD)/obj/Vtb_fdb_ctrl: $(CTRL_SOURCES) dv/unit/ctrl/waivers.vlt
	@mkdir -p $(CTRL_BUILD)
	@$(VERILATOR) $(CTRL_VFLAGS) -f $(CTRL_LIST) > $(CTRL_BUILD)/build.log 2>&1 || \
	  { cat $(CTRL_BUILD)/build.log; exit 1; }
	@if grep -q '%Warning' $(CTRL_BUILD)/build.log; then \
	  grep -A4 '%Warning' $(CTRL_BUILD)/build.log; rm -f $@; exit 1; fi

test-ctrl: $(CTRL_BUILD)/obj/Vtb_fdb_ctrl
	@$(CTRL_BUILD)/obj/Vtb_fdb_ctrl +seed=$(CTRL_SEED) $(call cov_file,$(CTRL_BUILD)/coverage.dat) > $(CTRL_BUILD)/run.log 2>&1; \
	  status=$$?; grep -E '^ctrl: [0-9]+ (writes|reads)' $(CTRL_BUILD)/run.log; \
	  grep -m 20 -E 'FAIL|%Error|watchdog' $(CTRL_BUILD)/run.log; \
	  summary=$$(grep -E '^ctrl: [0-9]+ passed' $(CTRL_BUILD)/run.log | tail -n 1); \
	  echo "$${summary:-ctrl: no result}"; \
	  [ $$status -eq 0 ] && echo "$$summary" | grep -q ', 0 failed$$'

# The same testbench in the team simulator
test-ctrl-sim:
	@mkdir -p $(CTRL_BUILD)
	@$(call team_sim_run,$(CTRL_LIST),tb_fdb_ctrl,$(CTRL_SEED),--timescale 1ns/1ps +seed=$(CTRL_SEED)) \
	  > $(CTRL_BUILD)/sim.log 2>&1; status=$$?; \
	  grep -m 20 -E 'FAIL|[Ee]rror|watchdog' $(CTRL_BUILD)/sim.log; \
	  summary=$$(grep -E '^ctrl: [0-9]+ passed' $(CTRL_BUILD)/sim.log | tail -n 1); \
	  echo "$${summary:-ctrl: no result}"; \
	  [ $$status -eq 0 ] && echo "$$summary" | grep -q ', 0 failed$$'

TEST_TARGETS += test-ctrl test-ctrl-sim
