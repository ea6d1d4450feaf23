# ============================================================================
# top.mk : top-level tests of fdb_top
# ============================================================================

TOP_DV       := $(ROOT)/dv/top
TOP_OUT      := $(BUILD)/harness
TOP_SEED     ?= 1
TOP_SIM      ?= verilator
TOP_INIT     ?= 2
PYTHON       ?= python3
TOP_MODEL_DIR ?= $(ROOT)/dv/model

TOP_CPP      := $(wildcard $(TOP_DV)/*.cpp)
TOP_MODEL    := $(filter-out %/fdb_ref.cpp %_test.cpp,$(wildcard $(TOP_MODEL_DIR)/*.cpp))
TOP_CXXFLAGS := -std=c++17 -ffp-contract=off -I$(TOP_DV) -I$(TOP_MODEL_DIR)
TOP_VFLAGS   := --cc --exe --build --assert -O2 --x-assign unique --x-initial unique \
                -Wno-fatal --top-module fdb_top -o Vfdb_top $(VERILATOR_CC)

# Builds whose tests also leave line, branch and cover point data. Coverage
# builds split the registration of the points, which otherwise is one function
# that the C++ compiler spends tens of minutes on.
TOP_COV_CONFIGS := b32d12 b8d8
top_cov_flags = $(if $(and $(filter 1,$(COVERAGE)),$(filter $(1),$(TOP_COV_CONFIGS))),\
                  --coverage-line --coverage-user --output-split-cfuncs 500 $(COV_BINDS))

# Builds under test: name:MAX_WIDTH:BAND:DEPTH_BITS:MESH_ROWS
TOP_CONFIGS  := b32d12:256:32:12:64 b8d8:256:8:8:16 default:2048:32:12:32 layout:512:8:12:8 \
                middle:1024:16:10:24

top_field     = $(word $(2),$(subst :, ,$(filter $(1):%,$(TOP_CONFIGS))))
top_defines   = -DFDB_MAX_WIDTH=$(call top_field,$(1),2) -DFDB_BAND=$(call top_field,$(1),3) \
                -DFDB_DEPTH_BITS=$(call top_field,$(1),4) -DFDB_MESH_ROWS=$(call top_field,$(1),5)
top_model_opt = --max-width $(call top_field,$(1),2) --band $(call top_field,$(1),3) \
                --depth-bits $(call top_field,$(1),4) --mesh-rows $(call top_field,$(1),5)

# $(call top_verilate,OUTDIR,DEFINES,SOURCES[,FLAGS]) builds the harness with the chosen simulator
ifeq ($(TOP_SIM),verilator)
top_verilate = $(VERILATOR) $(TOP_VFLAGS) $(4) -Mdir $(1) $(2) -CFLAGS "$(TOP_CXXFLAGS) $(2)" $(3)
else ifeq ($(TOP_SIM),team)
top_verilate = $(if $(team_verilate),$(call team_verilate,$(TOP_VFLAGS) $(4) -Mdir $(1) $(2) -CFLAGS "$(TOP_CXXFLAGS) $(2)" $(3)),\
               $(error TOP_SIM=team needs the make function team_verilate))
else
$(error TOP_SIM must be verilator or team)
endif

.PHONY: test-top regress-top test-top-selftest top-rtl-present

# Top-level tests that run in make regress instead of make test. Each is a
# long run whose checks shorter tests of make test also make.
TOP_REGRESS  := wrap8 wrap-default full-latency full-throughput default-latency default-throughput default-fullpose \
                default-bandedge mesh-radial-default mesh-minify-default mesh-offset40-default mesh-offset512-default \
                mesh-zrows strip-latency-default strip-throughput-default layout-latency layout-throughput \
                random204 random214 middle-general middle-bandedge

# $(call top_goal,NAME,CONFIG[,GOAL]) files test-top-NAME under make regress
# when listed, otherwise under GOAL (test-top) and the coverage data
define top_goal
$(if $(filter $(1),$(TOP_REGRESS)),regress-top: test-top-$(1),$(or $(3),test-top): test-top-$(1)
TOP_TESTS_$(2) += $(1))
endef

# make test starts the top-level tests ahead of the unit tests, and the
# longest runs first, so that on a few cores none of them is left to run
# alone at the end
TEST_TARGETS := test-top $(TEST_TARGETS)
TOP_FIRST    := wrap-default wrap8 default-latency default-throughput default-fullpose mesh-offset512-default mesh-radial-default \
                mesh-minify-default layout-tall layout-latency layout-throughput random204 random214 \
                default-bandedge middle-general
test-top: $(addprefix test-top-,$(filter-out $(TOP_REGRESS),$(TOP_FIRST)))
regress-top: $(addprefix test-top-,$(filter $(TOP_REGRESS),$(TOP_FIRST)))

# ----------------------------------------------------------------------------
# Shared steps
# ----------------------------------------------------------------------------
top-rtl-present:
	@test -f $(ROOT)/rtl/fdb_top.sv && test -f $(ROOT)/rtl/fdb.f || \
	  { echo "test-top: FAIL, rtl/fdb_top.sv or rtl/fdb.f is missing, so no top-level test can run"; exit 1; }

# The model's own build of fdb_ref serves the tests whenever they use that model
ifeq ($(abspath $(TOP_MODEL_DIR)),$(MODEL_DIR))
$(TOP_OUT)/fdb_ref: $(MODEL_BUILD)/fdb_ref
	@mkdir -p $(TOP_OUT)
	@cp $< $@
else
$(TOP_OUT)/fdb_ref: $(wildcard $(TOP_MODEL_DIR)/*.cpp $(TOP_MODEL_DIR)/*.h)
	@mkdir -p $(TOP_OUT)
	@g++ $(TOP_CXXFLAGS) -O2 -o $@ $(TOP_MODEL_DIR)/fdb_ref.cpp $(TOP_MODEL) \
	  > $(TOP_OUT)/fdb_ref.log 2>&1 || { cat $(TOP_OUT)/fdb_ref.log; exit 1; }
endif

# Any change to the RTL, the harness or the model rebuilds every harness.
TOP_DEPS     := $(wildcard $(ROOT)/rtl/*.sv $(ROOT)/rtl/*.f $(ROOT)/rtl/*/*.sv $(ROOT)/rtl/*/*.f \
                  $(TOP_DV)/*.cpp $(TOP_DV)/*.h $(TOP_DV)/*.sv $(TOP_MODEL_DIR)/*.cpp $(TOP_MODEL_DIR)/*.h)

TOP_SOURCES  := rtl/lint/waivers.vlt rtl/lint/split.vlt -f rtl/fdb.f $(TOP_DV)/fdb_proj_mon.sv $(TOP_CPP) $(TOP_MODEL)

# Shipped builds of the Makefile and the harness builds of equal parameters
# whose Verilator output is their lint: build:config
LINT_HARNESS := default:default small:b8d8 layout:layout
LINT_CONFIGS := $(foreach pair,$(LINT_HARNESS),$(word 2,$(subst :, ,$(pair))))

ifeq ($(TOP_SIM),verilator)
# ----------------------------------------------------------------------------
# Harness builds in Verilator
# ----------------------------------------------------------------------------
# Verilation and C++ compile are separate steps, so that make lint verilates
# the lint builds with -Wall and make test compiles what it wrote. The other
# builds keep warnings non-fatal. The command line is kept in flags.txt, which
# changes, and so verilates again, when a make variable changes it.
TOP_VERILATE := --cc --exe --assert -O2 --x-assign unique --x-initial unique \
                --top-module fdb_top -o Vfdb_top
top_warnings  = $(if $(filter $(1),$(LINT_CONFIGS)),-Wall,-Wno-fatal)
top_command   = $(VERILATOR) $(TOP_VERILATE) $(call top_warnings,$(1)) $(call top_cov_flags,$(1)) \
                -Mdir $(TOP_OUT)/$(1)/obj $(call top_defines,$(1)) -CFLAGS "$(TOP_CXXFLAGS) $(call top_defines,$(1))" \
                $(TOP_SOURCES)

.PHONY: top-flags-changed

# $(call top_build_rule,CONFIG) verilates the harness around rtl/fdb.f and compiles it
define top_build_rule
.PHONY: top-build-$(1)
top-build-$(1): top-rtl-present $(TOP_OUT)/$(1)/obj/Vfdb_top

$(TOP_OUT)/$(1)/flags.txt: top-flags-changed
	@mkdir -p $(TOP_OUT)/$(1)
	@printf '%s\n' '$(subst ','"'"',$(call top_command,$(1)))' > $$@.new
	@if cmp -s $$@.new $$@; then rm $$@.new; else mv $$@.new $$@; fi

$(TOP_OUT)/$(1)/verilated: $(TOP_DEPS) $(COV_BINDS) $(wildcard $(ROOT)/rtl/lint/*.vlt) $(TOP_DV)/top.mk \
                           $(TOP_OUT)/$(1)/flags.txt | top-rtl-present
	@rm -f $$@
	@echo "verilator: harness build $(1)"
	@cd $(ROOT) && $(call top_command,$(1)) > $(TOP_OUT)/$(1)/verilate.log 2>&1 \
	  || { grep -A 4 '^%' $(TOP_OUT)/$(1)/verilate.log | head -n 200 | grep . || tail -n 40 $(TOP_OUT)/$(1)/verilate.log; exit 1; }
	@touch $$@

$(TOP_OUT)/$(1)/obj/Vfdb_top: $(TOP_OUT)/$(1)/verilated
	@echo "test-top: build $(1)"
	@$(MAKE) --no-print-directory -C $(TOP_OUT)/$(1)/obj -f Vfdb_top.mk $(VERILATOR_OPT) \
	  > $(TOP_OUT)/$(1)/build.log 2>&1 || { tail -n 40 $(TOP_OUT)/$(1)/build.log; exit 1; }
	@touch $$@
endef

else
# $(call top_build_rule,CONFIG) builds the harness around rtl/fdb.f
define top_build_rule
.PHONY: top-build-$(1)
top-build-$(1): top-rtl-present $(TOP_OUT)/$(1)/obj/Vfdb_top

$(TOP_OUT)/$(1)/obj/Vfdb_top: $(TOP_DEPS) $(TOP_DV)/top.mk | top-rtl-present
	@mkdir -p $(TOP_OUT)/$(1)
	@echo "test-top: build $(1)"
	@cd $(ROOT) && $(call top_verilate,$(TOP_OUT)/$(1)/obj,$(call top_defines,$(1)),$(TOP_SOURCES),$(call top_cov_flags,$(1))) \
	  > $(TOP_OUT)/$(1)/build.log 2>&1 || { tail -n 40 $(TOP_OUT)/$(1)/build.log; exit 1; }
	@touch $$@
endef
endif

$(foreach c,$(TOP_CONFIGS),$(eval $(call top_build_rule,$(firstword $(subst :, ,$(c))))))

# $(call lint_harness_rule,BUILD,CONFIG) is the Verilator lint of a shipped build
define lint_harness_rule
ifneq ($$(strip $$(call build_defines,$(1))),$$(strip $$(foreach f,2 3 4 5,$$(call top_field,$(2),$$(f)))))
$$(error shipped build $(1) and harness build $(2) differ in their parameters)
endif
.PHONY: lint-verilator-$(1)
ifeq ($(TOP_SIM),verilator)
lint-verilator-$(1): top-rtl-present $(TOP_OUT)/$(2)/verilated
	@echo "lint $(1): verilator -Wall passed on the harness build $(2)"
else
lint-verilator-$(1): top-rtl-present
	@echo "lint $(1): verilator"
	@cd $(ROOT) && $(VERILATOR) --lint-only -Wall --assert $(call top_defines,$(2)) --top-module fdb_top \
	  $(filter-out %.cpp,$(TOP_SOURCES))
endif
endef

$(foreach pair,$(LINT_HARNESS),$(eval $(call lint_harness_rule,$(word 1,$(subst :, ,$(pair))),$(word 2,$(subst :, ,$(pair))))))

# $(call top_harness,OBJDIR,TESTDIR,OPTIONS) runs the harness and keeps its log. State
# that reset does not set starts random (TOP_INIT 2) or zero (TOP_INIT 0).
top_harness = $(1)/Vfdb_top +verilator+seed+$(TOP_SEED) +verilator+rand+reset+$(TOP_INIT) --seed $(TOP_SEED) \
                --report $(2)/report.txt --coverage $(2)/coverage.dat $(3) > $(2)/run.log 2>&1

# $(call top_run,OBJDIR,TESTDIR,OPTIONS) runs the harness and fails on any error or missed figure
top_run = if $(call top_harness,$(1),$(2),$(3)) && grep -q "^PASS" $(2)/run.log; \
          then tail -n 15 $(2)/run.log; \
          else grep -E "^(ERROR|MISS)" $(2)/run.log | head -n 20; tail -n 15 $(2)/run.log; false; fi

# Exit status of the harness when its only failures are missed latency or frame time targets.
# It then names each missed figure on a line of its own (MISSED latency, MISSED frame-time).
TOP_FIGURES_MISSED := 3

# $(call top_known_run,NAME,OBJDIR,TESTDIR,OPTIONS,FIGURES) runs a test of TOP_KNOWN_FAIL. It passes
# when the harness passes or misses only the listed FIGURES, which are then reported, and fails
# on any other status or figure. The status is a shell variable, so the call must be expanded in
# the recipe.
top_known_run = { status=0; $(call top_harness,$(2),$(3),$(4)) || status=$$?; \
  if [ $$status -eq 0 ] && grep -q "^PASS" $(3)/run.log; then \
    tail -n 15 $(3)/run.log; echo "test-top: $(1) passes but is listed as a known failure"; \
  elif [ $$status -eq $(TOP_FIGURES_MISSED) ] && \
       ! grep "^MISSED " $(3)/run.log | grep -q -v -E "^MISSED ($(subst $(space),|,$(strip $(5)))) "; then \
    grep "^MISS " $(3)/run.log | head -n 5; \
    sed -n 's/^MISSED /test-top: $(1) KNOWN FAILURE (doc\/known_issues.rst), /p' $(3)/run.log; \
  else \
    grep -E "^(ERROR|MISS)" $(3)/run.log | head -n 20; tail -n 15 $(3)/run.log; \
    echo "test-top: $(1) FAIL, harness status $$status, which its known failure ($(strip $(5))) does not cover"; \
    false; fi; }

# $(call top_known_figures,NAME) lists the figures for which the test is known to fail
top_known_figures = $(patsubst $(1):%,%,$(filter $(1):%,$(TOP_KNOWN_FAIL)))

# $(call top_checked_run,NAME,OBJDIR,TESTDIR,OPTIONS) runs the harness, by top_known_run if the
# test is listed. Every caller expands it in the recipe.
top_checked_run = $(if $(call top_known_figures,$(1)),\
                    $(call top_known_run,$(1),$(2),$(3),$(4),$(call top_known_figures,$(1))),\
                    $(call top_run,$(2),$(3),$(4)))

# ----------------------------------------------------------------------------
# Harness self-test on the copy-engine stand-in
# ----------------------------------------------------------------------------
# Each planted fault must make the harness fail with the named message.
TOP_ST       := $(TOP_OUT)/selftest
TOP_ST_OPTS  := --pos-mask 0x9 --isp 90 --isp-delay 3000 --case $(TOP_ST)/case
TOP_ST_ERRS  := --expect $(TOP_ST)/zeroed --rd-err 1:2:3:0 --rd-err 1:4:5:0 --wr-err 2:8:9:0
TOP_ST_FAULTS := 1:"samples differ from the model" 2:"read before its row is ready" \
                 3:"writes outside the eye planes" 4:"WLAST" 5:"position (" \
                 6:"samples differ from the model" 7:"size 4, expected 5" \
                 8:"share a centre but increment" 9:"identical cameras but base entry" \
                 10:"DONE_INFO of job 1" 11:"frame done with no job outstanding" \
                 12:"CNT_RD_ERR" 13:"watchdog" 14:"reset cycle 0: AXI master valid or ready high (o_wr_bready)"

test-top: test-top-selftest
test-top-selftest:
	@rm -rf $(TOP_ST) && mkdir -p $(TOP_ST)/zeroed
	@echo "test-top: harness self-test"
	@cd $(ROOT) && $(call top_verilate,$(TOP_ST)/obj,-DFDB_MAX_WIDTH=256 -DFDB_BAND=32 -DFDB_DEPTH_BITS=12,\
	  rtl/common/fdb_pkg.sv $(TOP_DV)/selftest/fdb_top_copy.sv $(TOP_DV)/fdb_proj_mon.sv $(TOP_CPP) $(TOP_MODEL)) \
	  > $(TOP_ST)/build.log 2>&1 || { tail -n 40 $(TOP_ST)/build.log; exit 1; }
	@$(PYTHON) $(TOP_DV)/selftest/make_case.py --out $(TOP_ST)/case
	@mkdir -p $(TOP_ST)/clean && $(call top_run,$(TOP_ST)/obj,$(TOP_ST)/clean,$(TOP_ST_OPTS))
	@mkdir -p $(TOP_ST)/reset && $(call top_run,$(TOP_ST)/obj,$(TOP_ST)/reset,$(TOP_ST_OPTS) --reset-after-reads 150)
	@cp $(TOP_ST)/case/job*.txt $(TOP_ST)/zeroed/ && \
	  $(TOP_ST)/obj/Vfdb_top --case $(TOP_ST)/case --prepare-error-case $(TOP_ST)/zeroed $(TOP_ST_ERRS) && \
	  $(PYTHON) $(TOP_DV)/selftest/make_case.py --out $(TOP_ST)/zeroed --expect-only
	@mkdir -p $(TOP_ST)/errors && $(call top_run,$(TOP_ST)/obj,$(TOP_ST)/errors,$(TOP_ST_OPTS) $(TOP_ST_ERRS))
	@set -e; for f in $(TOP_ST_FAULTS); do \
	  n=$${f%%:*}; text=$${f#*:}; mkdir -p $(TOP_ST)/fault$$n; \
	  rc=0; $(TOP_ST)/obj/Vfdb_top +fault=$$n $(TOP_ST_OPTS) $(TOP_ST_ERRS) > $(TOP_ST)/fault$$n/run.log 2>&1 || rc=$$?; \
	  test $$rc -eq 1 || { echo "test-top: self-test FAIL, planted fault $$n ended with status $$rc, not 1"; exit 1; }; \
	  grep -q "^ERROR.*$$text" $(TOP_ST)/fault$$n/run.log || \
	    { echo "test-top: self-test FAIL, fault $$n not reported as '$$text'"; tail -n 20 $(TOP_ST)/fault$$n/run.log; exit 1; }; \
	  echo "test-top: self-test fault $$n caught ($$text)"; done

# ----------------------------------------------------------------------------
# Memory model checks
# ----------------------------------------------------------------------------
# The history read port's latency, order and stale reads, and the first port
# unchanged beside it, on the memory model alone
TOP_MEM_TEST := $(TOP_OUT)/axi_mem_test/axi_mem_test

.PHONY: test-top-axi-mem
test-top: test-top-axi-mem
test-top-axi-mem:
	@mkdir -p $(dir $(TOP_MEM_TEST))
	@echo "test-top: memory model checks"
	@g++ $(TOP_CXXFLAGS) -O1 -Wall -Wextra -Werror -DFDB_MAX_WIDTH=256 -DFDB_BAND=8 -DFDB_DEPTH_BITS=8 \
	  -DFDB_MESH_ROWS=16 -o $(TOP_MEM_TEST) $(TOP_DV)/selftest/axi_mem_test.cpp $(TOP_DV)/axi_mem.cpp
	@$(TOP_MEM_TEST) > $(dir $(TOP_MEM_TEST))/run.log 2>&1 || { cat $(dir $(TOP_MEM_TEST))/run.log; exit 1; }
	@cat $(dir $(TOP_MEM_TEST))/run.log

# ----------------------------------------------------------------------------
# Shared cases
# ----------------------------------------------------------------------------
# Tests of one build that render the same scene with the same options share
# one case folder, rendered and run through the model once per make call, and
# each sees it as a link in its own folder.
TOP_CASES    := $(TOP_OUT)/cases
empty        :=
space        := $(empty) $(empty)

# $(call top_case_key,CONFIG,SCENE,SCENE_OPTIONS) names the case folder
top_case_key = $(subst $(space),_,$(strip $(1) $(2) $(3)))

# $(call top_case_rule,KEY,CONFIG,SCENE,SCENE_OPTIONS) renders the case (top-scene-KEY)
# and runs the model on it (top-case-KEY), once for all the tests that name it
define top_case_rule
ifndef TOP_CASE_$(1)
TOP_CASE_$(1) := 1
.PHONY: top-scene-$(1) top-case-$(1)
top-scene-$(1):
	@rm -rf $(TOP_CASES)/$(1) && mkdir -p $(TOP_CASES)/$(1)
	@$(PYTHON) $(ROOT)/dv/scenes/raycast.py --out $(TOP_CASES)/$(1) --scene $(3) $(4) \
	  --depth-bits $(call top_field,$(2),4) --band $(call top_field,$(2),3) --mesh-rows $(call top_field,$(2),5) \
	  > $(TOP_CASES)/$(1)/scene.log 2>&1 \
	  || { cat $(TOP_CASES)/$(1)/scene.log; exit 1; }

top-case-$(1): top-scene-$(1) $(TOP_OUT)/fdb_ref
	@$(TOP_OUT)/fdb_ref $(call top_model_opt,$(2)) $(TOP_CASES)/$(1)/$(3) > $(TOP_CASES)/$(1)/model.log 2>&1 \
	  || { cat $(TOP_CASES)/$(1)/model.log; exit 1; }
endif
endef

# $(call top_case_link,NAME,KEY,SCENE) links the shared case into the test folder
top_case_link = ln -s ../cases/$(2)/$(3) $(TOP_OUT)/$(1)/$(3)

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
# $(call top_test,NAME,CONFIG,SCENE,OPTIONS[,SCENE_OPTIONS]) runs the harness on the
# shared case of SCENE.
define top_test
$(call top_case_rule,$(call top_case_key,$(2),$(3),$(5)),$(2),$(3),$(5))
.PHONY: test-top-$(1)
$(call top_goal,$(1),$(2))
test-top-$(1): top-build-$(2) top-case-$(call top_case_key,$(2),$(3),$(5))
	@rm -rf $(TOP_OUT)/$(1) && mkdir -p $(TOP_OUT)/$(1)
	@echo "test-top: $(1) ($(3) scene, build $(2))"
	@$(call top_case_link,$(1),$(call top_case_key,$(2),$(3),$(5)),$(3))
	@$$(call top_checked_run,$(1),$(TOP_OUT)/$(2)/obj,$(TOP_OUT)/$(1),--case $(TOP_OUT)/$(1)/$(3) $(4))
endef

# The read-error test compares against the model run on references whose
# failed bursts are zeroed, which is what the block must deliver.
TOP_RD_ERRORS := --rd-err 0:2:40:0 --rd-err 0:3:7:0 --rd-err 0:4:20:0 --wr-err 0:6:11:0 --wr-err 0:9:30:0

define top_error_test
$(call top_case_rule,$(call top_case_key,$(2),$(3),$(5)),$(2),$(3),$(5))
.PHONY: test-top-$(1)
$(call top_goal,$(1),$(2))
test-top-$(1): top-build-$(2) top-scene-$(call top_case_key,$(2),$(3),$(5)) $(TOP_OUT)/fdb_ref
	@rm -rf $(TOP_OUT)/$(1) && mkdir -p $(TOP_OUT)/$(1)/zeroed
	@echo "test-top: $(1) ($(3) scene, build $(2))"
	@$(call top_case_link,$(1),$(call top_case_key,$(2),$(3),$(5)),$(3))
	@cp $(TOP_OUT)/$(1)/$(3)/job*.txt $(TOP_OUT)/$(1)/$(3)/t*.raw $(TOP_OUT)/$(1)/zeroed/
	@$(TOP_OUT)/$(2)/obj/Vfdb_top --case $(TOP_OUT)/$(1)/$(3) --prepare-error-case $(TOP_OUT)/$(1)/zeroed $(4)
	@$(TOP_OUT)/fdb_ref $(call top_model_opt,$(2)) $(TOP_OUT)/$(1)/zeroed > $(TOP_OUT)/$(1)/model.log 2>&1 \
	  || { cat $(TOP_OUT)/$(1)/model.log; exit 1; }
	@$(call top_run,$(TOP_OUT)/$(2)/obj,$(TOP_OUT)/$(1),--case $(TOP_OUT)/$(1)/$(3) --expect $(TOP_OUT)/$(1)/zeroed $(4))
endef

# Tests that miss a latency or frame time target for a reason listed in
# doc/known_issues.rst, one NAME:FIGURE entry (latency or frame-time) per
# figure. The miss is reported and does not stop the suite, while any other
# failure of these tests does.
TOP_KNOWN_FAIL :=

$(eval $(call top_test,general,b32d12,general,--isp paced --check-latency))
$(eval $(call top_test,generalahead,b32d12,general,--isp paced --isp-delay 3500 --check-latency))
$(eval $(call top_test,backtoback,b8d8,multiframe,--isp burst --check-frame-time))
$(eval $(call top_test,identity,b32d12,identity,--expect-identity))
$(eval $(call top_test,rotation,b8d8,rotation,--isp paced --expect-rotation))
$(eval $(call top_test,bandedge,b32d12,band_edge,--isp 600))
$(eval $(call top_test,bandedge8,b8d8,band_edge,--isp 600))
$(eval $(call top_error_test,readerror,b32d12,invalid_row,$(TOP_RD_ERRORS)))
$(eval $(call top_error_test,readerrornext,b8d8,multiframe,--isp burst --rd-err 1:2:1:0 --rd-err 1:0:2:0))
$(eval $(call top_test,posechange,b32d12,multiframe,--jobs 2 --isp burst --late-from 1 --late-delay 2000 --late-pace 400))
$(eval $(call top_test,reset,b8d8,multiframe,--isp 150 --reset-after-reads 400))

# A reset of three cycles while ARVALID, AWVALID or WVALID waits for its ready,
# which the slave holds low from the given number of handshakes on, at each
# shipped build (name suffix:harness build)
TOP_WAIT_RESETS := ar:20 aw:4 w:24
TOP_WAIT_BUILDS := 8:b8d8 -default:default -layout:layout
TOP_WAIT_SCENE  := --width 128 --height 32 --frames 2
top_wait_name    = reset-$(firstword $(subst :, ,$(1)))wait$(firstword $(subst :, ,$(2)))
top_wait_test    = $(eval $(call top_test,$(call top_wait_name,$(1),$(2)),$(lastword $(subst :, ,$(2))),multiframe,\
                     --isp burst --reset-in-wait $(1),$(TOP_WAIT_SCENE)))
TOP_WAIT_TESTS  := $(foreach b,$(TOP_WAIT_BUILDS),$(foreach w,$(TOP_WAIT_RESETS),$(call top_wait_name,$(w),$(b))))

$(foreach b,$(TOP_WAIT_BUILDS),$(foreach w,$(TOP_WAIT_RESETS),$(call top_wait_test,$(w),$(b))))
.PHONY: test-top-resetwait
test-top-resetwait: $(addprefix test-top-,$(TOP_WAIT_TESTS))

# ----------------------------------------------------------------------------
# Builds across the parameter range
# ----------------------------------------------------------------------------
# Frames keep the full width of each build, with reduced heights to hold CI
# time. The general scene of the default and layout builds is the multiframe
# scene, whose three poses also give the steady-state frame time, because the
# frame time is taken between frame-done pulses after the first frame's fill.
# At 128 rows the default build already shows the eye-row latency of a full
# frame (40.85 against 40.88 row times in measure-full). layout-tall is the one
# test at the largest height, 2048 rows, on frames 128 pixels wide.
TOP_W2048    := --width 2048 --height 128 --frames 3
TOP_W1024    := --width 1024 --height 256
TOP_W512     := --width 512 --height 256 --frames 3
TOP_EDGE     := --height 128

$(eval $(call top_test,default-latency,default,multiframe,--isp paced --check-latency,$(TOP_W2048)))
$(eval $(call top_test,default-throughput,default,multiframe,--isp burst --check-frame-time,$(TOP_W2048)))
$(eval $(call top_test,default-bandedge,default,band_edge,--isp burst,--width 2048 $(TOP_EDGE)))
$(eval $(call top_test,layout-latency,layout,multiframe,--isp paced --check-latency,$(TOP_W512)))
$(eval $(call top_test,layout-throughput,layout,multiframe,--isp burst --check-frame-time,$(TOP_W512)))
$(eval $(call top_test,layout-bandedge,layout,band_edge,--isp burst,--width 512 $(TOP_EDGE)))
$(eval $(call top_test,layout-tall,layout,multiframe,--isp burst --check-frame-time,--width 128 --height 2048 --frames 2))
$(eval $(call top_test,middle-general,middle,general,--isp paced --check-latency,$(TOP_W1024)))
$(eval $(call top_test,middle-bandedge,middle,band_edge,--isp burst,--width 1024 $(TOP_EDGE)))

# ----------------------------------------------------------------------------
# Full pose range
# ----------------------------------------------------------------------------
# Five jobs put every camera at the limits of the pose range, one axis at a
# time and combined. At 48 rows a shift of BAND + 1 to 47 rows stays in the
# frame, so the band drops pixels at the default build as well.
TOP_FULLPOSE := --height 48

$(eval $(call top_test,default-fullpose,default,full_pose,--isp paced --check-latency,--width 2048 $(TOP_FULLPOSE)))
$(eval $(call top_test,layout-fullpose,layout,full_pose,--isp paced --check-latency,--width 512 $(TOP_FULLPOSE)))

# ----------------------------------------------------------------------------
# Narrow frames
# ----------------------------------------------------------------------------
# The narrowest frame has the shortest row time, so the fixed delay from the
# push to a valid table bank and any per-row overhead weigh most there. The
# latency tests push the job as its ISP frame starts.
TOP_NARROW   := --width 64 --height 128

# Known failure: the eye-row latency of 64-pixel frames at BAND 32 misses its
# target
TOP_KNOWN_FAIL += narrow-latency:latency

TOP_NARROW_LATENCY := --isp paced --check-latency

$(eval $(call top_test,narrow-latency,b32d12,general,$(TOP_NARROW_LATENCY),$(TOP_NARROW)))
$(eval $(call top_test,narrow-latency8,b8d8,general,--isp paced --check-latency,$(TOP_NARROW)))
$(eval $(call top_test,narrow-throughput,b32d12,multiframe,--isp burst --check-frame-time,$(TOP_NARROW) --frames 3))

# The case of narrow-latency runs again with its first eye byte corrupted in
# the memory model. The known-failure rule must fail that run with the sample
# mismatch, which the latency miss of the same run does not excuse.
TOP_PLANTED     := $(TOP_OUT)/known-planted
TOP_PLANTED_KEY := $(call top_case_key,b32d12,general,$(TOP_NARROW))

.PHONY: test-top-known-planted
test-top: test-top-known-planted
test-top-known-planted: top-build-b32d12 top-case-$(TOP_PLANTED_KEY)
	@rm -rf $(TOP_PLANTED) && mkdir -p $(TOP_PLANTED)
	@echo "test-top: known-planted (narrow-latency with a corrupted eye byte, build b32d12)"
	@if ( $(call top_known_run,narrow-latency,$(TOP_OUT)/b32d12/obj,$(TOP_PLANTED),--case $(TOP_CASES)/$(TOP_PLANTED_KEY)/general \
	  $(TOP_NARROW_LATENCY) --corrupt-eye-byte,latency) ) > $(TOP_PLANTED)/rule.log 2>&1; then cat $(TOP_PLANTED)/rule.log; \
	  echo "test-top: known-planted FAIL, the known-failure rule passed a run with a corrupted eye byte"; exit 1; fi
	@grep -q "FAIL, harness status 1," $(TOP_PLANTED)/rule.log && \
	  grep -q "^ERROR.*samples differ from the model" $(TOP_PLANTED)/run.log || { cat $(TOP_PLANTED)/rule.log; \
	  echo "test-top: known-planted FAIL, the rule did not fail on the sample mismatch"; exit 1; }
	@grep -m 1 "^ERROR.*samples differ" $(TOP_PLANTED)/run.log
	@echo "test-top: known-planted caught by the known-failure rule"

# Full frames at the default build take tens of minutes
TOP_FULL       := --width 2048 --height 2048 --frames 2

$(eval $(call top_test,full-latency,default,multiframe,--isp paced --check-latency --max-cycles 40000000,$(TOP_FULL)))
$(eval $(call top_test,full-throughput,default,multiframe,--isp burst --check-frame-time --max-cycles 40000000,$(TOP_FULL)))

.PHONY: measure-full
measure-full: test-top-full-latency test-top-full-throughput
	@for t in full-latency full-throughput; do \
	  echo "measure-full: $$t"; grep -E "^(frame_time_ratio|latency_rows_max|position_error_max_px|psnr_margin_min_db)" \
	    $(TOP_OUT)/$$t/report.txt | sed 's/^/  /'; done

# ----------------------------------------------------------------------------
# Per-strip poses
# ----------------------------------------------------------------------------
# Each test renders an ordinary scene, derives its strip jobs with
# strip_case.py (SRC:ROWS:POSES[:FAILS] per job), runs the model on them and
# then the harness. Jobs of the same pose with strips disabled come from the
# same source job, so the model's planes and the planes written can be
# compared between them.
STRIP_CASE   := $(TOP_DV)/strip_case.py
STRIP_TALL   := --width 64 --height 512

# $(call strip_counter,TEST,FILE,AWK CONDITION) fails unless the model's counters of one job meet
# the condition (pose, drops)
strip_counter = { awk '$$$$1 == "POSE" { pose = $$$$2 } $$$$1 == "BAND_DROPS" { drops = $$$$2 } END { exit !($(3)) }' \
                  $(TOP_OUT)/$(1)/strip/$(2) || { echo "test-top: $(1) FAIL, the model's $(2) does not meet $(3)"; exit 1; }; }

# $(call strip_report,TEST,KEY,VALUE) fails unless the harness report holds KEY VALUE
strip_report = { awk '$$$$1 == "$(2)" && $$$$2 == $(3) { hit = 1 } END { exit !hit }' $(TOP_OUT)/$(1)/report.txt \
                 || { echo "test-top: $(1) FAIL, the report does not give $(2) $(3)"; false; }; }

# $(call strip_same,TEST,STEM,REFERENCE JOB,JOBS) fails unless the planes of the jobs equal those
# of the reference job, for the model (m) or the planes written (e)
strip_same = for j in $(4); do for p in 0_y 0_c 1_y 1_c; do cmp -s $(2)$$$${j}_$$$${p}.raw $(2)$(3)_$$$${p}.raw || \
               { echo "test-top: $(1) FAIL, plane $$$${p} of job $$$${j} differs from job $(3) in $(2)*"; exit 1; }; done; done

# $(call strip_counters_same,TEST,REFERENCE JOB,JOBS) fails unless the model's counters of the jobs
# equal those of the reference job
strip_counters_same = for j in $(3); do cmp -s $(TOP_OUT)/$(1)/strip/m$$$${j}_counters.txt \
                        $(TOP_OUT)/$(1)/strip/m$(2)_counters.txt || \
                        { echo "test-top: $(1) FAIL, the model's counters of job $$$${j} differ from job $(2)"; exit 1; }; done

# $(call strip_run,NAME,CONFIG,OPTIONS,CHECK) runs the harness on FOLDER/strip, as a known failure
# if listed, and then CHECK
strip_run = $$(call top_checked_run,$(1),$(TOP_OUT)/$(2)/obj,$(TOP_OUT)/$(1),$(3)) && $(4)

# $(call strip_test,NAME,CONFIG,SCENE,SCENE_OPTIONS,JOBS,OPTIONS[,READ ERRORS[,MODEL CHECK[,RUN CHECK]]])
# With read errors the model runs again on a copy whose failed reference and knot bursts are zeroed.
define strip_test
$(call top_case_rule,$(call top_case_key,$(2),$(3),$(4)),$(2),$(3),$(4))
.PHONY: test-top-$(1)
$(call top_goal,$(1),$(2))
test-top-$(1): top-build-$(2) top-scene-$(call top_case_key,$(2),$(3),$(4)) $(TOP_OUT)/fdb_ref
	@rm -rf $(TOP_OUT)/$(1) && mkdir -p $(TOP_OUT)/$(1)/zeroed $(TOP_OUT)/$(1)/seen
	@echo "test-top: $(1) ($(3) scene with strips, build $(2))"
	@$(PYTHON) $(STRIP_CASE) --src $(TOP_CASES)/$(call top_case_key,$(2),$(3),$(4))/$(3) --out $(TOP_OUT)/$(1)/strip $(5)
	@$(TOP_OUT)/fdb_ref $(call top_model_opt,$(2)) $(TOP_OUT)/$(1)/strip > $(TOP_OUT)/$(1)/model.log 2>&1 \
	  || { cat $(TOP_OUT)/$(1)/model.log; exit 1; }
	@$(if $(8),$(8),true)
	@$(if $(7),cp $(TOP_OUT)/$(1)/strip/job*.txt $(TOP_OUT)/$(1)/strip/t*.raw $(TOP_OUT)/$(1)/zeroed/ && \
	  $(TOP_OUT)/$(2)/obj/Vfdb_top --case $(TOP_OUT)/$(1)/strip --prepare-error-case $(TOP_OUT)/$(1)/zeroed $(7) && \
	  $(TOP_OUT)/fdb_ref $(call top_model_opt,$(2)) $(TOP_OUT)/$(1)/zeroed > $(TOP_OUT)/$(1)/zeroed.log 2>&1 \
	  || { cat $(TOP_OUT)/$(1)/zeroed.log; exit 1; },true)
	@$(call strip_run,$(1),$(2),--case $(TOP_OUT)/$(1)/strip $(if $(7),--expect $(TOP_OUT)/$(1)/zeroed $(7)) \
	  --dump $(TOP_OUT)/$(1)/seen $(6),$(if $(9),$(9),true))
endef

# Strips disabled with STRIP_ROWS 3 and misaligned table bases, then the same
# job with no strip register written, must give the same planes.
$(eval $(call strip_test,strip-off,b32d12,general,--width 64 --height 256,0:off:- 0:none:-,--isp paced,,\
  $(call strip_same,strip-off,$(TOP_OUT)/strip-off/strip/m,1,0) && $(call strip_counters_same,strip-off,1,0),\
  $(call strip_same,strip-off,$(TOP_OUT)/strip-off/seen/e,1,0)))

# A table of the job's own poses at STRIP_MIN and as one strip of H rows must
# give the planes, counters and flags of the same job with strips disabled.
$(eval $(call strip_test,strip-same,b32d12,general,$(STRIP_TALL),0:256:job 0:512:job 0:off:-,--isp paced,,\
  $(call strip_same,strip-same,$(TOP_OUT)/strip-same/strip/m,2,0 1) && \
  $(call strip_counters_same,strip-same,2,0 1),\
  $(call strip_same,strip-same,$(TOP_OUT)/strip-same/seen/e,2,0 1)))

# Five strips of STRIP_MIN with a last strip of 48 rows, two strips with a
# last strip of 112 rows, and the largest STRIP_ROWS, 2048, on a frame of 176
# rows, each strip of each reference with a pose of its own.
$(eval $(call strip_test,strip-longlast,layout,general,--width 128 --height 176,0:32:step 0:64:step 0:2048:step,\
  --isp paced,,,$(call strip_report,strip-longlast,cover_long_last_strip,2) && \
  $(call strip_report,strip-longlast,cover_frame_below_strip,1)))

# Strip 1 of reference 0 pitched by 8 degrees exceeds BAND, and the same job
# with strips disabled does not.
$(eval $(call strip_test,strip-pose,b32d12,general,$(STRIP_TALL),0:256:pitch0.1.-8 0:off:-,--isp paced,,\
  $(call strip_counter,strip-pose,m0_counters.txt,pose == 1 && drops > 0) && \
  $(call strip_counter,strip-pose,m1_counters.txt,pose == 0)))

# A failed pose burst of each reference, in two jobs, and a failed depth burst
$(eval $(call strip_test,strip-readerror,b32d12,general,$(STRIP_TALL),0:256:step:0.0 0:256:step:1.0,--isp paced,\
  --rd-err 0:2:300:0,,$(call strip_report,strip-readerror,pose_read_errors,2)))

# Two knot rows zeroed by failed mesh bursts with strips at STRIP_MIN
$(eval $(call strip_test,strip-mesherror-default,default,mesh,--mesh radial --width 256 --height 256,0:128:step,\
  --isp paced,--rd-err 0:10:1:0 --rd-err 0:11:2:0,,$(call strip_report,strip-mesherror-default,mesh_read_errors,2)))

# Strips enabled, disabled with fields an enabled push would refuse, and at
# twice STRIP_MIN, queued while the previous frame drains, later frames late
$(eval $(call strip_test,strip-change,b32d12,multiframe,$(STRIP_TALL) --frames 3,0:256:step 1:off:- 2:512:step,\
  --isp burst --late-from 1 --late-delay 2000 --late-pace 100))

# Reset while eye 0 of the second frame is written, then every job again
$(eval $(call strip_test,strip-reset,b8d8,multiframe,--width 128 --height 128 --frames 3,0:64:step 1:64:step 2:128:step,\
  --isp 150 --reset-in-frame 1))

# Pushes refused by each strip check ahead of the job that runs. At the
# layout build a frame 64 pixels wide is the one whose STRIP_MIN strips are
# below STRIP_PIX_MIN.
$(eval $(call strip_test,strip-refused,layout,general,--width 64 --height 128,0:64:step,--isp paced --strip-refusals,,,\
  $(call strip_report,strip-refused,refused_pushes,6)))

include $(TOP_DV)/random.mk
include $(TOP_DV)/mesh.mk
include $(TOP_DV)/wrap.mk
include $(TOP_DV)/strip.mk

test-top:
	@echo "test-top: all top-level tests passed"

