# Sikasso-IOMMU build
BUILD ?= build
RTL_F := rtl/sk_iommu.f
TOP := sk_iommu
SEED ?= 1

include tools/tools.mk

# unit testbenches: dv/unit/NAME/tb.f with top module tb_NAME
UNIT_TESTS := $(notdir $(patsubst %/,%,$(dir $(wildcard dv/unit/*/tb.f))))
# top-level tests: lines of NAME SEED in dv/top/tests.txt, run with +test=NAME
TOP_TESTS := $(shell test -f dv/top/tests.txt && awk 'NF && $$1 !~ /^\#/ {print $$1 ":" $$2}' dv/top/tests.txt)

.PHONY: all lint test elab model synth pnr clean $(addprefix test-unit-,$(UNIT_TESTS))

all: lint test elab

lint:
	verilator --lint-only -Wall -Wno-DECLFILENAME --top-module $(TOP) -f $(RTL_F)
	verilator --lint-only -Wall -Wno-DECLFILENAME --top-module $(TOP) -DSK_ASAP7_MACROS \
	  -f syn/macros.f -f $(RTL_F)
	slang --top $(TOP) -f $(RTL_F)
	slang --top $(TOP) -DSK_ASAP7_MACROS -f syn/macros.f -f $(RTL_F)

test: $(addprefix test-unit-,$(UNIT_TESTS)) test-top

test-unit-%:
	@mkdir -p $(BUILD)/unit/$*
	$(call sim_run,dv/unit/$*/tb.f,tb_$*,$(SEED),,$(BUILD)/unit/$*)

test-top:
	@mkdir -p $(BUILD)/top
	@set -e; for t in $(TOP_TESTS); do \
	  name=$${t%%:*}; seed=$${t##*:}; \
	  echo "== top test $$name seed $$seed"; \
	  $(call sim_run,dv/top/tb.f,tb_top,$$seed,+test=$$name,$(BUILD)/top); \
	done

elab:
	@mkdir -p $(BUILD)/elab
	$(call elab_run,$(RTL_F),$(TOP),$(BUILD)/elab)

model:
	$(MAKE) -C model

clean:
	rm -rf $(BUILD)
