# ============================================================================
# syn.mk : synthesis and timing targets
# ============================================================================

SYN_DIR        ?= $(abspath build)/syn
SYN_BUILD      ?= default
SYN_THREADS    ?= $(shell nproc)

# ----------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------
# RAMs over 4,096 bits are black boxes at the default build and register file
# macros at the layout build.
SYN_DEFINES_default := FDB_MAX_WIDTH=2048 FDB_BAND=32 FDB_DEPTH_BITS=12 FDB_MESH_ROWS=32 FDB_SRAM_BOXES
SYN_DEFINES_layout  := FDB_MAX_WIDTH=512 FDB_BAND=8 FDB_DEPTH_BITS=12 FDB_MESH_ROWS=8 FDB_SRAM_MACROS
SYN_BOXES_default   := fdb_ram_box
SYN_BOXES_layout    :=

SYN_UNITS      := fdb_ctrl fdb_xfm fdb_rd fdb_proj fdb_fwd fdb_dband fdb_median \
                  fdb_tband fdb_rev fdb_zring fdb_mesh fdb_blend fdb_hfill fdb_wr
SYN_PRESENT    := $(foreach unit,$(SYN_UNITS),$(if $(wildcard rtl/*/$(unit).sv),$(unit)))

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------
# Units read every list, because some use modules of their neighbours.
SYN_UNIT_LISTS := rtl/common.f $(filter-out rtl/fdb.f,$(wildcard rtl/*/*.f))
SYN_TOP_LISTS  := $(if $(wildcard rtl/fdb.f),rtl/fdb.f,$(SYN_UNIT_LISTS))
SYN_TOP_FILES  := $(if $(wildcard rtl/fdb.f),,$(wildcard rtl/fdb_top.sv))
SYN_BOX_FILES  := rtl/common/macros/fdb_ram_box.sv

# ----------------------------------------------------------------------------
# Libraries, ASAP7 slow corner (SS, 0.63 V, 100 C), RVT cells, macros last
# ----------------------------------------------------------------------------
ASAP7_LIB_DIR  ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_LIBS       := $(addprefix $(ASAP7_LIB_DIR)/, \
                    asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                    asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                    asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                    asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                    asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
                    fakeregfile_128x64.lib \
                    fakeregfile_64x64.lib \
                    fakeregfile_32x46.lib)
SYN_DONT_USE   := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Black boxes are timed with the pin figures of the platform's register file
# macros (218 ps read, 50 ps setup and hold) and their area per bit.
SYN_BOX_MODEL  := --access 218 --setup 50 --hold 50 --area-per-bit 0.0336

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
# $(call syn_run,TOP,BUILD,FILELISTS,FILES)
define syn_run
	@set -e; out=$(SYN_DIR)/$(2)/$(1); rm -rf $$out; mkdir -p $$out; \
	echo "synth $(1) $(2)"; \
	export SYN_TOP=$(1) SYN_BUILD=$(2) SYN_OUT=$$out SYN_SDC=syn/fdb.sdc \
	  SYN_THREADS=$(SYN_THREADS) SYN_FILELISTS="$(3)" \
	  SYN_DEFINES="$(SYN_DEFINES_$(2))" SYN_LIBS="$(SYN_LIBS)" \
	  SYN_DONT_USE="$(SYN_DONT_USE)" SYN_BLACKBOXES="$(SYN_BOXES_$(2))" \
	  SYN_FILES="$(4) $(if $(SYN_BOXES_$(2)),$(SYN_BOX_FILES))" SYN_BOX_LIB=""; \
	if [ -n "$(SYN_BOXES_$(2))" ]; then \
	  $(call team_box_lib,$(1),$(SYN_DEFINES_$(2)),$(3),$(4) $(SYN_BOX_FILES),$(SYN_BOXES_$(2)),$$out,$(SYN_BOX_MODEL)) \
	    || { tail -n 20 $$out/boxes_ref.log; exit 1; }; \
	  if grep -q 'cell (' $$out/ram_boxes.lib; then SYN_BOX_LIB=$$out/ram_boxes.lib; fi; \
	fi; \
	$(call team_synth,$$out) || { tail -n 20 $$out/synth.log; exit 1; }; \
	$(call team_estimate,$$out); \
	$(call team_timing,$$out) || { tail -n 20 $$out/timing.log; exit 1; }; \
	cat $$out/summary.txt
endef

.PHONY: synth synth-unit synth-units

synth:
	$(if $(wildcard rtl/fdb_top.sv),,$(error synth: rtl/fdb_top.sv does not exist yet))
	$(call syn_run,fdb_top,$(SYN_BUILD),$(SYN_TOP_LISTS),$(SYN_TOP_FILES))

synth-unit:
	$(if $(UNIT),,$(error synth-unit: give UNIT=<module>, one of $(SYN_PRESENT)))
	$(call syn_run,$(UNIT),$(SYN_BUILD),$(SYN_UNIT_LISTS),)

# Every unit that exists, at both builds, with one table of the results
synth-units:
	@set -e; for build in default layout; do for unit in $(SYN_PRESENT); do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) synth-unit UNIT=$$unit SYN_BUILD=$$build || echo "$$unit $$build FAILED"; \
	done; done
	@{ printf '%-12s %-8s %8s %12s %10s %12s  %s\n' unit build cells area_um2 wns_ps tns_ps 'worst path'; \
	  for build in default layout; do for unit in $(SYN_PRESENT); do \
	    cat $(SYN_DIR)/$$build/$$unit/summary.txt 2>/dev/null || printf '%-12s %-8s no result\n' $$unit $$build; \
	  done; done; } | tee $(SYN_DIR)/units.txt
	@! grep -q 'no result' $(SYN_DIR)/units.txt
