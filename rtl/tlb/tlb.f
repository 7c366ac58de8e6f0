rtl/tlb/sk_tlb.v
