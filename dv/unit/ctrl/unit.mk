# ============================================================================
# unit.mk : control unit testbench
# ============================================================================

CTRL_BUILD   := $(BUILD)/ctrl
CTRL_SEED    ?= 1
CTRL_LIST    := dv/unit/ctrl/tb_fdb_ctrl.f
CTRL_SOURCES := $(shell cat rtl/common.f rtl/ctrl/fdb_ctrl.f) dv/unit/ctrl/tb_fdb_ctrl.sv \
                dv/unit/ctrl/fdb_regs_check.c sw/fdb_regs.h
CTRL_VFLAGS  := --binary --timing --assert -Wall -Wno-fatal --timescale 1ns/1ps --top-module tb_fdb_ctrl \
                $(VERILATOR_CC) -o Vtb_fdb_ctrl rtl/lint/waivers.vlt dv/unit/ctrl/waivers.vlt

.PHONY: test-ctrl test-ctrl-layout test-ctrl-sim

# $(call ctrl_build,OBJDIR,FLAGS) verilates the testbench into OBJDIR and
# fails on any warning
define ctrl_build
	@mkdir -p $(1)
	@$(VERILATOR) $(CTRL_VFLAGS) --Mdir $(1) $(2) -f $(CTRL_LIST) > $(1)/../build.log 2>&1 || \
	  { cat $(1)/../build.log; exit 1; }
	@if grep -q '%Warning' $(1)/../build.log; then \
	  grep -A4 '%Warning' $(1)/../build.log; rm -f $(1)/Vtb_fdb_ctrl; exit 1; fi
endef

# $(call ctrl_run,DIR,NAME,ARGS) runs DIR/obj/Vtb_fdb_ctrl and checks its summary
define ctrl_run
	@$(1)/obj/Vtb_fdb_ctrl +seed=$(CTRL_SEED) $(3) > $(1)/run.log 2>&1; \
	  status=$$?; grep -E '^ctrl: [0-9]+ (writes|reads)' $(1)/run.log; \
	  grep -m 20 -E 'FAIL|%Error|watchdog' $(1)/run.log; \
	  summary=$$(grep -E '^ctrl: [0-9]+ passed' $(1)/run.log | tail -n 1); \
	  echo "$${summary:-ctrl: no result}$(2)"; \
	  [ $$status -eq 0 ] && echo "$$summary" | grep -q ', 0 failed$$'
endef

$(CTRL_BUILD)/obj/Vtb_fdb_ctrl: $(CTRL_SOURCES) dv/unit/ctrl/waivers.vlt
	$(call ctrl_build,$(CTRL_BUILD)/obj,$(COV_VFLAGS))

test-ctrl: $(CTRL_BUILD)/obj/Vtb_fdb_ctrl test-ctrl-layout
	$(call ctrl_run,$(CTRL_BUILD),,$(call cov_file,$(CTRL_BUILD)/coverage.dat))

# The layout build has a STRIP_MIN of 32 rows, the only shipped build at which
# a legal width puts a strip at exactly 2048 or 4096 pixels. It carries no
# coverage counters, since the default build measures the same RTL.
$(CTRL_BUILD)/layout/obj/Vtb_fdb_ctrl: $(CTRL_SOURCES) dv/unit/ctrl/waivers.vlt
	$(call ctrl_build,$(CTRL_BUILD)/layout/obj,$(call build_flags,layout))

test-ctrl-layout: $(CTRL_BUILD)/layout/obj/Vtb_fdb_ctrl
	$(call ctrl_run,$(CTRL_BUILD)/layout, (layout build))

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
