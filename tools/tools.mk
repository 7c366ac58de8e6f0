# simulator: poppy, sim_run(FILELIST,TOP,SEED,PLUSARGS,DIR,DUT)
# every instance of the DUT modules starts in random two-state values drawn
# from SEED, and the testbench stays in four states
sim_run = poppy sim --timescale 1ns/1ps -f $(1) --top $(2) --seed $(3) \
  $(if $(strip $(6)),--two-state=random:$(3) $(foreach module,$(6),--two-state-module $(module))) $(4)

# elaboration checks: gatesyn lint with the chip rules, refusing latches, loops
# and undriven or multiply driven nets
elab_run = gatesyn lint --top $(2) --rules chip --no-latches -f $(1) > $(3)/elab.log 2>&1; \
  rc=$$?; cat $(3)/elab.log; exit $$rc

tools-check:
	@for tool in poppy gatesyn; do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

# synthesis: gatesyn at the slow corner, synth_run(FILELIST,TOP,SDC,DEFINES,DIR)
SYNTH_THREADS ?= 4
SYNTH_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS = $(addprefix $(SYNTH_LIB_DIR)/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# one Liberty file for each macro model in syn/macros.f, read after the cells
SYNTH_MACRO_LIBS = $(addprefix $(SYNTH_LIB_DIR)/,$(addsuffix .lib, \
  $(basename $(notdir $(filter %.v %.sv,$(shell cat syn/macros.f))))))

synth_run = gatesyn tools/synth.tcl -top $(2) -f $(1) -sdc $(3) -out $(5) \
  $(foreach name,$(4),-define $(name)) -threads $(SYNTH_THREADS) \
  $(foreach lib,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS),-lib $(lib)) \
  $(foreach cell,$(SYNTH_DONT_USE),-dont_use '$(cell)') > $(5)/synth.log 2>&1; \
  rc=$$?; grep -E '^(ERROR|Warning)|FLOW-04[0-6]' $(5)/synth.log; exit $$rc

include tools/pnr.mk
