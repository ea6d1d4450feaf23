# ============================================================================
# Makefile : Farandole-DIBR build, lint and test entry points
# ============================================================================

SHELL        := /bin/bash
ROOT         := $(abspath .)
BUILD        ?= $(ROOT)/build
VERILATOR    ?= verilator
SLANG        ?= slang
JOBS         ?= $(shell nproc)

include tools/tools.mk
include syn/syn.mk
include $(wildcard dv/coverage/coverage.mk)

# Shipped builds: name:MAX_WIDTH:BAND:DEPTH_BITS
BUILDS       := default:2048:32:12 small:256:8:8 layout:512:8:12

TEST_TARGETS :=

include dv/unit/rules.mk
include $(wildcard dv/unit/*/unit.mk dv/model/unit.mk)
include $(wildcard dv/top/top.mk)
include dv/mutants/mutants.mk
include $(wildcard dv/formal/formal.mk)
include pnr/pnr.mk

.PHONY: all lint elab test clean
all: lint test elab

LINT_TOP     ?= fdb_top
LINT_FILES   := rtl/fdb.f

lint:
	@set -e; for b in $(BUILDS); do \
	  IFS=: read -r n w band d <<< "$$b"; \
	  defs="-DFDB_MAX_WIDTH=$$w -DFDB_BAND=$$band -DFDB_DEPTH_BITS=$$d"; \
	  echo "lint $$n: verilator"; \
	  $(VERILATOR) --lint-only -Wall $$defs rtl/lint/waivers.vlt -f $(LINT_FILES) --top-module $(LINT_TOP); \
	  echo "lint $$n: slang"; \
	  $(SLANG) --quiet $$defs -f $(LINT_FILES) --top $(LINT_TOP); \
	done

elab:
	@set -e; mkdir -p $(BUILD)/elab; for b in $(BUILDS); do \
	  IFS=: read -r n w band d <<< "$$b"; \
	  defs="-DFDB_MAX_WIDTH=$$w -DFDB_BAND=$$band -DFDB_DEPTH_BITS=$$d"; \
	  echo "elab $$n"; \
	  $(call team_elab,$(LINT_FILES),$(LINT_TOP),$$defs) > $(BUILD)/elab/$$n.log 2>&1 || { cat $(BUILD)/elab/$$n.log; exit 1; }; \
	  tail -n 3 $(BUILD)/elab/$$n.log; \
	done

test: $(TEST_TARGETS)
	@echo "test: targets $(TEST_TARGETS)"
	@echo "test: $(words $(TEST_TARGETS)) passed, 0 failed"

clean:
	rm -rf $(BUILD)
