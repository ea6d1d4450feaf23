# ============================================================================
# formal.mk : z-test proof and its properties in simulation
# ============================================================================

SBY            ?= sby
FORMAL_DV      := $(ROOT)/dv/formal
FORMAL_OUT     := $(BUILD)/formal
FORMAL_TASKS   := row64 row128
FORMAL_DEPTH   := $(shell sed -n 's/^depth  *//p' $(FORMAL_DV)/ztest.sby)

# Simulation sizes: name:MAX_WIDTH:BAND:DEPTH_BITS, the proof's and the shipped builds
FORMAL_SIM     := row64:64:1:2 row128:128:2:2 $(BUILDS)
FORMAL_SEED    ?= 1
FORMAL_SIM_SRC := $(addprefix $(ROOT)/,rtl/common/fdb_pkg.sv rtl/common/fdb_fifo.sv \
                  rtl/common/fdb_add.sv rtl/common/fdb_mul.sv rtl/fwd/fdb_recip.sv rtl/fwd/fdb_proj.sv \
                  rtl/fwd/fdb_fwd.sv) \
                  $(FORMAL_DV)/fdb_fwd_fv.sv $(FORMAL_DV)/tb_fdb_fwd_fv.sv

.PHONY: formal formal-proof formal-sim

formal: formal-proof formal-sim
	@echo "formal: all proofs and simulations passed"

# A task passes only when both the base case and the inductive step pass.
formal-proof:
	@mkdir -p $(FORMAL_OUT)
	@set -e; for task in $(FORMAL_TASKS); do \
	  start=$$(date +%s); \
	  status=0; \
	  ( cd $(FORMAL_DV) && $(SBY) -f -d $(FORMAL_OUT)/ztest_$$task ztest.sby $$task ) \
	    > $(FORMAL_OUT)/ztest_$$task.log 2>&1 || status=$$?; \
	  if [ $$status -ne 0 ] || ! grep -q "successful proof by k-induction" $(FORMAL_OUT)/ztest_$$task.log; then \
	    grep -E "failed assertion|summary|DONE|ERROR" $(FORMAL_OUT)/ztest_$$task.log | tail -n 8; \
	    echo "formal $$task: not proved (sby exit $$status)"; \
	    exit 1; \
	  fi; \
	  echo "formal $$task: proved, unbounded, by k-induction of depth $(FORMAL_DEPTH) in $$(( $$(date +%s) - start )) s"; \
	done

formal-sim:
	@mkdir -p $(FORMAL_OUT)/sim
	@printf '%s\n' $(FORMAL_SIM_SRC) > $(FORMAL_OUT)/sim/files.f
	@set -e; for size in $(FORMAL_SIM); do \
	  IFS=: read -r name width band depth <<< "$$size"; \
	  log=$(FORMAL_OUT)/sim/$$name.log; \
	  status=0; \
	  $(call team_sim_run,$(FORMAL_OUT)/sim/files.f,tb_fdb_fwd_fv,$(FORMAL_SEED),-D FDB_MAX_WIDTH=$$width -D FDB_BAND=$$band -D FDB_DEPTH_BITS=$$depth) \
	    > $$log 2>&1 || status=$$?; \
	  if [ $$status -ne 0 ] || ! grep -q "^ztest sim:" $$log; then \
	    grep -m 5 -iE "error|fail" $$log || tail -n 5 $$log; \
	    echo "formal sim $$name: failed (exit $$status)"; \
	    exit 1; \
	  fi; \
	  echo "formal sim $$name: $$(grep '^ztest sim:' $$log | sed 's/^ztest sim: //')"; \
	done
