# ============================================================================
# unit.mk : texture band and reverse warper unit test
# ============================================================================

REV_DV       := $(ROOT)/dv/unit/rev
REV_OUT      := $(BUILD)/rev
REV_EVAL     := $(filter %/fdb_recip.sv %/fdb_proj_seed.sv %/fdb_proj.sv,$(shell cat $(ROOT)/rtl/fwd/fwd.f))
REV_FILES    := $(shell cat $(ROOT)/rtl/common.f) $(REV_EVAL) $(shell cat $(ROOT)/rtl/rev/rev.f)
REV_SRC      := $(addprefix $(ROOT)/,$(REV_FILES)) $(REV_DV)/tb_rev_top.sv $(REV_DV)/tb_rev.cpp
REV_ROW_BITS := $(shell sed -n 's/^ *localparam int ROW_BITS *= *\([0-9][0-9]*\);.*/\1/p' $(ROOT)/rtl/common/fdb_pkg.sv)
REV_CROW_BITS := $(shell sed -n 's/^ *localparam int CROW_BITS *= *\([0-9][0-9]*\);.*/\1/p' $(ROOT)/rtl/common/fdb_pkg.sv)
REV_VFLAGS   := --cc --exe --build --assert -Wall $(VERILATOR_CC) \
                -CFLAGS "-std=c++17" --x-assign unique --x-initial unique \
                $(ROOT)/rtl/lint/waivers.vlt $(REV_DV)/waivers.vlt $(COV_VFLAGS)

.PHONY: test-rev
TEST_TARGETS += test-rev

# $(call rev_rule,BUILD,MAX_WIDTH,BAND,DEPTH_BITS,MESH_ROWS,REF) builds and
# runs the testbench at one build, with the readers of reference REF, as the
# phony target rev-BUILD.
define rev_rule
.PHONY: rev-$(1)
rev-$(1):
	@mkdir -p $(REV_OUT)/$(1)
	@echo "rev: build $(1)"
	@$(VERILATOR) $(REV_VFLAGS) -Mdir $(REV_OUT)/$(1) --top-module tb_rev_top -o tb_rev -GREF=$(6) \
	  +define+FDB_MAX_WIDTH=$(2) +define+FDB_BAND=$(3) +define+FDB_DEPTH_BITS=$(4) \
	  +define+FDB_MESH_ROWS=$(5) \
	  -CFLAGS "-I$(REV_DV) -DMAX_WIDTH=$(2) -DBAND=$(3) -DDEPTH_BITS=$(4) -DMESH_ROWS=$(5) -DREF=$(6) -DROW_BITS=$(REV_ROW_BITS) -DCROW_BITS=$(REV_CROW_BITS)" \
	  $(REV_SRC) $(call cov_dump,tb_rev_top) > $(REV_OUT)/$(1)/build.log 2>&1 || { cat $(REV_OUT)/$(1)/build.log; exit 1; }
	@echo "rev: run $(1)"
	@$(call cov_env,$(REV_OUT)/$(1)/coverage.dat) $(REV_OUT)/$(1)/tb_rev +verilator+seed+11 +verilator+rand+reset+2 > $(REV_OUT)/$(1)/run.log 2>&1; \
	  status=$$$$?; tail -n 4 $(REV_OUT)/$(1)/run.log; exit $$$$status
test-rev: rev-$(1)
endef

$(eval $(call rev_rule,default,2048,32,12,32,0))
$(eval $(call rev_rule,small,256,8,8,16,0))
$(eval $(call rev_rule,ref1,2048,32,12,32,1))

test-rev:
	@echo "rev: all unit tests passed"
