# simulator: poppy, sim_run(FILELIST,TOP,SEED,PLUSARGS,DIR)
sim_run = poppy sim --timescale 1ns/1ps -f $(1) --top $(2) --seed $(3) $(4)

# elaboration checks: gatesyn lint with the chip rules, refusing latches, loops
# and undriven or multiply driven nets
elab_run = gatesyn lint --top $(2) --rules chip --no-latches -f $(1) > $(3)/elab.log 2>&1; \
  rc=$$?; cat $(3)/elab.log; exit $$rc

tools-check:
	@for tool in poppy gatesyn; do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
