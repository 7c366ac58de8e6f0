+incdir+rtl/irm
-f rtl/lib/lib.f
rtl/irm/sk_irm_post_engine.v
rtl/irm/sk_irm_post_buffer.v
rtl/irm/sk_irm_post.v
dv/sva/sk_irm_post_sva.sv
dv/irm/unit/post/tb_irm_post.sv
