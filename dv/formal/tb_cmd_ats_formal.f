+incdir+rtl
rtl/cmd/sk_cmd_ats.v
dv/formal/sk_cmd_ats_sva.sv
dv/formal/tb_cmd_ats_formal.sv
