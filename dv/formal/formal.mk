# ============================================================================
# formal.mk : proofs at small sizes and their properties in simulation
# ============================================================================

SBY            ?= sby
FORMAL_DV      := $(ROOT)/dv/formal
FORMAL_OUT     := $(BUILD)/formal

# Proofs: script:task, each a k-induction that must complete
FORMAL_PROOFS  := ztest:row64 ztest:row128 dband:row128 dband:row256 tband:row64 tband:row128 \
                  queue:job queue:done queue:refuse queue:held rd:ids4 rd:ids8 wr:prove wr:pack \
                  hold:ring hold:release rev_strip:default rev_strip:layout rev_strip:middle \
                  ring:slots

# Induction depth of a task, from its own line or the script's common one
formal_depth    = $(shell sed -n -e 's/^$(2): *depth  *//p' -e 's/^depth  *//p' $(FORMAL_DV)/$(1).sby | head -n 1)

# Simulations: testbench:size, where a size is name:MAX_WIDTH:BAND:DEPTH_BITS,
# then MESH_ROWS and the read IDs of the read engine bench where given
FORMAL_SEED    ?= 1
FORMAL_COMMON  := $(addprefix $(ROOT)/,rtl/common/fdb_pkg.sv rtl/common/fdb_ram_1r1w.sv rtl/common/fdb_fifo.sv) \
                  $(FORMAL_DV)/fdb_fv_pkg.sv $(FORMAL_DV)/fdb_fv_start.sv
FORMAL_FWD     := $(addprefix $(ROOT)/,rtl/common/fdb_add.sv rtl/common/fdb_mul.sv rtl/fwd/fdb_recip.sv rtl/fwd/fdb_proj.sv rtl/fwd/fdb_fwd.sv)

FORMAL_SRC_ztest := $(FORMAL_COMMON) $(FORMAL_FWD) $(FORMAL_DV)/fdb_fwd_fv.sv $(FORMAL_DV)/tb_fdb_fwd_fv.sv
FORMAL_SRC_dband := $(FORMAL_COMMON) $(FORMAL_FWD) $(ROOT)/rtl/fwd/fdb_dband.sv \
                    $(FORMAL_DV)/fdb_dband_fv.sv $(FORMAL_DV)/tb_fdb_dband_fv.sv
FORMAL_SRC_tband := $(FORMAL_COMMON) $(addprefix $(ROOT)/rtl/rev/,fdb_rev_pkg.sv fdb_tband.sv) \
                    $(FORMAL_DV)/fdb_tband_fv.sv $(FORMAL_DV)/tb_fdb_tband_fv.sv
FORMAL_SRC_queue := $(FORMAL_COMMON) $(ROOT)/rtl/ctrl/fdb_ctrl_queue.sv \
                    $(FORMAL_DV)/fdb_ctrl_queue_fv.sv $(FORMAL_DV)/tb_fdb_ctrl_queue_fv.sv
FORMAL_SRC_done  := $(FORMAL_COMMON) $(ROOT)/rtl/ctrl/fdb_ctrl_done.sv \
                    $(FORMAL_DV)/fdb_ctrl_done_fv.sv $(FORMAL_DV)/tb_fdb_ctrl_done_fv.sv
FORMAL_SRC_ctrl  := $(FORMAL_COMMON) $(addprefix $(ROOT)/rtl/ctrl/,$(notdir $(shell cat $(ROOT)/rtl/ctrl/fdb_ctrl.f))) \
                    $(FORMAL_DV)/fdb_ctrl_fv.sv $(FORMAL_DV)/tb_fdb_ctrl_fv.sv
FORMAL_SRC_held  := $(FORMAL_COMMON) $(addprefix $(ROOT)/rtl/ctrl/,$(notdir $(shell cat $(ROOT)/rtl/ctrl/fdb_ctrl.f))) \
                    $(FORMAL_DV)/fdb_ctrl_held_fv.sv $(FORMAL_DV)/tb_fdb_ctrl_held_fv.sv
FORMAL_SRC_rd    := $(FORMAL_COMMON) $(addprefix $(ROOT)/rtl/rd/,fdb_rd_dfifo.sv fdb_rd_stream.sv fdb_rd_pose.sv fdb_rd.sv) \
                    $(FORMAL_DV)/fdb_rd_fv.sv $(FORMAL_DV)/tb_fdb_rd_fv.sv
FORMAL_SRC_wr    := $(FORMAL_COMMON) $(addprefix $(ROOT)/rtl/back/,fdb_back_pkg.sv fdb_wr_pack.sv fdb_wr.sv) \
                    $(FORMAL_DV)/fdb_wr_fv.sv $(FORMAL_DV)/tb_fdb_wr_fv.sv

FORMAL_SRC_pack  := $(FORMAL_COMMON) $(addprefix $(ROOT)/rtl/back/,fdb_back_pkg.sv fdb_wr_pack.sv) \
                    $(FORMAL_DV)/fdb_wr_pack_fv.sv $(FORMAL_DV)/tb_fdb_wr_pack_fv.sv
FORMAL_SRC_ring  := $(FORMAL_COMMON) $(ROOT)/rtl/rev/fdb_zring.sv \
                    $(FORMAL_DV)/fdb_zring_fv.sv $(FORMAL_DV)/tb_fdb_zring_fv.sv
FORMAL_SRC_release := $(FORMAL_COMMON) $(addprefix $(ROOT)/rtl/rev/,fdb_rev_pkg.sv fdb_rev_rel.sv) \
                    $(FORMAL_DV)/fdb_rev_rel_fv.sv $(FORMAL_DV)/tb_fdb_rev_rel_fv.sv

FORMAL_TOP_ztest := tb_fdb_fwd_fv
FORMAL_TOP_dband := tb_fdb_dband_fv
FORMAL_TOP_tband := tb_fdb_tband_fv
FORMAL_TOP_queue := tb_fdb_ctrl_queue_fv
FORMAL_TOP_done  := tb_fdb_ctrl_done_fv
FORMAL_TOP_ctrl  := tb_fdb_ctrl_fv
FORMAL_TOP_held  := tb_fdb_ctrl_held_fv
FORMAL_TOP_rd    := tb_fdb_rd_fv
FORMAL_TOP_wr    := tb_fdb_wr_fv
FORMAL_TOP_pack  := tb_fdb_wr_pack_fv
FORMAL_TOP_ring  := tb_fdb_zring_fv
FORMAL_TOP_release := tb_fdb_rev_rel_fv
FORMAL_SRC_strip := $(FORMAL_COMMON) $(ROOT)/rtl/rev/fdb_rev_pkg.sv \
                    $(FORMAL_DV)/fdb_rev_strip_fv.sv $(FORMAL_DV)/tb_fdb_rev_strip_fv.sv
FORMAL_TOP_strip := tb_fdb_rev_strip_fv
FORMAL_SRC_xring := $(FORMAL_COMMON) $(addprefix $(ROOT)/rtl/xfm/,fdb_xfm_pkg.sv fdb_xfm_ring.sv) \
                    $(FORMAL_DV)/fdb_xfm_ring_fv.sv $(FORMAL_DV)/tb_fdb_xfm_ring_fv.sv
FORMAL_TOP_xring := tb_fdb_xfm_ring_fv

FORMAL_BENCHES := ztest dband tband queue done ctrl held rd wr pack ring release strip xring

# The proof sizes and the shipped builds
FORMAL_SIM     := $(addprefix ztest:,row64:64:1:2 row128:128:2:2 $(BUILDS)) \
                  $(addprefix dband:,row128:128:2:2 row256:256:4:2 $(BUILDS)) \
                  $(addprefix tband:,row64:64:2:2 row128:128:8:2 $(BUILDS)) \
                  queue:$(firstword $(BUILDS)) done:$(firstword $(BUILDS)) ctrl:$(firstword $(BUILDS)) held:$(firstword $(BUILDS)) \
                  $(addprefix rd:,row256:256:1:2 ids4:256:1:2:8:4 ids8:256:1:2:8:8 $(BUILDS)) \
                  $(addprefix wr:,row128:128:2:2 $(BUILDS)) \
                  $(addprefix pack:,row128:128:2:2 $(BUILDS)) \
                  $(addprefix ring:,row64:64:1:2 $(BUILDS)) \
                  $(addprefix release:,row64:64:1:2 $(BUILDS)) \
                  $(addprefix strip:,$(BUILDS)) \
                  $(addprefix xring:,row64:64:1:2 $(BUILDS))

.PHONY: formal formal-proof formal-sim

formal: formal-proof formal-sim
	@echo "formal: all proofs and simulations passed"

# A task passes only when both the base case and the inductive step pass.
# At most two proofs run at a time.
formal-proof:
	@mkdir -p $(FORMAL_OUT)
	@printf '%s\n' $(FORMAL_PROOFS) | xargs -P 2 -I{} $(MAKE) --no-print-directory formal-proof-one PROOF={}
	@for proof in $(FORMAL_PROOFS); do \
	  log=$(FORMAL_OUT)/$$(echo $$proof | tr : _).log; \
	  grep -q "successful proof by k-induction" $$log 2>/dev/null || { echo "formal $$proof: not proved"; exit 1; }; \
	done

.PHONY: formal-proof-one
formal-proof-one:
	@script=$(word 1,$(subst :, ,$(PROOF))); task=$(word 2,$(subst :, ,$(PROOF))); \
	name=$${script}_$${task}; log=$(FORMAL_OUT)/$$name.log; \
	start=$$(date +%s); status=0; \
	( cd $(FORMAL_DV) && $(SBY) -f -d $(FORMAL_OUT)/$$name $$script.sby $$task ) > $$log 2>&1 || status=$$?; \
	if [ $$status -ne 0 ] || ! grep -q "successful proof by k-induction" $$log; then \
	  grep -E "failed assertion|summary|DONE|ERROR" $$log | tail -n 8; \
	  echo "formal $$script $$task: not proved (sby exit $$status)"; \
	  exit 1; \
	fi; \
	echo "formal $$script $$task: proved, unbounded, by k-induction of depth $(call formal_depth,$(word 1,$(subst :, ,$(PROOF))),$(word 2,$(subst :, ,$(PROOF)))) in $$(( $$(date +%s) - start )) s"

formal-sim:
	@mkdir -p $(FORMAL_OUT)/sim
	@$(foreach bench,$(FORMAL_BENCHES),printf '%s\n' $(FORMAL_SRC_$(bench)) > $(FORMAL_OUT)/sim/$(bench).f;)
	@set -e; for run in $(FORMAL_SIM); do \
	  IFS=: read -r bench name width band depth mesh ids <<< "$$run"; \
	  log=$(FORMAL_OUT)/sim/$${bench}_$$name.log; \
	  case $$bench in \
	    ztest) top=$(FORMAL_TOP_ztest) ;; dband) top=$(FORMAL_TOP_dband) ;; \
	    tband) top=$(FORMAL_TOP_tband) ;; \
	    queue) top=$(FORMAL_TOP_queue) ;; done) top=$(FORMAL_TOP_done) ;; \
	    ctrl) top=$(FORMAL_TOP_ctrl) ;; held) top=$(FORMAL_TOP_held) ;; \
	    rd) top=$(FORMAL_TOP_rd) ;; wr) top=$(FORMAL_TOP_wr) ;; pack) top=$(FORMAL_TOP_pack) ;; \
	    ring) top=$(FORMAL_TOP_ring) ;; release) top=$(FORMAL_TOP_release) ;; \
	    strip) top=$(FORMAL_TOP_strip) ;; xring) top=$(FORMAL_TOP_xring) ;; \
	  esac; \
	  status=0; \
	  $(call team_sim_run,$(FORMAL_OUT)/sim/$$bench.f,$$top,$(FORMAL_SEED),-D FDB_MAX_WIDTH=$$width -D FDB_BAND=$$band -D FDB_DEPTH_BITS=$$depth -D FDB_MESH_ROWS=$${mesh:-8} $${ids:+-D FDB_FV_RD_IDS=$$ids}) \
	    > $$log 2>&1 || status=$$?; \
	  if [ $$status -ne 0 ] || ! grep -q "^$$bench sim:" $$log; then \
	    grep -m 5 -iE "error|fail" $$log || tail -n 5 $$log; \
	    echo "formal sim $$bench $$name: failed (exit $$status)"; \
	    exit 1; \
	  fi; \
	  echo "formal sim $$bench $$name: $$(grep "^$$bench sim:" $$log | sed "s/^$$bench sim: //")"; \
	done
