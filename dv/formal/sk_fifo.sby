[tasks]
depth3 d3
depth4 d4

[options]
mode prove
depth 10

[engines]
smtbmc yices

[script]
d3: read_slang --top sk_fifo_formal -G DEPTH=3 -G ADDR_W=2 sk_fifo.v sk_fifo_formal.sv
d4: read_slang --top sk_fifo_formal -G DEPTH=4 -G ADDR_W=2 sk_fifo.v sk_fifo_formal.sv
prep -top sk_fifo_formal

[files]
rtl/lib/sk_fifo.v
dv/formal/sk_fifo_formal.sv
