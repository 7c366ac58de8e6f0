+incdir+rtl/irm
-f rtl/lib/lib.f
rtl/irm/sk_irm_cache_check.v
rtl/irm/sk_irm_cache_tags.v
rtl/irm/sk_irm_cache_engine.v
rtl/irm/sk_irm_cache_fetch.v
rtl/irm/sk_irm_cache.v
dv/sva/sk_irm_cache_sva.sv
dv/irm/unit/cache/tb_irm_cache.sv
