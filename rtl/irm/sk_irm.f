+incdir+rtl/irm
-f rtl/lib/lib.f
rtl/irm/sk_irm_msi_decode.v
rtl/irm/sk_irm_msi_slots.v
rtl/irm/sk_irm_msi_contain.v
rtl/irm/sk_irm_msi.v
rtl/irm/sk_irm_cache_check.v
rtl/irm/sk_irm_cache_tags.v
rtl/irm/sk_irm_cache_engine.v
rtl/irm/sk_irm_cache_fetch.v
rtl/irm/sk_irm_cache.v
rtl/irm/sk_irm_post_buffer.v
rtl/irm/sk_irm_post_engine.v
rtl/irm/sk_irm_post.v
rtl/irm/sk_irm_cmd.v
rtl/irm/sk_irm_log_irq.v
rtl/irm/sk_irm_log.v
rtl/irm/sk_irm_csr.v
rtl/irm/sk_irm_csr_axi.v
rtl/irm/sk_irm.v
