# Sikasso-IOMMU build
BUILD ?= build
SEED ?= 1

# blocks of every target: iommu, irm (the interrupt remapper), atc (the
# address translation cache), or any of them
BLOCK ?= iommu irm atc
ifneq ($(filter-out iommu irm atc,$(BLOCK)),)
$(error BLOCK takes iommu, irm or atc, not $(BLOCK))
endif

RTL_F_iommu := rtl/sk_iommu.f
RTL_F_irm := rtl/irm/sk_irm.f
RTL_F_atc := rtl/atc/sk_atc.f
TOP_iommu := sk_iommu
TOP_irm := sk_irm
TOP_atc := sk_atc

# A block whose file list names nothing but include folders has no RTL yet.
# Every target prints one line for it and checks nothing, and a missing file
# list counts as RTL so that the tools fail on it.
has_rtl = $(if $(wildcard $(RTL_F_$(1))),$(filter-out +incdir+%,$(file < $(RTL_F_$(1)))),missing)
BUILT := $(foreach block,$(BLOCK),$(if $(call has_rtl,$(block)),$(block)))
not_built = @$(foreach block,$(filter-out $(BUILT),$(BLOCK)),echo "$(block): no RTL yet, $(1)";) true
NOTHING_lint := nothing to lint
NOTHING_elab := nothing to elaborate
NOTHING_synth := nothing to synthesize

include tools/tools.mk

# unit testbenches are dv/unit/NAME/tb.f with top module tb_NAME; a top-level
# suite is dv/SUITE/tb.f with top module tb_SUITE and lines of NAME SEED in
# dv/SUITE/tests.txt, where a third word "known" marks a listed known issue
# that is reported but does not fail the target. The remapper's benches are
# laid out the same way under dv/irm, with top modules tb_irm_NAME, and the
# translation cache's under dv/atc, with top modules tb_atc_NAME.

.PHONY: all ci proofs-then-mutants tools-check lint test sim-unit sim-suite elab model synth pnr clean coverage formal mutants

all: lint test elab

# coverage runs beside the proofs and then the mutants, which use the cores
# that its longest tests leave idle, and beside the full-size synthesis
ci: lint test elab
	@$(MAKE) --no-print-directory -j3 -O coverage proofs-then-mutants synth

proofs-then-mutants:
	@$(MAKE) --no-print-directory formal
	@$(MAKE) --no-print-directory mutants

# blocks run side by side, each in its own sub-make
lint elab synth:
	$(call not_built,$(NOTHING_$@))
	$(if $(BUILT),@$(MAKE) --no-print-directory -j$(words $(BUILT)) -O $(addprefix $@-,$(BUILT)))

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

# one bench at a time: BLOCK=irm or BLOCK=atc takes that block's benches, any
# other value the IOMMU's
COMPANION := $(if $(filter 1,$(words $(BLOCK))),$(filter irm atc,$(BLOCK)))
ifneq ($(COMPANION),)
BENCH_DV := dv/$(COMPANION)
BENCH_BUILD := $(BUILD)/$(COMPANION)
BENCH_PREFIX := $(COMPANION)_
BENCH_TOP := $(TOP_$(COMPANION))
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

# a block's synthesis fails when its worst slack is below its floor, which is
# zero unless the known issues list a miss, whose figure is then the floor
SYNTH_FLOOR_iommu := 0
SYNTH_FLOOR_irm := 0
SYNTH_FLOOR_atc := 0

synth-%:
	@mkdir -p $(BUILD)/synth/$*
	$(call synth_run,$(RTL_F_$*),$(TOP_$*),syn/$(TOP_$*).sdc,SK_ASAP7_MACROS,$(BUILD)/synth/$*)
	python3 syn/report.py --summary $(BUILD)/synth/$*/summary.rpt \
	  --endpoints $(BUILD)/synth/$*/endpoints.rpt --paths $(BUILD)/synth/$*/paths.rpt \
	  --macros $(BUILD)/synth/$*/macros.rpt --floor $(SYNTH_FLOOR_$*)

# units one at a time, smallest first, then each block's synthesized netlist
# in the simulator, and the report gives the verdict. A unit takes the file
# list and constraints of the block its name starts with. Each block is also
# timed whole from its units' layouts, because a unit's input and output
# delays add up to 2,000 ps, short of the 2,450 ps that a path from one unit
# into the next has in the block.
PNR_UNITS_iommu := sk_csr sk_evt sk_cmd sk_ptw sk_ctx sk_tlb sk_req
PNR_UNITS_irm := sk_irm_csr_axi sk_irm_cmd sk_irm_log sk_irm_csr sk_irm_msi sk_irm_post sk_irm_cache
PNR_TOP_iommu := rtl/sk_iommu.v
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
	$(if $(filter command line,$(origin UNITS)),,$(call not_built,nothing to lay out))
	$(foreach unit,$(UNITS),$(call unit_layout,$(unit));)
	$(foreach block,$(BUILT),$(call pnr_gate,$(block),$(BUILD)/pnr/$(TOP_$(block)));)
	$(foreach block,$(BUILT),$(if $(PNR_TOP_$(block)),$(call pnr_block,$(block),$(BUILD)/pnr/$(TOP_$(block)),$(PNR_UNITS_$(block)));))
	$(if $(strip $(UNITS)$(BUILT)),python3 syn/pnr_report.py --build $(BUILD)/pnr \
	  $(foreach block,$(BUILT),--gate $(TOP_$(block)) $(GATE_TEST_$(block))) \
	  $(foreach block,$(BUILT),$(if $(PNR_TOP_$(block)),--whole $(TOP_$(block)))) \
	  $(or $(UNITS),$(foreach block,$(BUILT),$(PNR_UNITS_$(block)))))

# protocol models of each block, model/NAME.m
MODELS_iommu := invalidation pipeline
MODELS_irm := irm_posting irm_invalidation
MODELS_atc := atc_protocol atc_pipeline

model:
	$(MAKE) -C model $(foreach block,$(BLOCK),$(MODELS_$(block)))

coverage:
	python3 dv/cov/coverage.py --build $(BUILD)/cov $(addprefix --block=,$(BLOCK))

# proofs are by k-induction unless the file name gives a bounded depth, and
# each property runs again as concurrent SVA
PROOFS_iommu := sk_fifo sk_rr_arb sk_cmd_ats sk_ptw_walk sk_req
PROOF_SIMS_iommu := lib_formal cmd_ats_formal

# the remapper's proofs, dv/formal/NAME.sby, and its SVA runs, dv/formal/tb_NAME.f
PROOFS_irm := sk_irm_log sk_irm_msi sk_irm_post sk_irm_drain
PROOF_SIMS_irm := irm_log_formal irm_msi_formal irm_post_formal

# four proofs at a time, each on two cores
FORMAL_RUNS = $(foreach block,$(BLOCK),$(addprefix proof-,$(PROOFS_$(block))) \
  $(addprefix sva-,$(PROOF_SIMS_$(block))))

formal:
	@mkdir -p $(BUILD)/formal
	$(call not_built,no proofs to run)
	@$(foreach block,$(BUILT),$(if $(PROOFS_$(block))$(PROOF_SIMS_$(block)),,echo "$(block): no proofs listed";)) true
	$(if $(strip $(FORMAL_RUNS)),@$(MAKE) --no-print-directory -k -j4 -O $(FORMAL_RUNS))

proof-%:
	@timeout 1200 sby -f -j 2 --prefix $(BUILD)/formal/$* dv/formal/$*.sby > $(BUILD)/formal/$*.log 2>&1; \
	  rc=$$?; grep -h "DONE" $(BUILD)/formal/$*.log; exit $$rc

sva-%:
	@( $(call sim_run,dv/formal/tb_$*.f,tb_$*,1,) ) > $(BUILD)/formal/$*.log 2>&1; \
	  rc=$$?; echo "$*: `grep -c "TEST PASSED" $(BUILD)/formal/$*.log` passed"; exit $$rc

clean:
	rm -rf $(BUILD)
