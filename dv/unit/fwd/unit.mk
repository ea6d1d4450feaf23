# ============================================================================
# unit.mk : forward depth path unit tests
# ============================================================================

FWD_DV       := $(ROOT)/dv/unit/fwd
FWD_OUT      := $(BUILD)/fwd
FWD_COMMON   := $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/common.f))
FWD_RTL      := $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/fwd/fwd.f))
FWD_VFLAGS   := --cc --exe --build --assert -Wall -O2 $(VERILATOR_CC) \
                -CFLAGS "-std=c++17" --x-assign unique --x-initial unique \
                $(FWD_DV)/waivers.vlt $(COV_VFLAGS)

.PHONY: test-fwd test-fwd-recip test-fwd-proj test-fwd-band
TEST_TARGETS += test-fwd

test-fwd: test-fwd-recip test-fwd-proj test-fwd-band
	@echo "fwd: all unit tests passed"

# $(call fwd_rule,TEST,TOP,BUILD,MAX_WIDTH,BAND,DEPTH_BITS,SOURCES,FLAGS)
# defines the phony target fwd-TEST-BUILD that builds and runs one testbench.
define fwd_rule
.PHONY: fwd-$(1)-$(3)
fwd-$(1)-$(3):
	@mkdir -p $(FWD_OUT)/$(1)_$(3)
	@echo "fwd: build $(1) $(3)"
	@$(VERILATOR) $(FWD_VFLAGS) -Mdir $(FWD_OUT)/$(1)_$(3) --top-module $(2) -o $(1) \
	  +define+FDB_MAX_WIDTH=$(4) +define+FDB_BAND=$(5) +define+FDB_DEPTH_BITS=$(6) $(8) \
	  -CFLAGS "-I$(FWD_DV) -DMAX_WIDTH=$(4) -DBAND=$(5) -DDEPTH_BITS=$(6)" \
	  $(7) $(call cov_dump,$(2)) > $(FWD_OUT)/$(1)_$(3)/build.log 2>&1 || { cat $(FWD_OUT)/$(1)_$(3)/build.log; exit 1; }
	@echo "fwd: run $(1) $(3)"
	@$(call cov_env,$(FWD_OUT)/$(1)_$(3)/coverage.dat) $(FWD_OUT)/$(1)_$(3)/$(1) +verilator+seed+7 +verilator+rand+reset+2 > $(FWD_OUT)/$(1)_$(3)/run.log 2>&1; \
	  status=$$$$?; tail -n 4 $(FWD_OUT)/$(1)_$(3)/run.log; \
	  grep -q "^fwd $(1): [0-9]* passed, 0 failed" $(FWD_OUT)/$(1)_$(3)/run.log || status=1; \
	  exit $$$$status
test-fwd-$(1): fwd-$(1)-$(3)
endef

FWD_PROJ_SRC := $(FWD_COMMON) $(FWD_RTL) $(FWD_DV)/tb_fwd_proj.sv $(FWD_DV)/tb_fwd_proj.cpp

$(eval $(call fwd_rule,proj,tb_fwd_proj,default,2048,32,12,$(FWD_PROJ_SRC)))
$(eval $(call fwd_rule,proj,tb_fwd_proj,small,256,8,8,$(FWD_PROJ_SRC)))
$(eval $(call fwd_rule,proj,tb_fwd_proj,layout,512,8,12,$(FWD_PROJ_SRC)))

# The reciprocal also has a plain SystemVerilog testbench, run in Verilator
# and in the team simulator.
FWD_RECIP_SRC := $(ROOT)/rtl/common/fdb_pkg.sv $(ROOT)/rtl/common/fdb_add.sv \
                 $(ROOT)/rtl/common/fdb_mul.sv \
                 $(ROOT)/rtl/fwd/fdb_recip.sv $(FWD_DV)/tb_fwd_recip.sv

test-fwd-recip:
	@mkdir -p $(FWD_OUT)/recip
	@echo "fwd: build recip"
	@$(VERILATOR) --binary --timing --assert -Wall $(UNIT_VERILATOR_CC) $(FWD_DV)/waivers.vlt $(COV_VFLAGS) \
	  -Mdir $(FWD_OUT)/recip --top-module tb_fwd_recip -o recip $(FWD_RECIP_SRC) \
	  > $(FWD_OUT)/recip/build.log 2>&1 || { cat $(FWD_OUT)/recip/build.log; exit 1; }
	@echo "fwd: run recip"
	@$(FWD_OUT)/recip/recip +verilator+seed+7 $(call cov_file,$(FWD_OUT)/recip/coverage.dat) > $(FWD_OUT)/recip/run.log 2>&1; \
	  status=$$?; grep "fwd recip" $(FWD_OUT)/recip/run.log || status=1; exit $$status

# The same testbench in the team simulator
.PHONY: test-fwd-recip-sim
test-fwd-recip: test-fwd-recip-sim
test-fwd-recip-sim:
	@mkdir -p $(FWD_OUT)/recip
	@printf '%s\n' $(FWD_RECIP_SRC) > $(FWD_OUT)/recip/files.f
	@echo "fwd: run recip in the team simulator"
	@$(call team_sim_run,$(FWD_OUT)/recip/files.f,tb_fwd_recip,7,) > $(FWD_OUT)/recip/sim.log 2>&1; \
	  status=$$?; grep "fwd recip" $(FWD_OUT)/recip/sim.log || status=1; exit $$status

FWD_BAND_SRC := $(FWD_COMMON) $(FWD_RTL) $(FWD_DV)/tb_fwd_band.sv $(FWD_DV)/tb_fwd_band.cpp

$(eval $(call fwd_rule,band,tb_fwd_band,default,2048,32,12,$(FWD_BAND_SRC)))
$(eval $(call fwd_rule,band,tb_fwd_band,small,256,8,8,$(FWD_BAND_SRC)))
$(eval $(call fwd_rule,band,tb_fwd_band,layout,512,8,12,$(FWD_BAND_SRC)))

# The layout build again, with the band and line buffers on the macro models
FWD_MACROS   := $(addprefix $(ROOT)/,$(shell grep -E 'fakeregfile|fdb_regfile_model' $(ROOT)/rtl/common/macros/macros.f))

$(eval $(call fwd_rule,band,tb_fwd_band,macros,512,8,12,$(FWD_MACROS) $(FWD_BAND_SRC),+define+FDB_SRAM_MACROS))
