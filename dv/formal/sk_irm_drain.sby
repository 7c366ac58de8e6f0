[tasks]
prove
cover

# the whole block at 4 slots, 2 fetches, 2 engines and 6 buffer entries, with
# the sizes of sk_irm_drain_sizes.vh read ahead of the RTL. The array of the
# entry RAM is cut, so the RAM keeps only its contract: read data is any value
# after a read and holds until the next. The ports, memory responses included,
# are free. Induction closes at depth 8, which spans the credit of the
# delivery queue. cover shows the drain reported, a posting of the old epoch
# in an engine while the drain waits, and a merge into an engine.
[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 22

[engines]
smtbmc yices

[script]
prove: read_slang --single-unit sk_irm_drain_sizes.vh -f rtl/irm/sk_irm.f sk_irm_drain_formal.sv --top sk_irm_drain_formal
cover: read_slang --single-unit -D SK_FORMAL_COVER sk_irm_drain_sizes.vh -f rtl/irm/sk_irm.f sk_irm_drain_formal.sv --top sk_irm_drain_formal
prep -top sk_irm_drain_formal
select -assert-count 1 t:$mem_v2 c:*u_ram* %i
cutpoint t:$mem_v2 c:*u_ram* %i
memory_map
opt -fast

[files]
rtl
dv/formal/sk_irm_drain_sizes.vh
dv/formal/sk_irm_drain_formal.sv
