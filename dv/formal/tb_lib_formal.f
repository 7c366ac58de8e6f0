rtl/lib/sk_fifo.v
rtl/lib/sk_rr_arb.v
dv/formal/sk_lib_sva.sv
dv/formal/tb_lib_formal.sv
