rtl/csr/sk_csr.v
