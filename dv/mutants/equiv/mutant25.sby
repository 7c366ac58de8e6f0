[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

# the free answers of the walk cache and containment models are made nets
# before prep, because opt would otherwise copy their undefined value to every
# reader and the miter could not tie the two copies together
[script]
read_slang -I . --top mutant25_miter -f files.f
setundef -undriven -anyseq
prep -top mutant25_miter

[file files.f]
sk_rr_arb.v
sk_ptw_walker.v
sk_ptw_engine.v
sk_ptw.v
gate/sk_ptw_walker.v
gate/sk_ptw.v
mutant25_wcache.sv
mutant25_contain.sv
mutant25_miter.sv

[files]
rtl/sk_defs.vh
ptw/sk_ptw_defs.vh rtl/ptw/sk_ptw_defs.vh
rtl/lib/sk_rr_arb.v
rtl/ptw/sk_ptw_walker.v
rtl/ptw/sk_ptw_engine.v
rtl/ptw/sk_ptw.v
gate/sk_ptw_walker.v gate/sk_ptw_walker.v
gate/sk_ptw.v gate/sk_ptw.v
dv/mutants/equiv/mutant25_wcache.sv
dv/mutants/equiv/mutant25_contain.sv
dv/mutants/equiv/mutant25_miter.sv
