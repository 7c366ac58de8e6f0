+incdir+rtl
-f rtl/lib/lib.f
-f rtl/ptw/ptw.f
dv/sva/sk_ptw_sva.sv
dv/sva/sk_ptw_walk_sva.sv
dv/unit/ptw/tb_ptw_pkg.sv
dv/unit/ptw/tb_ptw_mem.sv
dv/unit/ptw/tb_ptw.sv
