rtl/cmd/sk_cmd.v
