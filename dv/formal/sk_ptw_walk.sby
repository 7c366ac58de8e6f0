[tasks]
key
join
delivery
stale
reads
progress
cover

[options]
~cover: mode prove
~cover: depth 6
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
key: read_slang -D SK_WALKERS=2 -D SK_WALKER_W=1 -D SK_FORMAL_KEY --top sk_ptw_formal -f files.f
join: read_slang -D SK_WALKERS=2 -D SK_WALKER_W=1 -D SK_FORMAL_JOIN -D SK_FORMAL_OWED --top sk_ptw_formal -f files.f
delivery: read_slang -D SK_WALKERS=2 -D SK_WALKER_W=1 -D SK_FORMAL_DELIVERY -D SK_FORMAL_OWED --top sk_ptw_formal -f files.f
stale: read_slang -D SK_WALKERS=2 -D SK_WALKER_W=1 -D SK_FORMAL_STALE --top sk_ptw_formal -f files.f
reads: read_slang -D SK_WALKERS=2 -D SK_WALKER_W=1 -D SK_FORMAL_READS --top sk_ptw_formal -f files.f
progress: read_slang -D SK_WALKERS=2 -D SK_WALKER_W=1 -D SK_FORMAL_LATENCY -D SK_FORMAL_READS -D SK_FORMAL_OWED --top sk_ptw_formal -f files.f
cover: read_slang -D SK_WALKERS=2 -D SK_WALKER_W=1 -D SK_FORMAL_COVER -D SK_FORMAL_LATENCY --top sk_ptw_formal -f files.f
prep -top sk_ptw_formal

[file files.f]
sk_rr_arb.v
sk_ptw_walker.v
sk_ptw_engine.v
sk_ptw_wcache_free.sv
sk_ptw_contain_free.sv
sk_ptw.v
sk_ptw_formal.sv

[files]
rtl/sk_defs.vh
ptw/sk_ptw_defs.vh rtl/ptw/sk_ptw_defs.vh
rtl/lib/sk_rr_arb.v
rtl/ptw/sk_ptw_walker.v
rtl/ptw/sk_ptw_engine.v
rtl/ptw/sk_ptw.v
dv/formal/sk_ptw_wcache_free.sv
dv/formal/sk_ptw_contain_free.sv
dv/formal/sk_ptw_formal.sv
