# 1-inductive at the sizes of the drain proof (4 slots, 2 fetches) with the
# released cache of 64 sets of four ways. At 32 slots and 8 fetches the
# induction step ran for more than ten minutes with every solver tried.

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --single-unit sk_irm_drain_sizes.vh --top mutant34_miter -f files.f
prep -top mutant34_miter
memory_map
opt -fast

[file files.f]
sk_rr_arb.v
sk_onehot_index.v
sk_irm_cache_check.v
sk_irm_cache_tags.v
sk_irm_cache_engine.v
sk_irm_cache_fetch.v
sk_irm_cache.v
gate/sk_irm_cache.v
mutant34_ram.sv
mutant34_miter.sv

[files]
rtl/irm/sk_irm_defs.vh
dv/formal/sk_irm_drain_sizes.vh
rtl/lib/sk_rr_arb.v
rtl/lib/sk_onehot_index.v
rtl/irm/sk_irm_cache_check.v
rtl/irm/sk_irm_cache_tags.v
rtl/irm/sk_irm_cache_engine.v
rtl/irm/sk_irm_cache_fetch.v
rtl/irm/sk_irm_cache.v
gate/sk_irm_cache.v gate/sk_irm_cache.v
dv/mutants/equiv/mutant34_ram.sv
dv/mutants/equiv/mutant34_miter.sv
