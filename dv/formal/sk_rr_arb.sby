[tasks]
four n4
five n5

[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
n4: read_slang --top sk_rr_arb_formal -G N=4 sk_rr_arb.v sk_rr_arb_formal.sv
n5: read_slang --top sk_rr_arb_formal -G N=5 sk_rr_arb.v sk_rr_arb_formal.sv
prep -top sk_rr_arb_formal

[files]
rtl/lib/sk_rr_arb.v
dv/formal/sk_rr_arb_formal.sv
