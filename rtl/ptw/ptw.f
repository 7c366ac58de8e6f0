rtl/ptw/sk_ptw_walker.v
rtl/ptw/sk_ptw_wcache.v
rtl/ptw/sk_ptw_engine.v
rtl/ptw/sk_ptw_contain.v
rtl/ptw/sk_ptw.v
