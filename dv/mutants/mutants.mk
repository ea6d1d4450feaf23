# ============================================================================
# mutants.mk : mutation campaign targets
# ============================================================================

MUTANTS_TABLE  ?= dv/mutants/mutants.tsv
MUTANTS_OUT    ?= $(BUILD)/mutants
MUTANTS_COUNT  ?= 30
MUTANTS_FLAGS  ?=

# Warnings stay non-fatal in a mutant's build, because a fault that only draws
# a lint warning still has to be caught by the test.
MUTANTS_RUN     = python3 dv/mutants/run.py --table $(MUTANTS_TABLE) --out $(MUTANTS_OUT) \
                  --make-var 'VERILATOR=$(VERILATOR) -Wno-fatal' $(MUTANTS_FLAGS)

.PHONY: mutants mutants-unit mutants-draw

mutants:
	cd $(ROOT) && $(MUTANTS_RUN)

mutants-unit:
	@test -n "$(UNIT)" || { echo "mutants-unit: set UNIT to a unit test name"; exit 1; }
	cd $(ROOT) && $(MUTANTS_RUN) --unit $(UNIT)

mutants-draw:
	cd $(ROOT) && python3 dv/mutants/draw.py --table $(MUTANTS_TABLE) --count $(MUTANTS_COUNT)

# Every unit's rows at once, each unit in its own folder
MUTANTS_UNITS := $(sort $(shell awk -F'\t' '!/^\#/ && $$1 ~ /^m[0-9]+$$/ {print $$4}' $(MUTANTS_TABLE) 2>/dev/null))

.PHONY: mutants-parallel $(addprefix mutants-of-,$(MUTANTS_UNITS))
mutants-parallel: $(addprefix mutants-of-,$(MUTANTS_UNITS))
	@echo "mutants: every unit's rows ran: $(MUTANTS_UNITS)"

$(addprefix mutants-of-,$(MUTANTS_UNITS)): mutants-of-%:
	cd $(ROOT) && python3 dv/mutants/run.py --table $(MUTANTS_TABLE) --out $(MUTANTS_OUT)/$* \
	  --make-var 'VERILATOR=$(VERILATOR) -Wno-fatal' $(MUTANTS_FLAGS) --unit $*
