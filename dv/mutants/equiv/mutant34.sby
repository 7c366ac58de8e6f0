# the whole remapper against its copy with the mutated cache, at the sizes of
# the drain proof (4 slots, 2 fetches, 2 engines, 6 buffer entries) and the
# released cache of 64 sets of four ways. The state of the two copies is
# asserted equal except the registers behind the entry RAM's read, and the
# proof is 1-inductive. The unit miter of the cache alone ran for more than
# ten minutes at 32 slots and 8 fetches. opt -full drops the undefined inputs
# of full-case multiplexers, which takes about a minute off the induction, and
# the proof passes with opt -fast as well.

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --single-unit sk_irm_drain_sizes.vh --top mutant34_miter -f files.f
prep -top mutant34_miter
memory_map
opt -full

[file files.f]
sk_fifo.v
sk_rr_arb.v
sk_onehot_index.v
sk_lowest_one.v
sk_irm_msi_decode.v
sk_irm_msi_slots.v
sk_irm_msi_contain.v
sk_irm_msi.v
sk_irm_cache_check.v
sk_irm_cache_tags.v
sk_irm_cache_engine.v
sk_irm_cache_fetch.v
sk_irm_cache.v
sk_irm_post_buffer.v
sk_irm_post_engine.v
sk_irm_post.v
sk_irm_cmd.v
sk_irm_log_irq.v
sk_irm_log.v
sk_irm_csr.v
sk_irm_csr_axi.v
sk_irm.v
gate/sk_irm_cache.v
gate/sk_irm.v
mutant34_ram.sv
mutant34_miter.sv

[files]
rtl/irm/sk_irm_defs.vh
dv/formal/sk_irm_drain_sizes.vh
rtl/lib/sk_fifo.v
rtl/lib/sk_rr_arb.v
rtl/lib/sk_onehot_index.v
rtl/lib/sk_lowest_one.v
rtl/irm/sk_irm_msi_decode.v
rtl/irm/sk_irm_msi_slots.v
rtl/irm/sk_irm_msi_contain.v
rtl/irm/sk_irm_msi.v
rtl/irm/sk_irm_cache_check.v
rtl/irm/sk_irm_cache_tags.v
rtl/irm/sk_irm_cache_engine.v
rtl/irm/sk_irm_cache_fetch.v
rtl/irm/sk_irm_cache.v
rtl/irm/sk_irm_post_buffer.v
rtl/irm/sk_irm_post_engine.v
rtl/irm/sk_irm_post.v
rtl/irm/sk_irm_cmd.v
rtl/irm/sk_irm_log_irq.v
rtl/irm/sk_irm_log.v
rtl/irm/sk_irm_csr.v
rtl/irm/sk_irm_csr_axi.v
rtl/irm/sk_irm.v
gate/sk_irm_cache.v gate/sk_irm_cache.v
gate/sk_irm.v gate/sk_irm.v
dv/mutants/equiv/mutant34_ram.sv
dv/mutants/equiv/mutant34_miter.sv
