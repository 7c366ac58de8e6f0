+incdir+rtl
-f rtl/lib/lib.f
-f rtl/csr/csr.f
dv/sva/sk_csr_sva.sv
dv/unit/csr/tb_csr.sv
