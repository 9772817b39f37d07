# Test compression model checks, and a top-level smoke of compressed hosts at each d

COMPRESS_MODEL_BUILD ?= build/test-compress-model
COMPRESS_MODEL_LOG ?= build/logs/test-compress-model.log
COMPRESS_MODEL_CUBES ?= 400
COMPRESS_MODEL_CXX ?= g++
COMPRESS_MODEL_DRIVER := $(COMPRESS_MODEL_BUILD)/cpn_compress_check
COMPRESS_MODEL_SOURCES := dv/model/cpn_compress_check.cpp dv/model/cpn_compress.cpp \
  dv/model/cpn_lbist_model.cpp dv/model/cpn_scan_model.cpp
COMPRESS_MODEL_OBJECTS := $(patsubst dv/model/%.cpp,$(COMPRESS_MODEL_BUILD)/%.o,$(COMPRESS_MODEL_SOURCES))

UNIT_TESTS += test-compress-model

$(COMPRESS_MODEL_BUILD)/%.o: dv/model/%.cpp dv/model/cpn_compress.h dv/model/cpn_lbist_model.h \
    dv/model/cpn_scan_model.h
	@mkdir -p $(dir $@)
	$(OBJCACHE) $(COMPRESS_MODEL_CXX) -O2 -std=c++17 -Idv/model -c -o $@ $<

$(COMPRESS_MODEL_DRIVER): $(COMPRESS_MODEL_OBJECTS)
	$(COMPRESS_MODEL_CXX) -o $@ $^

.PHONY: test-compress-model
test-compress-model:
	@mkdir -p $(COMPRESS_MODEL_BUILD) $(dir $(COMPRESS_MODEL_LOG))
	@{ $(MAKE) --no-print-directory $(COMPRESS_MODEL_DRIVER) && \
	  $(COMPRESS_MODEL_DRIVER) $(COMPRESS_MODEL_CUBES); \
	  echo $$? > $(COMPRESS_MODEL_BUILD)/status; } 2>&1 | tee $(COMPRESS_MODEL_LOG)
	@test "$$(cat $(COMPRESS_MODEL_BUILD)/status)" = 0

# Top-level tests of the default ground and flight configurations
TOP_TESTS_CFG0 += compress_model_smoke:1 compress_model_random:1
TOP_TESTS_CFG8 += compress_model_random:2
