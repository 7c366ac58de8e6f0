+incdir+rtl
-f rtl/sk_iommu.f
-f dv/sva/sva.f
dv/sva/sk_ptw_walk_sva.sv
dv/sva/sk_req_order_sva.sv
+incdir+dv/top
dv/top/sk_ref_pkg.sv
dv/top/sk_tables_pkg.sv
dv/top/sk_tb_pkg.sv
dv/top/sk_tb_mem.sv
dv/top/sk_tb_rc.sv
dv/top/sk_harness.sv
dv/top/sk_tb_apb.sv
+incdir+dv/race
dv/race/tb_race.sv
