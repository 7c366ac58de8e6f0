rtl/lib/sk_ram_sp.v
rtl/lib/sk_ram_sp_model.v
rtl/lib/sk_fifo.v
rtl/lib/sk_rr_arb.v
rtl/lib/sk_onehot_index.v
rtl/lib/sk_lowest_one.v
