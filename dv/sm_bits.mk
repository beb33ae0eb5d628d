# -----------------------------------------------------------------------------
# sm_bits.mk : state-metric memory size of the two compression builds
# -----------------------------------------------------------------------------

TEST_TARGETS += test-sm-bits

test-sm-bits:
	$(call run_test,test-sm-bits,python3 dv/tools/sm_bits.py $(TEST_DIR)/test-sm-bits)
