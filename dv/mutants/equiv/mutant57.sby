# 1-inductive at the released size (16 entries, 16 engines, 64-bit words)
# with free inputs after the first cycle, which is in reset. The base case
# runs three steps, so that a fault seen soon after reset gives a trace.

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top mutant57_miter -f files.f
prep -top mutant57_miter
memory_map
opt -fast

[file files.f]
sk_irm_post_buffer.v
gate/sk_irm_post_buffer.v
mutant57_miter.sv

[files]
rtl/irm/sk_irm_defs.vh
rtl/irm/sk_irm_post_buffer.v
gate/sk_irm_post_buffer.v gate/sk_irm_post_buffer.v
dv/mutants/equiv/mutant57_miter.sv
