# ============================================================================
# unit.mk : strip ring and pose buffer unit test
# ============================================================================

# Default build (STRIP_MIN 128), then the small build (STRIP_MIN 64)
$(eval $(call unit_sv_test,xring,tb_xring,default:2048:32:12 small:256:8:8))
