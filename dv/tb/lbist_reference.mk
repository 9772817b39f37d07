# Logic BIST model cross-check against the Python reference of the specification

LBIST_REFERENCE_BUILD ?= build/test-lbist-reference
LBIST_REFERENCE_LOG ?= build/logs/test-lbist-reference.log
LBIST_REFERENCE_SEED ?= 1
LBIST_REFERENCE_RUNS ?= 2000
LBIST_REFERENCE_CXX ?= g++
LBIST_REFERENCE_DRIVER := $(LBIST_REFERENCE_BUILD)/cpn_lbist_model_check
LBIST_REFERENCE_SOURCES := dv/model/cpn_lbist_model_check.cpp dv/model/cpn_lbist_model.cpp \
  dv/model/cpn_scan_model.cpp dv/model/cpn_compress.cpp
LBIST_REFERENCE_OBJECTS := $(patsubst dv/model/%.cpp,$(LBIST_REFERENCE_BUILD)/%.o,\
  $(LBIST_REFERENCE_SOURCES))

UNIT_TESTS += test-lbist-reference

$(LBIST_REFERENCE_BUILD)/%.o: dv/model/%.cpp dv/model/cpn_lbist_model.h dv/model/cpn_scan_model.h \
    dv/model/cpn_compress.h
	@mkdir -p $(dir $@)
	$(OBJCACHE) $(LBIST_REFERENCE_CXX) -O2 -std=c++17 -Idv/model -c -o $@ $<

$(LBIST_REFERENCE_DRIVER): $(LBIST_REFERENCE_OBJECTS)
	$(LBIST_REFERENCE_CXX) -o $@ $^

.PHONY: test-lbist-reference
test-lbist-reference:
	@mkdir -p $(LBIST_REFERENCE_BUILD) $(dir $(LBIST_REFERENCE_LOG))
	@{ $(MAKE) --no-print-directory $(LBIST_REFERENCE_DRIVER) && \
	  python3 dv/tests/test_lbist_reference.py --driver $(LBIST_REFERENCE_DRIVER) \
	    --seed $(LBIST_REFERENCE_SEED) --runs $(LBIST_REFERENCE_RUNS); \
	  echo $$? > $(LBIST_REFERENCE_BUILD)/status; } 2>&1 | tee $(LBIST_REFERENCE_LOG)
	@test "$$(cat $(LBIST_REFERENCE_BUILD)/status)" = 0
