# ============================================================================
# coverage.mk : line, branch and cover point coverage of the RTL
# ============================================================================

COVERAGE     ?= 1
COV_OUT      := $(BUILD)/coverage
COV_DV       := $(ROOT)/dv/coverage
COV_TARGET   := 90

# Cover points of the test plan, bound into the RTL of every build that has
# the module
COV_BINDS    := $(addprefix $(COV_DV)/fdb_cov_,$(addsuffix .sv,fwd dband rd rev hfill blend wr mesh outside strip_fwd strip_rev strip_xfm strip_ring))

# Flags the test fragments add to their builds and runs. The tests of make test
# run instrumented, and COVERAGE=0 builds them without the counters.
ifeq ($(COVERAGE),1)
COV_VFLAGS   := --coverage-line --coverage-user $(COV_BINDS)
cov_file      = +verilator+coverage+file+$(1)
cov_env       = FDB_COVERAGE_FILE=$(1)
cov_dump      = +define+FDB_COV_TOP=$(1) $(COV_DV)/fdb_cov_dump.sv $(COV_DV)/fdb_cov_dump.cpp
endif

# Data every full run of make test must leave, relative to the build folder.
# Of the top-level tests, those of the builds in TOP_COV_CONFIGS (top.mk) are
# instrumented, because a coverage build of the wider harnesses costs many
# minutes and compiles the same RTL.
COV_DATA      = ctrl xfm/fp xfm/d12 xfm/d8 rd/default rd/small fwd/recip \
                $(foreach b,default small layout,fwd/proj_$(b)) \
                $(foreach b,default small layout macros,fwd/band_$(b)) \
                $(foreach u,rev wr blend hfill,$(u)/default $(u)/small) rev/ref1 mesh/default mesh/layout zring/default zring/small xring/default xring/small xring/layout \
                $(addprefix harness/,$(foreach c,$(TOP_COV_CONFIGS),$(TOP_TESTS_$(c))))

# The report reads the data that make test left, and fails when a run is
# missing or older than the RTL.
.PHONY: coverage
coverage:
	@rm -rf $(COV_OUT)
	@$(PYTHON) $(COV_DV)/cov_report.py --root $(ROOT) --data $(BUILD) --out $(COV_OUT) \
	  --expect "$(COV_DATA)" --exclude $(COV_DV)/exclusions.txt --cover-points $(COV_DV)/cover_points.txt \
	  --target $(COV_TARGET)
