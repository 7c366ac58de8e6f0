rtl/tlb/sk_tlb_micro.v
rtl/tlb/sk_tlb_iotlb.v
rtl/tlb/sk_tlb_inv.v
rtl/tlb/sk_tlb.v
