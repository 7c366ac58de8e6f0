+incdir+rtl
-f rtl/lib/lib.f
-f rtl/tlb/tlb.f
dv/sva/sk_tlb_sva.sv
dv/unit/tlb/tb_tlb.sv
