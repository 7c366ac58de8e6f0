-f dv/gate/gate.f
+incdir+rtl/irm
+incdir+dv/irm/top
dv/irm/top/sk_irm_tb_pkg.sv
dv/irm/top/sk_irm_ref_pkg.sv
dv/irm/top/sk_irm_tb_mem.sv
dv/irm/top/sk_irm_tb_apb.sv
dv/irm/top/sk_irm_tb_cpu.sv
dv/irm/top/sk_irm_tb_sink.sv
dv/irm/top/sk_irm_tb_msi.sv
dv/irm/top/sk_irm_harness.sv
dv/irm/top/tb_irm_top.sv
