# ============================================================================
# rules.mk : shared rules of the SystemVerilog unit testbenches
# ============================================================================

# Unit builds compile their generated code as one file. Built file by file,
# a small testbench spent twice the CPU on its two precompiled headers and on
# reading them into each file. The control, forward path and reverse warper
# testbenches keep the split build (VERILATOR_CC), because as one file their
# large set-up code compiled at -O1 instead of -O0 and cost up to three times
# the CPU.
UNIT_VERILATOR_CC = -MAKEFLAGS "$(VERILATOR_OPT) VM_PARALLEL_BUILDS=0"

# $(call unit_sv_test,UNIT,TOP,BUILDS) runs dv/unit/UNIT (files.f, tb.vlt)
# in Verilator at each build name:MAX_WIDTH:BAND:DEPTH_BITS[:MESH_ROWS] as
# test-UNIT-NAME, and at the default build in the team simulator as
# test-UNIT-sim. The testbench prints "UNIT: N passed, M failed".
define unit_sv_test
.PHONY: test-$(1) test-$(1)-sim
TEST_TARGETS += test-$(1)
test-$(1): test-$(1)-sim

$(foreach b,$(3),$(eval $(call unit_sv_build,$(1),$(2),$(subst :, ,$(b)))))

test-$(1)-sim:
	@mkdir -p $(BUILD)/$(1)
	@set -o pipefail; cd $(ROOT) && $$(call team_sim_run,dv/unit/$(1)/files.f,$(2),1,) \
	  > $(BUILD)/$(1)/team_sim.log 2>&1 || { cat $(BUILD)/$(1)/team_sim.log; exit 1; }
	@grep -q "^$(1): [0-9]* passed, 0 failed" $(BUILD)/$(1)/team_sim.log \
	  || { cat $(BUILD)/$(1)/team_sim.log; exit 1; }
	@grep "^$(1): [0-9]* passed" $(BUILD)/$(1)/team_sim.log | sed "s/^$(1):/$(1) (simulator rerun):/"
endef

# $(call unit_sv_build,UNIT,TOP,NAME MAX_WIDTH BAND DEPTH_BITS [MESH_ROWS])
define unit_sv_build
.PHONY: test-$(1)-$(word 1,$(3))
test-$(1): test-$(1)-$(word 1,$(3))
test-$(1)-$(word 1,$(3)):
	@mkdir -p $(BUILD)/$(1)
	@set -e -o pipefail; cd $(ROOT); \
	$(VERILATOR) --binary --timing --assert -Wall $(UNIT_VERILATOR_CC) $$(COV_VFLAGS) \
	  -DFDB_MAX_WIDTH=$(word 2,$(3)) -DFDB_BAND=$(word 3,$(3)) -DFDB_DEPTH_BITS=$(word 4,$(3)) \
	  $(if $(word 5,$(3)),-DFDB_MESH_ROWS=$(word 5,$(3))) \
	  dv/unit/$(1)/tb.vlt -f dv/unit/$(1)/files.f --top-module $(2) \
	  -Mdir $(BUILD)/$(1)/$(word 1,$(3)) -o $(2) > $(BUILD)/$(1)/$(word 1,$(3)).build.log 2>&1 \
	  || { cat $(BUILD)/$(1)/$(word 1,$(3)).build.log; exit 1; }; \
	echo "$(1): $(word 1,$(3)) build"; \
	$(BUILD)/$(1)/$(word 1,$(3))/$(2) $$(call cov_file,$(BUILD)/$(1)/$(word 1,$(3))/coverage.dat) \
	  | tee $(BUILD)/$(1)/$(word 1,$(3)).log | grep "^$(2)\|^$(1):"
endef
