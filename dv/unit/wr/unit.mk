# ============================================================================
# unit.mk : write engine unit test
# ============================================================================

# Default build, then the small build where frames reach MAX_WIDTH
$(eval $(call unit_sv_test,wr,tb_wr,default:2048:32:12 small:256:8:8))
