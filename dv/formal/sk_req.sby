[tasks]
prove
cover

# the invariants of sk_req_formal.sv make the properties 1-inductive, and the
# covers show that full slots, stream waits and owed releases are reached
[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -D SK_SLOTS=4 -D SK_SLOT_W=2 -D SK_WALKERS=2 -D SK_WALKER_W=1 --top sk_req_formal sk_fifo.v sk_lowest_one.v sk_req_encode.v sk_req_mux.v sk_req_age.v sk_req_oldest.v sk_req_result.v sk_req_check.v sk_req_slot.v sk_req_walker.v sk_req_table.v sk_req_entry.v sk_req_pipe.v sk_req_rsp.v sk_req_event.v sk_req_cbuf.v sk_req_epoch.v sk_req.v sk_req_formal.sv
prep -top sk_req_formal

[files]
rtl/sk_defs.vh
rtl/lib/sk_fifo.v
rtl/lib/sk_lowest_one.v
rtl/req/sk_req_encode.v
rtl/req/sk_req_mux.v
rtl/req/sk_req_age.v
rtl/req/sk_req_oldest.v
rtl/req/sk_req_result.v
rtl/req/sk_req_check.v
rtl/req/sk_req_slot.v
rtl/req/sk_req_walker.v
rtl/req/sk_req_table.v
rtl/req/sk_req_entry.v
rtl/req/sk_req_pipe.v
rtl/req/sk_req_rsp.v
rtl/req/sk_req_event.v
rtl/req/sk_req_cbuf.v
rtl/req/sk_req_epoch.v
rtl/req/sk_req.v
dv/formal/sk_req_formal.sv
