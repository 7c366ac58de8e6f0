+incdir+rtl
-f rtl/lib/lib.f
-f rtl/req/req.f
dv/sva/sk_req_sva.sv
dv/sva/sk_req_order_sva.sv
dv/unit/req/req_tb_pkg.sv
dv/unit/req/req_ctx_bfm.sv
dv/unit/req/req_tlb_bfm.sv
dv/unit/req/req_ptw_bfm.sv
dv/unit/req/tb_req.sv
