# =============================================================================
# model.mk : reference model and its self-test
# =============================================================================

MODEL_DIR      := $(ROOT)/dv/model
MODEL_BUILD    := $(BUILD)/model
MODEL_CXX      ?= $(CXX)
MODEL_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -I$(MODEL_DIR)
MODEL_LIBS     := -lcrypto

# Sources a harness links to use the model
MODEL_SOURCES  := $(MODEL_DIR)/pri_model.cpp $(MODEL_DIR)/corpus.cpp
MODEL_HEADERS  := $(MODEL_DIR)/pri_model.h $(MODEL_DIR)/corpus.h $(MODEL_DIR)/openssl_ptr.h

.PHONY: test-model

test-model: $(MODEL_BUILD)/test_model
	cd $(MODEL_BUILD) && ./test_model

$(MODEL_BUILD)/test_model: $(MODEL_DIR)/test_model.cpp $(MODEL_SOURCES) $(MODEL_HEADERS)
	mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -o $@ $(MODEL_DIR)/test_model.cpp $(MODEL_SOURCES) $(MODEL_LIBS)

UNIT_TESTS += test-model

# =============================================================================
# Curve operations
# =============================================================================

MODEL_SOURCES += $(MODEL_DIR)/pri_curve.cpp $(MODEL_DIR)/curve_corpus.cpp
MODEL_HEADERS += $(MODEL_DIR)/pri_curve.h $(MODEL_DIR)/curve_openssl.h
CURVE_CHECK_SOURCES := $(MODEL_DIR)/curve_openssl.cpp

.PHONY: test-model-curve

# The curve self-test runs first as part of test-model
test-model: test-model-curve

test-model-curve: $(MODEL_BUILD)/test_curve_model
	cd $(MODEL_BUILD) && ./test_curve_model

$(MODEL_BUILD)/test_curve_model: $(MODEL_DIR)/test_curve_model.cpp $(CURVE_CHECK_SOURCES) \
    $(MODEL_SOURCES) $(MODEL_HEADERS)
	mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -o $@ $(MODEL_DIR)/test_curve_model.cpp $(CURVE_CHECK_SOURCES) \
	  $(MODEL_SOURCES) $(MODEL_LIBS)

$(MODEL_BUILD)/test_model: $(MODEL_DIR)/pri_curve.cpp $(MODEL_DIR)/curve_corpus.cpp \
  $(MODEL_DIR)/pri_curve.h $(MODEL_DIR)/curve_corpus.h
