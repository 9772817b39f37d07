MODEL_BUILD := build/model
MODEL_SOURCES := model/cpn_link.m
MODEL_TIME_LIMIT ?= 300

.PHONY: model
model:
	@mkdir -p $(MODEL_BUILD) build/logs
	@for source in $(MODEL_SOURCES); do \
	  name=$$(basename $$source .m); \
	  echo "Model $$name: generating the checker"; \
	  rumur --threads 2 $$source --output $(MODEL_BUILD)/$$name.c || exit 1; \
	  cc -O2 -mcx16 -o $(MODEL_BUILD)/$$name $(MODEL_BUILD)/$$name.c -lpthread || exit 1; \
	  echo "Model $$name: checking, limit $(MODEL_TIME_LIMIT) s"; \
	  timeout $(MODEL_TIME_LIMIT) $(MODEL_BUILD)/$$name > build/logs/model-$$name.log 2>&1; \
	  status=$$?; \
	  tail -n 4 build/logs/model-$$name.log; \
	  if [ $$status -ne 0 ] || ! grep -q "No error found" build/logs/model-$$name.log; then \
	    echo "FAIL model $$name"; exit 1; \
	  fi; \
	  echo "PASS model $$name"; \
	done
