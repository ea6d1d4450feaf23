# ============================================================================
# unit.mk : strip ring and pose buffer unit test
# ============================================================================

# STRIP_MIN is 128 at the default build, 64 at the small one and 32 at the
# layout build
$(eval $(call unit_sv_test,xring,tb_xring,default:2048:32:12 small:256:8:8 layout:512:8:12:8))
