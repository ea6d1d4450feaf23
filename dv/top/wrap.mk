# ============================================================================
# wrap.mk : top-level tests across the wrap of the running row numbers
# ============================================================================

# The widths of the running row and knot row numbers are the plain integer
# literals of two parameters of the package. Each test repeats one small case
# until both numbers pass their wrap, plus WRAP_MARGIN frames. A width above
# WRAP_BITS_MAX, or WRAP_KNOT_BITS_MAX for the knot rows, would take too long
# to wrap, so the test then runs WRAP_SHORT frames, which do not wrap, and
# says so. A frame of 32 rows has only two knot rows.
WRAP_PKG           := $(ROOT)/rtl/common/fdb_pkg.sv
WRAP_ROW_PARAM     := ROW_BITS

WRAP_KNOT_PARAM    := KNOT_ROW_BITS

WRAP_BITS_MAX      := 14
WRAP_KNOT_BITS_MAX := 10
WRAP_MARGIN        := 8
WRAP_SHORT         := 6
WRAP_SIZE          := --width 64 --height 32

# At 88 cycles a row the ISP paces the block, so that it is in mid-frame at
# the reset and its remaining row pulses fall before the first frame start.
WRAP_PACE          := 88

# $(call wrap_bits,PARAMETER) prints the parameter's literal, or nothing
wrap_bits = sed -n 's/^[[:space:]]*localparam[[:space:]]\{1,\}int[[:space:]]\{1,\}$(1)[[:space:]]*=[[:space:]]*\([0-9]\{1,\}\)[[:space:]]*;.*/\1/p' $(WRAP_PKG)

# $(call wrap_plan,NAME,MESH,RESET) sets the shell variable plan to the
# harness options of the frame plan, or fails if a literal is missing
wrap_plan = rows=$$($(call wrap_bits,$(WRAP_ROW_PARAM))); knots=$$($(call wrap_bits,$(WRAP_KNOT_PARAM))); \
  for pair in "$(WRAP_ROW_PARAM):$$rows" $(if $(2),"$(WRAP_KNOT_PARAM):$$knots"); do case "$${pair\#*:}" in ''|*[!0-9]*) \
    echo "test-top: $(1) FAIL, rtl/common/fdb_pkg.sv has no plain integer literal for $${pair%%:*}"; exit 1;; esac; done; \
  if [ $$rows -gt $(WRAP_BITS_MAX) ] $(if $(2),|| [ $$knots -gt $(WRAP_KNOT_BITS_MAX) ]); then \
    plan="--frames $(WRAP_SHORT) $(if $(3),--reset-in-frame $$(($(WRAP_SHORT) / 2)))"; \
    echo "test-top: $(1) runs $(WRAP_SHORT) frames without a wrap, because $(WRAP_ROW_PARAM) is $$rows$(if $(2), and $(WRAP_KNOT_PARAM) is $$knots) (limits $(WRAP_BITS_MAX)$(if $(2), and $(WRAP_KNOT_BITS_MAX)))"; \
  else \
    plan="--wrap $$((1 << rows))$(if $(2),:$$((1 << knots))) --wrap-margin $(WRAP_MARGIN) $(if $(3),--reset-between-wraps)"; \
    echo "test-top: $(1) passes the wraps of $(WRAP_ROW_PARAM) ($$rows bits)$(if $(2), and $(WRAP_KNOT_PARAM) ($$knots bits))"; \
  fi

# $(call wrap_checks,NAME,RESET) fails unless the ISP pulsed rows that the
# block must ignore, then prints the figures of the run
wrap_checks = $(if $(2),{ awk '$$1 == "isp_rows_ignored" && $$2 > 0 { hit = 1 } END { exit !hit }' $(TOP_OUT)/$(1)/report.txt \
                || { echo "test-top: $(1) FAIL$(comma) no ISP row pulse came between the reset and the first frame start"; exit 1; }; } && ) \
              awk '{ v[$$1] = $$2 } END { printf "test-top: $(1) figures: %d frames compared, %d cycles, running rows %d before " \
                "the reset and %d since, knot rows %d and %d, %d ISP row pulses ignored\n", v["frames_compared"], v["cycles"], \
                v["running_rows_before_reset"], v["running_rows_since_reset"], v["running_knot_rows_before_reset"], \
                v["running_knot_rows_since_reset"], v["isp_rows_ignored"] }' $(TOP_OUT)/$(1)/report.txt

# $(call wrap_run,NAME,CONFIG,SCENE,MESH,RESET,OPTIONS) plans and runs the test, as a known failure
# if listed, and then makes the wrap checks
wrap_run = $(call wrap_plan,$(1),$(4),$(5)); \
  $(call top_checked_run,$(1),$(TOP_OUT)/$(2)/obj,$(TOP_OUT)/$(1),--case $(TOP_OUT)/$(1)/$(3) $$plan $(6)) && \
  $(call wrap_checks,$(1),$(5))

# $(call wrap_test,NAME,CONFIG,SCENE,SCENE_OPTIONS,MESH,RESET,OPTIONS)
define wrap_test
$(call top_case_rule,$(call top_case_key,$(2),$(3),$(4)),$(2),$(3),$(4))
.PHONY: test-top-$(1)
$(call top_goal,$(1),$(2))
test-top-$(1): top-build-$(2) top-case-$(call top_case_key,$(2),$(3),$(4))
	@rm -rf $(TOP_OUT)/$(1) && mkdir -p $(TOP_OUT)/$(1)
	@echo "test-top: $(1) ($(3) scene, build $(2))"
	@$(call top_case_link,$(1),$(call top_case_key,$(2),$(3),$(4)),$(3))
	@$$(call wrap_run,$(1),$(2),$(3),$(5),$(6),$(7))
endef

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
# The narrowest build alternates jobs with an identity mesh and jobs with the
# mesh disabled, so that one run passes both wraps of the rows with the mesh on
# and off and the knot rows wrap too, with a reset in mid-frame between the
# row wraps. The default build runs the multiframe scene back to back.
WRAP_MESH          := --mesh identity$(comma)off$(comma)identity$(comma)off $(WRAP_SIZE)

$(eval $(call wrap_test,wrap8,b8d8,mesh,$(WRAP_MESH),mesh,reset,--isp $(WRAP_PACE)))
$(eval $(call wrap_test,wrap-default,default,multiframe,$(WRAP_SIZE) --frames 3,,,--isp burst))
