rtl/ptw/sk_ptw.v
