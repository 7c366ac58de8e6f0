rtl/req/sk_req.v
