# ============================================================================
# Makefile : Farandole-DIBR build, lint and test entry points
# ============================================================================

SHELL        := /bin/bash
ROOT         := $(abspath .)
BUILD        ?= $(ROOT)/build
VERILATOR    ?= verilator
SLANG        ?= slang

# Verilator builds take no job count of their own. The C++ compile of each
# build joins the job slots of this make, so make -j$(nproc) spreads every
# build over the machine without running nproc compilers per build. The
# generated code is compiled at -O1, and its one-time set-up code at -O0,
# because -O2 made the compile of a top-level harness about four times longer
# for tests that ran about a third faster.
VERILATOR_OPT ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
VERILATOR_CC ?= -MAKEFLAGS "$(VERILATOR_OPT)"

# A compiler cache, where installed, shares the Verilator runtime objects
# between builds and serves the rebuilds of the mutation campaign. Paths are
# hashed relative to the tree, so that equal compiles in other build folders
# hit. Generated code that holds absolute source paths (in assertion
# messages) still misses in a copy of the tree. Verilator's precompiled
# headers need the first two sloppiness keys, and the header times are ignored
# because every verilation writes its headers just ahead of their compile.
OBJCACHE     ?= $(if $(shell command -v ccache),ccache)
export OBJCACHE
export CCACHE_BASEDIR ?= $(ROOT)
export CCACHE_NOHASHDIR := 1
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime

include tools/tools.mk
include syn/syn.mk
include $(wildcard dv/coverage/coverage.mk)

# Shipped builds: name:MAX_WIDTH:BAND:DEPTH_BITS:MESH_ROWS
BUILDS       := default:2048:32:12:32 small:256:8:8:16 layout:512:8:12:8
BUILD_NAMES  := $(foreach b,$(BUILDS),$(firstword $(subst :, ,$(b))))
build_defines = $(foreach f,2 3 4 5,$(word $(f),$(subst :, ,$(filter $(1):%,$(BUILDS)))))
build_flags   = $(join -DFDB_MAX_WIDTH= -DFDB_BAND= -DFDB_DEPTH_BITS= -DFDB_MESH_ROWS=,$(call build_defines,$(1)))

TEST_TARGETS :=

include dv/unit/rules.mk
include $(wildcard dv/unit/*/unit.mk dv/model/unit.mk)
include $(wildcard dv/top/top.mk)
include dv/mutants/mutants.mk
include $(wildcard dv/formal/formal.mk)
include pnr/pnr.mk

.PHONY: all lint elab test regress clean
all: lint test elab

LINT_TOP     ?= fdb_top
LINT_FILES   := rtl/fdb.f

.PHONY: $(addprefix lint-,$(BUILD_NAMES)) $(addprefix elab-,$(BUILD_NAMES))
lint: lint-regs $(addprefix lint-,$(BUILD_NAMES))
elab: $(addprefix elab-,$(BUILD_NAMES))

# Verilator checks each shipped build with -Wall in the verilation of the
# top-level harness build of equal parameters (LINT_HARNESS in top.mk), and
# make test compiles the C++ it wrote. The check covers the whole RTL at the
# build's parameters, the position monitor bound into it and, in coverage
# builds, the bound cover points. Any warning fails the lint.
$(addprefix lint-,$(BUILD_NAMES)): lint-%: lint-verilator-%
	@echo "lint $*: slang"
	@$(SLANG) --quiet $(call build_flags,$*) -f $(LINT_FILES) --top $(LINT_TOP)

$(addprefix elab-,$(BUILD_NAMES)): elab-%:
	@mkdir -p $(BUILD)/elab
	@echo "elab $*"
	@$(call team_elab,$(LINT_FILES),$(LINT_TOP),$(call build_flags,$*)) > $(BUILD)/elab/$*.log 2>&1 \
	  || { cat $(BUILD)/elab/$*.log; exit 1; }
	@tail -n 3 $(BUILD)/elab/$*.log

# Register header against the register map of the interface document
.PHONY: lint-regs
lint-regs:
	@python3 sw/check_regs.py doc/interface.rst sw/fdb_regs.h

test: $(TEST_TARGETS)
	@echo "test: targets $(TEST_TARGETS)"
	@echo "test: $(words $(TEST_TARGETS)) passed, 0 failed"

# Long runs that every release adds to make test
regress: regress-top measure-full mutants-equiv
	@echo "regress: regress-top, measure-full and mutants-equiv passed"

clean:
	rm -rf $(BUILD)
