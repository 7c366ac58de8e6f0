rtl/csr/sk_csr_skid.v
rtl/csr/sk_csr_credit.v
rtl/csr/sk_csr_open.v
rtl/csr/sk_csr_burst.v
rtl/csr/sk_csr_rr.v
rtl/csr/sk_csr_regs.v
rtl/csr/sk_csr_axi.v
rtl/csr/sk_csr.v
