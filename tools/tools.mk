# ============================================================================
# tools.mk : commands of the team's simulation and implementation tools
# ============================================================================

TEAM_SIM     ?= poppy
TEAM_SYNTH   ?= gatesyn
TEAM_PNR     ?= laypnr
TEAM_EQUIV   ?= eqcheck

# $(call team_sim_run,FILELIST,TOP,SEED,EXTRA) compiles and runs a testbench
team_sim_run = $(TEAM_SIM) sim -f $(1) --top $(2) --seed $(3) $(4)

# $(call team_elab,FILELIST,TOP,DEFINES) structural checks of a build
team_elab = $(TEAM_SYNTH) lint --top $(2) --rules chip --no-latches $(3) -f $(1)
