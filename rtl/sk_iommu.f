+incdir+rtl
-f rtl/lib/lib.f
-f rtl/req/req.f
-f rtl/ctx/ctx.f
-f rtl/tlb/tlb.f
-f rtl/ptw/ptw.f
-f rtl/cmd/cmd.f
-f rtl/evt/evt.f
-f rtl/csr/csr.f
rtl/sk_iommu.v
