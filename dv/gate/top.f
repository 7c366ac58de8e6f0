+incdir+rtl
+incdir+dv/top
-f dv/gate/gate.f
dv/top/sk_ref_pkg.sv
dv/top/sk_tables_pkg.sv
dv/top/sk_tb_pkg.sv
dv/top/sk_tb_mem.sv
dv/top/sk_tb_rc.sv
dv/top/sk_harness.sv
dv/top/sk_tb_apb.sv
dv/top/tb_top.sv
