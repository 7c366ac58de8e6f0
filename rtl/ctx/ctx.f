rtl/ctx/sk_ctx_dev.v
rtl/ctx/sk_ctx_fetch.v
rtl/ctx/sk_ctx_pasid.v
rtl/ctx/sk_ctx.v
