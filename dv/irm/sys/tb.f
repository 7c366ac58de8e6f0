+incdir+rtl/irm
-f rtl/irm/sk_irm.f
dv/sva/sk_irm_msi_sva.sv
dv/sva/sk_irm_cache_sva.sv
dv/sva/sk_irm_post_sva.sv
dv/sva/sk_irm_cmd_sva.sv
dv/sva/sk_irm_log_sva.sv
dv/sva/sk_irm_csr_sva.sv
dv/sva/sk_irm_drain_sva.sv
+incdir+dv/irm/top
dv/irm/top/sk_irm_tb_pkg.sv
dv/irm/top/sk_irm_ref_pkg.sv
dv/irm/top/sk_irm_tb_mem.sv
dv/irm/top/sk_irm_tb_apb.sv
dv/irm/top/sk_irm_tb_cpu.sv
dv/irm/top/sk_irm_tb_sink.sv
dv/irm/top/sk_irm_tb_msi.sv
dv/irm/top/sk_irm_harness.sv
+incdir+dv/irm/sys
dv/irm/sys/tb_irm_sys.sv
