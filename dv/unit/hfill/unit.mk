# ============================================================================
# unit.mk : hole filler unit test
# ============================================================================

# Default build, then the small build where frames reach MAX_WIDTH
$(eval $(call unit_sv_test,hfill,tb_hfill,default:2048:32:12 small:256:8:8))
