# Sikasso-IOMMU build
BUILD ?= build
RTL_F := rtl/sk_iommu.f
TOP := sk_iommu
SEED ?= 1

include tools/tools.mk

# unit testbenches are dv/unit/NAME/tb.f with top module tb_NAME; a top-level
# suite is dv/SUITE/tb.f with top module tb_SUITE and lines of NAME SEED in
# dv/SUITE/tests.txt, where a third word "known" marks a listed known issue
# that is reported but does not fail the target

.PHONY: all ci tools-check lint test sim-unit sim-suite elab model synth pnr clean coverage formal mutants

all: lint test elab

ci: lint test elab coverage formal mutants

lint:
	verilator --lint-only -Wall --top-module $(TOP) -f $(RTL_F)
	verilator --lint-only -Wall --top-module $(TOP) -DSK_ASAP7_MACROS syn/lint_macros.vlt \
	  -f syn/macros.f -f $(RTL_F)
	slang --top $(TOP) -f $(RTL_F)
	slang --top $(TOP) -DSK_ASAP7_MACROS -f syn/macros.f -f $(RTL_F)

test:
	python3 dv/run_tests.py

mutants:
	python3 dv/mutants/run.py

# modules under test, which start from a random state drawn from the seed
UNIT_DUT = $(or $(UNIT_DUT_$(NAME)),sk_$(NAME))
UNIT_DUT_lib := sk_fifo sk_rr_arb sk_ram_sp

sim-unit:
	@mkdir -p $(BUILD)/unit/$(NAME)
	$(call sim_run,dv/unit/$(NAME)/tb.f,tb_$(NAME),$(SEED),,$(BUILD)/unit/$(NAME),$(UNIT_DUT))

sim-suite:
	@mkdir -p $(BUILD)/$(SUITE)
	$(call sim_run,dv/$(SUITE)/tb.f,tb_$(SUITE),$(SEED),+test=$(NAME),$(BUILD)/$(SUITE),$(TOP))

test-unit-%:
	$(MAKE) sim-unit NAME=$* SEED=$(SEED)

elab:
	@mkdir -p $(BUILD)/elab
	$(call elab_run,$(RTL_F),$(TOP),$(BUILD)/elab)

synth:
	@mkdir -p $(BUILD)/synth
	$(call synth_run,$(RTL_F),$(TOP),syn/sk_iommu.sdc,SK_ASAP7_MACROS,$(BUILD)/synth)
	python3 syn/report.py --summary $(BUILD)/synth/summary.rpt \
	  --endpoints $(BUILD)/synth/endpoints.rpt --paths $(BUILD)/synth/paths.rpt \
	  --macros $(BUILD)/synth/macros.rpt

# units one at a time, smallest first, then the whole block's netlist in the
# simulator, and the report gives the verdict
pnr: UNITS ?= sk_csr sk_evt sk_cmd sk_ptw sk_ctx sk_tlb sk_req
pnr:
	@mkdir -p $(BUILD)/pnr
	$(foreach unit,$(UNITS),$(call pnr_unit,$(unit),$(BUILD)/pnr/$(unit));)
	$(call pnr_gate,$(BUILD)/pnr/$(TOP))
	python3 syn/pnr_report.py --build $(BUILD)/pnr --block $(TOP) $(UNITS)

model:
	$(MAKE) -C model

coverage:
	python3 dv/cov/coverage.py --build $(BUILD)/cov

# proofs are by k-induction unless the file name gives a bounded depth, and
# each property runs again as concurrent SVA
formal:
	@mkdir -p $(BUILD)/formal
	@rc=0; for proof in sk_fifo sk_rr_arb sk_cmd_ats sk_ptw_walk sk_req; do \
	  timeout 1200 sby -f -j 2 --prefix $(BUILD)/formal/$$proof dv/formal/$$proof.sby \
	    > $(BUILD)/formal/$$proof.log 2>&1 || rc=1; \
	  grep -h "DONE" $(BUILD)/formal/$$proof.log; \
	done; \
	for sim in lib_formal cmd_ats_formal; do \
	  ( $(call sim_run,dv/formal/tb_$$sim.f,tb_$$sim,1,) ) > $(BUILD)/formal/$$sim.log 2>&1 || rc=1; \
	  echo "$$sim: `grep -c "TEST PASSED" $(BUILD)/formal/$$sim.log` passed"; \
	done; exit $$rc

clean:
	rm -rf $(BUILD)
