+incdir+rtl
-f rtl/lib/lib.f
-f rtl/evt/evt.f
dv/sva/sk_evt_sva.sv
dv/unit/evt/tb_evt.sv
