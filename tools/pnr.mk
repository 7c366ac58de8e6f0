# layout: the stock OpenROAD flow scripts with laypnr standing in for openroad,
# then eqcheck on the routed netlist, pnr_unit(TOP,DIR,FILELIST,SDC)
LAYOUT_EXE = $(shell command -v laypnr)
LAYOUT_CORES ?= 4
LAYOUT_CONFIG = $(CURDIR)/syn/pnr/config.mk

pnr_unit = rm -rf $(2)/flow $(2)/eq $(2)/seconds; mkdir -p $(2)/synth; start=$$(date +%s); \
  ( $(call synth_run,$(3),$(1),$(4),SK_ASAP7_MACROS,$(2)/synth) ) && \
  $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(LAYOUT_CONFIG) \
    DESIGN_NAME=$(1) UNIT_DIR=$(abspath $(2)) SDC_FILE=$(abspath $(4)) \
    WORK_HOME=$(abspath $(2))/flow OPENROAD_EXE=$(LAYOUT_EXE) NUM_CORES=$(LAYOUT_CORES) \
    > $(2)/flow.log 2>&1; \
  tools/pnr_equiv.sh $(1) $(2) $(3) SK_ASAP7_MACROS $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS); \
  echo $$(( $$(date +%s) - start )) > $(2)/seconds

# the whole IOMMU's netlist in the simulator, pnr_gate(DIR): one top-level
# test with the kit's cell models, and the reset from an unknown start
pnr_gate = rm -f $(1)/*.status; mkdir -p $(1)/synth; \
  ( $(call synth_run,$(RTL_F_iommu),$(TOP_iommu),syn/$(TOP_iommu).sdc,SK_ASAP7_MACROS,$(1)/synth) ) && \
  { poppy sim --timescale 1ns/1ps -nospecify -f dv/gate/top.f $(1)/synth/$(TOP_iommu).v \
      --top tb_top --seed 1 +test=smoke_s2_walk > $(1)/smoke.log 2>&1; \
    echo $$? > $(1)/smoke.status; \
    poppy sim --timescale 1ns/1ps -nospecify -f dv/gate/xstart.f $(1)/synth/$(TOP_iommu).v \
      --top tb_xstart --seed 1 > $(1)/xstart.log 2>&1; \
    echo $$? > $(1)/xstart.status; }
