+incdir+rtl
-f rtl/lib/lib.f
dv/unit/lib/tb_lib.sv
