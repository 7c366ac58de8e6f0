+incdir+rtl/irm
rtl/lib/sk_fifo.v
rtl/lib/sk_rr_arb.v
rtl/irm/sk_irm_post_buffer.v
rtl/irm/sk_irm_post_engine.v
rtl/irm/sk_irm_post.v
dv/formal/sk_irm_post_order_sva.sv
dv/formal/tb_irm_post_formal.sv
