+incdir+rtl
-f rtl/lib/lib.f
-f rtl/ctx/ctx.f
dv/sva/sk_ctx_sva.sv
dv/unit/ctx/tb_ctx.sv
