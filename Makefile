# Sikasso-IOMMU build
BUILD ?= build
SEED ?= 1

# blocks of every target: iommu, irm (the interrupt remapper) or both
BLOCK ?= iommu irm
ifneq ($(filter-out iommu irm,$(BLOCK)),)
$(error BLOCK takes iommu, irm or both, not $(BLOCK))
endif

RTL_F_iommu := rtl/sk_iommu.f
RTL_F_irm := rtl/irm/sk_irm.f
TOP_iommu := sk_iommu
TOP_irm := sk_irm

include tools/tools.mk

# unit testbenches are dv/unit/NAME/tb.f with top module tb_NAME; a top-level
# suite is dv/SUITE/tb.f with top module tb_SUITE and lines of NAME SEED in
# dv/SUITE/tests.txt, where a third word "known" marks a listed known issue
# that is reported but does not fail the target. The remapper's benches are
# laid out the same way under dv/irm, with top modules tb_irm_NAME.

.PHONY: all ci tools-check lint test sim-unit sim-suite elab model synth pnr clean coverage formal mutants

all: lint test elab

ci: lint test elab coverage formal mutants

# blocks run side by side, each in its own sub-make
lint elab synth:
	@$(MAKE) --no-print-directory -j$(words $(BLOCK)) -O $(addprefix $@-,$(BLOCK))

lint-%:
	verilator --lint-only -Wall --top-module $(TOP_$*) -f $(RTL_F_$*)
	verilator --lint-only -Wall --top-module $(TOP_$*) -DSK_ASAP7_MACROS syn/lint_macros.vlt \
	  -f syn/macros.f -f $(RTL_F_$*)
	slang --top $(TOP_$*) -f $(RTL_F_$*)
	slang --top $(TOP_$*) -DSK_ASAP7_MACROS -f syn/macros.f -f $(RTL_F_$*)

test:
	python3 dv/run_tests.py $(addprefix --block=,$(BLOCK))

mutants:
	python3 dv/mutants/run.py $(addprefix block=,$(BLOCK))

# one bench at a time: BLOCK=irm takes the remapper's, any other value the IOMMU's
ifeq ($(strip $(BLOCK)),irm)
BENCH_DV := dv/irm
BENCH_BUILD := $(BUILD)/irm
BENCH_PREFIX := irm_
BENCH_TOP := $(TOP_irm)
else
BENCH_DV := dv
BENCH_BUILD := $(BUILD)
BENCH_PREFIX :=
BENCH_TOP := $(TOP_iommu)
endif

# modules under test, which start from a random state drawn from the seed
UNIT_DUT = $(or $(UNIT_DUT_$(BENCH_PREFIX)$(NAME)),sk_$(BENCH_PREFIX)$(NAME))
UNIT_DUT_lib := sk_fifo sk_rr_arb sk_ram_sp

sim-unit:
	@mkdir -p $(BENCH_BUILD)/unit/$(NAME)
	$(call sim_run,$(BENCH_DV)/unit/$(NAME)/tb.f,tb_$(BENCH_PREFIX)$(NAME),$(SEED),,$(BENCH_BUILD)/unit/$(NAME),$(UNIT_DUT))

sim-suite:
	@mkdir -p $(BENCH_BUILD)/$(SUITE)
	$(call sim_run,$(BENCH_DV)/$(SUITE)/tb.f,tb_$(BENCH_PREFIX)$(SUITE),$(SEED),+test=$(NAME),$(BENCH_BUILD)/$(SUITE),$(BENCH_TOP))

test-unit-%:
	$(MAKE) sim-unit NAME=$* SEED=$(SEED)

elab-%:
	@mkdir -p $(BUILD)/elab/$*
	$(call elab_run,$(RTL_F_$*),$(TOP_$*),$(BUILD)/elab/$*)

synth-%:
	@mkdir -p $(BUILD)/synth/$*
	$(call synth_run,$(RTL_F_$*),$(TOP_$*),syn/$(TOP_$*).sdc,SK_ASAP7_MACROS,$(BUILD)/synth/$*)
	python3 syn/report.py --summary $(BUILD)/synth/$*/summary.rpt \
	  --endpoints $(BUILD)/synth/$*/endpoints.rpt --paths $(BUILD)/synth/$*/paths.rpt \
	  --macros $(BUILD)/synth/$*/macros.rpt

# units one at a time, smallest first, then each block's synthesized netlist
# in the simulator, and the report gives the verdict. A unit takes the file
# list and constraints of the block its name starts with. A block with its top
# in PNR_TOP is also timed whole from its units' layouts, because a unit's
# input and output delays add up to 2,000 ps, short of the 2,450 ps that a
# path from one unit into the next has in the block.
PNR_UNITS_iommu := sk_csr sk_evt sk_cmd sk_ptw sk_ctx sk_tlb sk_req
PNR_UNITS_irm := sk_irm_csr_axi sk_irm_cmd sk_irm_log sk_irm_csr sk_irm_msi sk_irm_post sk_irm_cache
PNR_TOP_irm := rtl/irm/sk_irm.v
unit_block = $(if $(filter sk_irm%,$(1)),irm,iommu)
unit_layout = $(call pnr_unit,$(1),$(BUILD)/pnr/$(1),$(RTL_F_$(call unit_block,$(1))),syn/$(TOP_$(call unit_block,$(1))).sdc)

# gate-level runs: the testbench of GATE_DV/top.f runs one top-level test and
# GATE_DV/xstart.f leaves reset from an unknown start
GATE_DV_iommu := dv/gate
GATE_TB_iommu := tb_top
GATE_TEST_iommu := smoke_s2_walk
GATE_XSTART_iommu := tb_xstart
GATE_DV_irm := dv/irm/gate
GATE_TB_irm := tb_irm_top
GATE_TEST_irm := smoke
GATE_XSTART_irm := tb_irm_xstart

pnr: UNITS ?= $(foreach block,$(BLOCK),$(PNR_UNITS_$(block)))
pnr:
	@mkdir -p $(BUILD)/pnr
	$(foreach unit,$(UNITS),$(call unit_layout,$(unit));)
	$(foreach block,$(BLOCK),$(call pnr_gate,$(block),$(BUILD)/pnr/$(TOP_$(block)));)
	$(foreach block,$(BLOCK),$(if $(PNR_TOP_$(block)),$(call pnr_block,$(block),$(BUILD)/pnr/$(TOP_$(block)),$(PNR_UNITS_$(block)));))
	python3 syn/pnr_report.py --build $(BUILD)/pnr \
	  $(foreach block,$(BLOCK),--gate $(TOP_$(block)) $(GATE_TEST_$(block))) \
	  $(foreach block,$(BLOCK),$(if $(PNR_TOP_$(block)),--whole $(TOP_$(block)))) $(UNITS)

model:
	$(MAKE) -C model

coverage:
	python3 dv/cov/coverage.py --build $(BUILD)/cov $(addprefix --block=,$(BLOCK))

# proofs are by k-induction unless the file name gives a bounded depth, and
# each property runs again as concurrent SVA
PROOFS_iommu := sk_fifo sk_rr_arb sk_cmd_ats sk_ptw_walk sk_req
PROOF_SIMS_iommu := lib_formal cmd_ats_formal

# the remapper's proofs, dv/formal/NAME.sby, and its SVA runs, dv/formal/tb_NAME.f
PROOFS_irm := sk_irm_log sk_irm_msi sk_irm_post
PROOF_SIMS_irm := irm_log_formal irm_msi_formal irm_post_formal

# four proofs at a time, each on two cores
FORMAL_RUNS = $(foreach block,$(BLOCK),$(addprefix proof-,$(PROOFS_$(block))) \
  $(addprefix sva-,$(PROOF_SIMS_$(block))))

formal:
	@mkdir -p $(BUILD)/formal
	@$(foreach block,$(BLOCK),$(if $(PROOFS_$(block))$(PROOF_SIMS_$(block)),,echo "$(block): no proofs listed";)) true
	$(if $(strip $(FORMAL_RUNS)),@$(MAKE) --no-print-directory -k -j4 -O $(FORMAL_RUNS))

proof-%:
	@timeout 1200 sby -f -j 2 --prefix $(BUILD)/formal/$* dv/formal/$*.sby > $(BUILD)/formal/$*.log 2>&1; \
	  rc=$$?; grep -h "DONE" $(BUILD)/formal/$*.log; exit $$rc

sva-%:
	@( $(call sim_run,dv/formal/tb_$*.f,tb_$*,1,) ) > $(BUILD)/formal/$*.log 2>&1; \
	  rc=$$?; echo "$*: `grep -c "TEST PASSED" $(BUILD)/formal/$*.log` passed"; exit $$rc

clean:
	rm -rf $(BUILD)
