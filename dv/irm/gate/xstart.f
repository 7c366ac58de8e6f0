-f dv/gate/gate.f
+incdir+rtl/irm
dv/irm/gate/tb_irm_xstart.sv
