# ============================================================================
# unit.mk : mesh unit test
# ============================================================================

# The team simulator rerun takes the package defaults, which are the default build
$(eval $(call unit_sv_test,mesh,tb_mesh,))

# $(call mesh_build,NAME,MAX_WIDTH,BAND,DEPTH_BITS,MESH_ROWS) runs the testbench
# from a random start state as test-mesh-NAME
define mesh_build
.PHONY: test-mesh-$(1)
test-mesh: test-mesh-$(1)
test-mesh-$(1):
	@mkdir -p $(BUILD)/mesh
	@set -e -o pipefail; cd $(ROOT); \
	$(VERILATOR) --binary --timing --assert -Wall --x-assign unique --x-initial unique \
	  $(UNIT_VERILATOR_CC) $$(COV_VFLAGS) \
	  -DFDB_MAX_WIDTH=$(2) -DFDB_BAND=$(3) -DFDB_DEPTH_BITS=$(4) -DFDB_MESH_ROWS=$(5) \
	  dv/unit/mesh/tb.vlt -f dv/unit/mesh/files.f --top-module tb_mesh \
	  -Mdir $(BUILD)/mesh/$(1) -o tb_mesh > $(BUILD)/mesh/$(1).build.log 2>&1 \
	  || { cat $(BUILD)/mesh/$(1).build.log; exit 1; }; \
	echo "mesh: $(1) build"; \
	$(BUILD)/mesh/$(1)/tb_mesh +verilator+seed+11 +verilator+rand+reset+2 \
	  $$(call cov_file,$(BUILD)/mesh/$(1)/coverage.dat) \
	  | tee $(BUILD)/mesh/$(1).log | grep "^tb_mesh\|^mesh:\|%Error"
endef

# Default build, and the layout build with its 12-row ring
$(eval $(call mesh_build,default,2048,32,12,32))
$(eval $(call mesh_build,layout,512,8,12,8))
