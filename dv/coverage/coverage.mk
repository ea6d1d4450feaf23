# ============================================================================
# coverage.mk : line, branch and cover point coverage of the RTL
# ============================================================================

COVERAGE     ?= 0
COV_OUT      := $(BUILD)/coverage
COV_DV       := $(ROOT)/dv/coverage
COV_TARGET   := 90

# Cover points of the test plan, bound into the RTL of every build that has
# the module
COV_BINDS    := $(addprefix $(COV_DV)/fdb_cov_,$(addsuffix .sv,fwd dband rd rev hfill blend wr))

# Flags the test fragments add to their builds and runs
ifeq ($(COVERAGE),1)
COV_VFLAGS   := --coverage-line --coverage-user $(COV_BINDS)
cov_file      = +verilator+coverage+file+$(1)
cov_env       = FDB_COVERAGE_FILE=$(1)
cov_dump      = +define+FDB_COV_TOP=$(1) $(COV_DV)/fdb_cov_dump.sv $(COV_DV)/fdb_cov_dump.cpp
endif

# Top-level tests whose data every full run must leave. Only the two builds at
# MAX_WIDTH 256 run with coverage, because a coverage build of the wider
# harnesses costs many minutes and compiles the same RTL.
COV_TOP      := general generalahead backtoback identity rotation bandedge \
                bandedge8 readerror readerrornext posechange reset window window8

# Verilator runs only, as the team simulator counts no coverage
COV_TESTS    := test-ctrl test-xfm test-rd-verilator test-fwd test-rev \
                test-wr test-blend test-hfill test-top-random \
                $(addprefix test-top-,$(COV_TOP))

# Data every full run must leave, relative to the coverage build
COV_DATA     := ctrl xfm/fp xfm/d12 xfm/d8 rd/default rd/small fwd/recip \
                $(foreach b,default small layout,fwd/proj_$(b)) \
                $(foreach b,default small layout macros,fwd/band_$(b)) \
                $(foreach u,rev wr blend hfill,$(u)/default $(u)/small) rev/ref1 \
                $(addprefix harness/,$(COV_TOP))

.PHONY: coverage
coverage:
	@mkdir -p $(COV_OUT)
	@find $(COV_OUT) -name coverage.dat -delete
	@rm -rf $(COV_OUT)/report
	@status=0; \
	$(MAKE) --no-print-directory -k BUILD=$(COV_OUT) COVERAGE=1 TOP_COVERAGE=1 $(COV_TESTS) \
	  || { status=1; echo "coverage: FAIL, a test failed or did not run"; }; \
	$(PYTHON) $(COV_DV)/cov_report.py --root $(ROOT) --data $(COV_OUT) --out $(COV_OUT)/report \
	  --expect "$(COV_DATA)" --exclude $(COV_DV)/exclusions.txt --cover-points $(COV_DV)/cover_points.txt \
	  --target $(COV_TARGET) || status=1; \
	exit $$status
