rtl/ctx/sk_ctx.v
