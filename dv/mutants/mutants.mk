# ============================================================================
# mutants.mk : mutation campaign targets
# ============================================================================

MUTANTS_TABLE      ?= dv/mutants/mutants.tsv
MUTANTS_OUT        ?= $(BUILD)/mutants
MUTANTS_COUNT      ?= 30
MUTANTS_FLAGS      ?=
MUTANTS_DRAW_FLAGS ?=

# Survivors that name an equivalence proof pass without it, and make regress
# runs the proofs (mutants-equiv). MUTANTS_PROVE=1 proves them with their rows.
MUTANTS_PROVE      ?= 0
MUTANTS_DEFER       = $(if $(filter 1,$(MUTANTS_PROVE)),,--defer-proofs)

# Warnings stay non-fatal in a mutant's build, because a fault that only draws
# a lint warning still has to be caught by the test. Mutant builds carry no
# coverage counters, which change no check. They split the step arrays of the
# prefix adder as the harness builds do, which saves a fifth to a third of the
# verilation of the reverse, band and projection testbenches.
MUTANTS_MAKE    = --make-var 'VERILATOR=$(VERILATOR) -Wno-fatal $$(ROOT)/rtl/lint/split.vlt' --make-var COVERAGE=0
MUTANTS_RUN     = python3 dv/mutants/run.py --table $(MUTANTS_TABLE) --out $(MUTANTS_OUT) \
                  $(MUTANTS_MAKE) $(MUTANTS_DEFER) $(MUTANTS_FLAGS)

.PHONY: mutants mutants-unit mutants-draw

mutants:
	cd $(ROOT) && $(MUTANTS_RUN)

mutants-unit:
	@test -n "$(UNIT)" || { echo "mutants-unit: set UNIT to a unit test name"; exit 1; }
	cd $(ROOT) && $(MUTANTS_RUN) --unit $(UNIT)

mutants-draw:
	cd $(ROOT) && python3 dv/mutants/draw.py --table $(MUTANTS_TABLE) --count $(MUTANTS_COUNT) $(MUTANTS_DRAW_FLAGS)

# Rows that name one test target form groups of at most MUTANTS_GROUP rows, and
# the groups run side by side under make -j. Each group runs its targets once
# without a mutant first, and then its rows one after another in one folder,
# where the compiler cache rebuilds only what a mutant changes. The cache
# cannot serve one group from another, because the generated code holds the
# source paths of its copy, so each group pays for its own baseline. Groups of
# six split the ten rows of rev-small in two, so that on two cores no single
# group outlasts the rest of the campaign. A target that is a prerequisite of
# another joins that target's group (MUTANTS_JOIN), whose baseline then runs
# it as part of the larger target.
MUTANTS_GROUP  ?= 6
MUTANTS_JOIN   ?= fwd-band-small:test-fwd-band
comma          := ,
MUTANTS_SETS   := $(shell awk -F'\t' -v size=$(MUTANTS_GROUP) -v joins='$(MUTANTS_JOIN)' \
                    'BEGIN { joined = split(joins, pairs, " "); for (i = 1; i <= joined; i++) { split(pairs[i], pair, ":"); into[pair[1]] = pair[2] } } \
                    !/^\#/ && $$1 ~ /^m[0-9]+$$/ { target = ($$7 in into) ? into[$$7] : $$7; \
                    count = seen[target]++; key = target "." int(count / size); ids[key] = ids[key] (ids[key] ? "," : "") $$1 } \
                    END { for (key in ids) print key ":" ids[key] }' $(MUTANTS_TABLE) 2>/dev/null)
MUTANTS_GROUPS := $(sort $(foreach set,$(MUTANTS_SETS),$(firstword $(subst :, ,$(set)))))
mutants_ids     = $(subst $(comma), ,$(word 2,$(subst :, ,$(filter $(1):%,$(MUTANTS_SETS)))))

# The groups of the costliest targets start first
MUTANTS_FIRST  := rev-small test-xfm test-fwd-band fwd-proj-small
MUTANTS_ORDER  := $(foreach target,$(MUTANTS_FIRST),$(filter $(target).%,$(MUTANTS_GROUPS))) \
                  $(filter-out $(addsuffix .%,$(MUTANTS_FIRST)),$(MUTANTS_GROUPS))

.PHONY: mutants-parallel $(addprefix mutants-of-,$(MUTANTS_GROUPS))
mutants-parallel: $(addprefix mutants-of-,$(MUTANTS_ORDER))
	@echo "mutants: every row ran, in groups $(MUTANTS_GROUPS)"

$(addprefix mutants-of-,$(MUTANTS_GROUPS)): mutants-of-%:
	cd $(ROOT) && python3 dv/mutants/run.py --table $(MUTANTS_TABLE) --out $(MUTANTS_OUT)/$* \
	  $(MUTANTS_MAKE) $(MUTANTS_DEFER) $(MUTANTS_FLAGS) $(addprefix --id ,$(call mutants_ids,$*))

# ----------------------------------------------------------------------------
# Equivalent mutants
# ----------------------------------------------------------------------------
# Rows whose equivalent column names mutants-equiv-rtl are proved by the
# equivalence checker. The runner calls that target in the mutant's copy with
# MUTANT_FILE (mutated, in place) and MUTANT_GOLD (the unmutated file).
MUTANTS_EQUIV_DEFINES := SYNTHESIS FDB_SRAM_BOXES
MUTANT_FILE           ?=
MUTANT_GOLD           ?=
MUTANT_LISTS           = rtl/common.f $(wildcard $(dir $(MUTANT_FILE))*.f)
MUTANT_SOURCES         = $(shell cat $(MUTANT_LISTS)) $(SYN_BOX_FILES)
MUTANT_TOP             = $(shell sed -n 's/^module  *\([A-Za-z0-9_]*\).*/\1/p' $(MUTANT_FILE) | head -n 1)

.PHONY: mutants-equiv mutants-equiv-rtl

mutants-equiv:
	cd $(ROOT) && python3 dv/mutants/run.py --equiv --table $(MUTANTS_TABLE) --out $(MUTANTS_OUT)/equiv

mutants-equiv-rtl:
	@test -f "$(MUTANT_FILE)" && test -f "$(MUTANT_GOLD)" || { echo "mutants-equiv-rtl: set MUTANT_FILE and MUTANT_GOLD"; exit 1; }
	@out=$(BUILD)/mutant_equiv; \
	start=$$(date +%s); \
	if $(call team_equiv_rtl,$(MUTANT_TOP),i_clk,$(MUTANTS_EQUIV_DEFINES),fdb_ram_box,$(patsubst $(MUTANT_FILE),$(MUTANT_GOLD),$(MUTANT_SOURCES)),$(MUTANT_SOURCES),$$out); then \
	  echo "mutants-equiv-rtl $(MUTANT_TOP): netlist of the mutant equal to the original and to the mutant RTL in $$(( $$(date +%s) - start )) s"; \
	else \
	  $(call team_equiv_verdict,$$out); tail -n 3 $$out/*.log $$out/*/equiv.log; \
	  echo "mutants-equiv-rtl $(MUTANT_TOP): not proved"; exit 1; \
	fi

# Row m036 changes the idle of the mesh check, which the mesh unit reads only
# in its end and idle states. The proof shows, on the unmutated RTL at the
# small and default builds, that both idle terms agree in those states.
MUTANTS_MESH_IDLE_TASKS ?= small default
MUTANTS_MESH_IDLE_RTL := rtl/common/fdb_pkg.sv rtl/common/fdb_ram_1r1w.sv rtl/common/fdb_fifo.sv \
                         rtl/common/fdb_add.sv rtl/common/fdb_mul.sv rtl/mesh/fdb_mesh_pkg.sv \
                         rtl/mesh/fdb_mesh_load.sv rtl/mesh/fdb_mesh_col.sv rtl/mesh/fdb_mesh.sv \
                         dv/formal/fdb_fv_start.sv dv/mutants/equiv/fdb_mesh_idle_fv.sv

.PHONY: mutants-equiv-mesh-idle
mutants-equiv-mesh-idle:
	@test -f "$(MUTANT_GOLD)" || { echo "mutants-equiv-mesh-idle: set MUTANT_GOLD"; exit 1; }
	@out=$(BUILD)/mutant_mesh_idle; rm -rf $$out; mkdir -p $$out/src; \
	cp $(MUTANTS_MESH_IDLE_RTL) $$out/src/ && cp $(MUTANT_GOLD) $$out/src/fdb_mesh_check.sv && \
	cp dv/mutants/equiv/mesh_idle.sby $$out/; \
	for task in $(MUTANTS_MESH_IDLE_TASKS); do \
	  start=$$(date +%s); \
	  ( cd $$out && $(SBY) -f -d $$task mesh_idle.sby $$task ) > $$out/$$task.log 2>&1; \
	  grep -q "successful proof by k-induction" $$out/$$task.log || \
	    { grep -E "failed assertion|summary|ERROR" $$out/$$task.log | tail -n 6; \
	      echo "mutants-equiv-mesh-idle $$task: not proved"; exit 1; }; \
	  echo "mutants-equiv-mesh-idle $$task: proved by k-induction in $$(( $$(date +%s) - start )) s"; \
	done
