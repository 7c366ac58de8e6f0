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

# a whole block's netlist in poppy, pnr_gate(BLOCK,DIR): one top-level test
# with the kit's cell models, and the reset from an unknown start
pnr_gate = rm -f $(2)/*.status; mkdir -p $(2)/synth; \
  ( $(call synth_run,$(RTL_F_$(1)),$(TOP_$(1)),syn/$(TOP_$(1)).sdc,SK_ASAP7_MACROS,$(2)/synth) ) && \
  { poppy sim --timescale 1ns/1ps -nospecify -f $(GATE_DV_$(1))/top.f $(2)/synth/$(TOP_$(1)).v \
      --top $(GATE_TB_$(1)) --seed 1 +test=$(GATE_TEST_$(1)) > $(2)/test.log 2>&1; \
    echo $$? > $(2)/test.status; \
    poppy sim --timescale 1ns/1ps -nospecify -f $(GATE_DV_$(1))/xstart.f $(2)/synth/$(TOP_$(1)).v \
      --top $(GATE_XSTART_$(1)) --seed 1 > $(2)/xstart.log 2>&1; \
    echo $$? > $(2)/xstart.status; }

# a block laid out unit by unit, timed whole in laypnr from the units' routed
# netlists and extractions, pnr_block(BLOCK,DIR,UNITS)
pnr_block = rm -rf $(2)/flow; mkdir -p $(2); \
  verilator -E -P $(addprefix +incdir+,$(dir $(PNR_TOP_$(1)))) $(PNR_TOP_$(1)) > $(2)/top.v && \
  python3 syn/pnr/block_netlist.py $(2)/top.v $(2)/netlist.v && \
  BLOCK_UNITS="$(3)" BLOCK_UNIT_HOME=$(abspath $(BUILD)/pnr) BLOCK_NETLIST=$(abspath $(2)/netlist.v) \
  $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(LAYOUT_CONFIG) \
    DESIGN_NAME=$(TOP_$(1)) UNIT_DIR=$(abspath $(2)) SDC_FILE=$(abspath syn/$(TOP_$(1)).sdc) \
    WORK_HOME=$(abspath $(2))/flow OPENROAD_EXE=$(LAYOUT_EXE) NUM_CORES=$(LAYOUT_CORES) \
    RUN_SCRIPT=$(CURDIR)/syn/pnr/block_timing.tcl RUN_LOG_NAME_STEM=block_timing run > $(2)/block.log 2>&1
