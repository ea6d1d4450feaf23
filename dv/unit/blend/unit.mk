# ============================================================================
# unit.mk : blender unit test
# ============================================================================

# Default build, then the small build where frames reach MAX_WIDTH
$(eval $(call unit_sv_test,blend,tb_blend,default:2048:32:12 small:256:8:8))
