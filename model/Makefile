# protocol models, run outside CI
BUILD ?= ../build/model
THREADS ?= 2
MODELS := invalidation pipeline irm_posting irm_invalidation atc_protocol atc_pipeline

.PHONY: all $(MODELS)

all: $(MODELS)

$(MODELS): %:
	@mkdir -p $(BUILD)
	rumur --threads $(THREADS) --deadlock-detection stuck --output $(BUILD)/$*.c $*.m
	cc -O2 -mcx16 -o $(BUILD)/$* $(BUILD)/$*.c -lpthread
	timeout 300 $(BUILD)/$* > $(BUILD)/$*.log 2>&1; rc=$$?; tail -n 4 $(BUILD)/$*.log; \
	  grep -q "No error found" $(BUILD)/$*.log && [ $$rc -eq 0 ]
