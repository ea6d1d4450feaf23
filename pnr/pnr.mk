# ============================================================================
# pnr.mk : layouts of the layout build and their sign-off
# ============================================================================

PNR_DIR         ?= $(BUILD)/pnr
PNR_CORES       ?= 4
PNR_JOBS        ?= 1
PNR_CELL_LIMIT  := 40000
PNR_PERIOD      := 2222
PNR_CONFIG      := $(ROOT)/pnr/config.mk
PNR_SDC         := $(ROOT)/syn/fdb.sdc
PNR_SYN         := $(PNR_DIR)/syn/layout
PNR_FLOW        := $(PNR_DIR)/flow
PNR_MACRO_LIBS  := $(filter %/fakeregfile_64x64.lib %/fakeregfile_32x46.lib,$(SYN_LIBS))

# Die sizing: core utilization, and pin positions per um of die edge with a
# pin on every track of M4 and M5. The latter is 20.5 on ASAP7, taken lower
# to leave room around the macros' halos. The core margin keeps macros out of
# the pin access area at the die edge.
PNR_UTILIZATION := 0.40
PNR_PINS_PER_UM := 16
PNR_CORE_MARGIN ?= 10

# Further flow variables for trials, such as PNR_SETTINGS='PLACE_DENSITY=0.5'
PNR_SETTINGS    ?=

# Units whose routed netlist is compared with its RTL from the end of a reset.
# Compared from any power-up state, the check of the routed reverse warper ran
# out of memory and then found no relation between its registers, most of
# which have no reset. Every control register of the block is reset, so the
# claim from the end of a reset is the one the interface makes.
PNR_EQUIV_RESET ?= fdb_rev

.PHONY: pnr pnr-table

# A synthesis is redone when the RTL or the constraints change.
PNR_INPUTS      := $(wildcard $(ROOT)/rtl/*.sv $(ROOT)/rtl/*.f $(ROOT)/rtl/*/*.sv $(ROOT)/rtl/*/*.f) $(PNR_SDC)

# ----------------------------------------------------------------------------
# Whole block or unit by unit
# ----------------------------------------------------------------------------
pnr: $(PNR_SYN)/fdb_top/summary.txt
	@set -e; cells=$$(awk '{print $$3}' $(PNR_SYN)/fdb_top/summary.txt); \
	if [ "$$cells" -gt $(PNR_CELL_LIMIT) ]; then \
	  layouts="$(SYN_PRESENT)"; \
	  echo "pnr: fdb_top has $$cells cells, over $(PNR_CELL_LIMIT), so each unit is laid out alone"; \
	else \
	  layouts=fdb_top; \
	fi; \
	echo $$layouts > $(PNR_DIR)/layouts.txt; \
	status=0; \
	$(MAKE) --no-print-directory -k -j $(PNR_JOBS) $$(printf 'pnr-layout-%s ' $$layouts) pnr-gate || status=1; \
	$(MAKE) --no-print-directory pnr-table; \
	exit $$status

$(PNR_SYN)/fdb_top/summary.txt: $(PNR_INPUTS)
	@$(MAKE) --no-print-directory synth SYN_BUILD=layout SYN_DIR=$(PNR_DIR)/syn SYN_STAGES=1

.PRECIOUS: $(PNR_SYN)/%/summary.txt
$(PNR_SYN)/%/summary.txt: $(PNR_INPUTS)
	@$(MAKE) --no-print-directory synth-unit UNIT=$* SYN_BUILD=layout SYN_DIR=$(PNR_DIR)/syn SYN_STAGES=1

# ----------------------------------------------------------------------------
# One layout: synthesis, flow, report check and equivalence
# ----------------------------------------------------------------------------
# $(call pnr_die_side,NETLIST,AREA) is the die edge in um for the port bits of
# NETLIST and the cell and macro area AREA
pnr_die_side = awk -v area=$(2) -v util=$(PNR_UTILIZATION) -v per_um=$(PNR_PINS_PER_UM) \
	-v margin=$(PNR_CORE_MARGIN) ' \
	  /^ *(input|output)/ { bits = 1; \
	    if (match($$0, /\[[0-9]+:[0-9]+\]/)) { split(substr($$0, RSTART + 1, RLENGTH - 2), r, ":"); \
	      bits = (r[1] > r[2] ? r[1] - r[2] : r[2] - r[1]) + 1 } \
	    pins += bits } \
	  /^ *\);|^ *wire / { exit } \
	  END { side = sqrt(area / util) + 2 * margin; edge = pins / per_um / 4; \
	    if (edge > side) side = edge; printf "%d\n", side + 1 }' $(1)

# A layout is reused when nothing it was made from has changed since its last
# complete flow. Timestamps cannot tell, because every unit synthesis reads
# every file list, so a checksum of the unit's netlist, config.mk, the SDC,
# the flow's scripts and the settings below is kept with each layout.
PNR_SIGNOFF     := $(ROOT)/pnr/signoff.tcl
PNR_SCRIPTS     := $(PNR_SIGNOFF) $(ROOT)/pnr/hold_repair.tcl $(ROOT)/pnr/unit_inputs.tcl
PNR_LAYOUT_KEY  = $(PNR_UTILIZATION) $(PNR_PINS_PER_UM) $(PNR_CORE_MARGIN) $(PNR_PERIOD) \
                  $(PNR_SETTINGS) $(FLOW_HOME) $(TEAM_PNR_EXE)

pnr-layout-%: $(PNR_SYN)/%/summary.txt
	@set -e; out=$(PNR_DIR)/$*; mkdir -p $$out; \
	netlist=$(PNR_SYN)/$*/netlist.v; \
	results=$(PNR_FLOW)/results/asap7/$*/base; \
	inputs=$$({ sha256sum $$netlist $(PNR_CONFIG) $(PNR_SDC) $(PNR_SCRIPTS) | cut -c1-64; \
	  echo '$(strip $(PNR_LAYOUT_KEY))'; } | sha256sum | cut -c1-64); \
	if [ -f $$results/6_final.v ] && [ -f $$out/flow_seconds.txt ] \
	  && [ "$$(cat $$out/inputs.sha 2>/dev/null)" = "$$inputs" ]; then \
	  run=reused; flow=pass; \
	  echo "pnr: $* reused, its netlist, config, SDC and settings are unchanged"; \
	else \
	  run=new; rm -rf $$out; mkdir -p $$out; \
	  area=$$(awk '{print $$4}' $(PNR_SYN)/$*/summary.txt); \
	  side=$$($(call pnr_die_side,$$netlist,$$area)); \
	  core=$$((side - $(PNR_CORE_MARGIN))); \
	  echo "pnr: $* flow, die $$side um square"; \
	  rm -rf $(foreach kind,results logs reports objects,$(PNR_FLOW)/$(kind)/asap7/$*); \
	  start=$$(date +%s); flow=pass; \
	  $(call team_flow,$(PNR_FLOW),$(PNR_CONFIG),$(PNR_CORES),PNR_TOP=$* \
	    PNR_NETLIST=$$netlist PNR_SDC=$(PNR_SDC) \
	    DIE_AREA="0 0 $$side $$side" \
	    CORE_AREA="$(PNR_CORE_MARGIN) $(PNR_CORE_MARGIN) $$core $$core" $(PNR_SETTINGS)) > $$out/flow.log 2>&1 \
	    || { flow=FAIL; grep -h -i -m 5 'error' $$out/flow.log || tail -n 20 $$out/flow.log; }; \
	  echo $$(( $$(date +%s) - start )) > $$out/flow_seconds.txt; \
	  if [ $$flow = pass ]; then echo $$inputs > $$out/inputs.sha; fi; \
	fi; \
	check=pass; python3 $(ROOT)/pnr/check_signoff.py $* $(PNR_FLOW) --period $(PNR_PERIOD) \
	  --summary $$out/signoff.txt || check=FAIL; \
	equiv=FAIL; final=$$results/6_final.v; reset=$(if $(filter $*,$(PNR_EQUIV_RESET)),i_rst_n); \
	if [ -f $$final ]; then \
	  mkdir -p $$out/equiv; \
	  if $(call team_equiv_ref,$*,$(SYN_DEFINES_layout),$(if $(filter fdb_top,$*),$(SYN_TOP_LISTS),$(SYN_UNIT_LISTS)),$(PNR_MACRO_LIBS),$$out/equiv); then \
	    proof=$$({ cat $$final $$out/equiv/ref.v* $$out/equiv/ref_findings.txt; echo "reset $$reset"; } | sha256sum | cut -c1-64); \
	    if [ "$$(cat $$out/equiv/proved.sha 2>/dev/null)" = "$$proof" ]; then \
	      equiv=pass; echo "pnr: $* keeps the proof made on the same routed netlist and RTL"; \
	    else \
	      rm -f $$out/equiv/proved.sha; \
	      if EQUIV_RESET=$$reset $(call team_equiv,$$out/equiv,$*,$$final,$(PNR_SYN)/$*/stages,$(SYN_LIBS)); then \
	        equiv=pass; echo $$proof > $$out/equiv/proved.sha; \
	      fi; \
	    fi; \
	  fi; \
	fi; \
	echo "$* $$flow $$check $$equiv $$(cat $$out/flow_seconds.txt) $$run" > $$out/result.txt; \
	echo "pnr: $* $$run layout, flow $$flow, sign-off $$check, equivalence $$equiv"; \
	[ $$flow$$check$$equiv = passpasspass ]

# ----------------------------------------------------------------------------
# Results
# ----------------------------------------------------------------------------
PNR_TABLE_HEAD := %-10s %7s %7s %5s %9s %11s %8s %9s %11s %8s %6s %6s %6s %6s %6s %7s\n

pnr-table:
	@{ printf '$(PNR_TABLE_HEAD)' layout routed nets drc wc_wns wc_tns wc_hold bc_wns bc_tns bc_hold wc_lag bc_lag check equiv flow_s run; \
	  for layout in $$(cat $(PNR_DIR)/layouts.txt); do \
	    set -- $$(cat $(PNR_DIR)/$$layout/signoff.txt 2>/dev/null || echo $$layout - - - - - - - - - - - FAIL); \
	    row="$$*"; \
	    set -- $$(cat $(PNR_DIR)/$$layout/result.txt 2>/dev/null || echo $$layout FAIL FAIL FAIL - -); \
	    printf '$(PNR_TABLE_HEAD)' $$row $$4 $$5 $$6; \
	  done; } | tee $(PNR_DIR)/layouts_table.txt

include $(wildcard $(ROOT)/dv/gate/gate.mk)
