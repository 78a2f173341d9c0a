# ============================================================================
# ref.mk : reference model build and self-test
# ============================================================================

REF_DIR   := dv/ref
REF_OUT   := $(BUILD)/ref
REF_SRCS  := $(REF_DIR)/hy_ref.cpp
REF_HDRS  := $(REF_DIR)/hy_ref.h
REF_CXX   ?= g++
REF_FLAGS := -O2 -std=c++17 -Wall -Wextra

.PHONY: test-ref

test-ref: $(REF_OUT)/ref_selftest
	$(REF_OUT)/ref_selftest

$(REF_OUT)/ref_selftest: $(REF_DIR)/ref_selftest.cpp $(REF_SRCS) $(REF_HDRS)
	@mkdir -p $(REF_OUT)
	$(REF_CXX) $(REF_FLAGS) -o $@ $(REF_DIR)/ref_selftest.cpp $(REF_SRCS)
