rtl/cmd/sk_cmd_fetch.v
rtl/cmd/sk_cmd_exec.v
rtl/cmd/sk_cmd_ats.v
rtl/cmd/sk_cmd.v
