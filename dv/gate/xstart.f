+incdir+rtl
-f dv/gate/gate.f
dv/gate/tb_xstart.sv
