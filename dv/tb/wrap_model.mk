# Core wrapper model checks

WRAP_MODEL_BUILD ?= build/test-wrap-model
WRAP_MODEL_LOG ?= build/logs/test-wrap-model.log
WRAP_MODEL_CXX ?= g++
WRAP_MODEL_DRIVER := $(WRAP_MODEL_BUILD)/cpn_wrap_model_check
WRAP_MODEL_SOURCES := dv/model/cpn_wrap_model_check.cpp dv/model/cpn_wrap_model.cpp \
  dv/model/cpn_compress.cpp dv/model/cpn_lbist_model.cpp dv/model/cpn_scan_model.cpp
WRAP_MODEL_OBJECTS := $(patsubst dv/model/%.cpp,$(WRAP_MODEL_BUILD)/%.o,$(WRAP_MODEL_SOURCES))

UNIT_TESTS += test-wrap-model

$(WRAP_MODEL_BUILD)/%.o: dv/model/%.cpp dv/model/cpn_wrap_model.h dv/model/cpn_compress.h \
    dv/model/cpn_lbist_model.h dv/model/cpn_scan_model.h
	@mkdir -p $(dir $@)
	$(OBJCACHE) $(WRAP_MODEL_CXX) -O2 -std=c++17 -Idv/model -c -o $@ $<

$(WRAP_MODEL_DRIVER): $(WRAP_MODEL_OBJECTS)
	$(WRAP_MODEL_CXX) -o $@ $^

.PHONY: test-wrap-model
test-wrap-model:
	@mkdir -p $(WRAP_MODEL_BUILD) $(dir $(WRAP_MODEL_LOG))
	@{ $(MAKE) --no-print-directory $(WRAP_MODEL_DRIVER) && \
	  $(WRAP_MODEL_DRIVER); \
	  echo $$? > $(WRAP_MODEL_BUILD)/status; } 2>&1 | tee $(WRAP_MODEL_LOG)
	@test "$$(cat $(WRAP_MODEL_BUILD)/status)" = 0
