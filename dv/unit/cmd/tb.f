+incdir+rtl
-f rtl/lib/lib.f
-f rtl/cmd/cmd.f
dv/sva/sk_cmd_sva.sv
dv/sva/sk_cmd_ats_tracker_sva.sv
dv/unit/cmd/tb_cmd.sv
