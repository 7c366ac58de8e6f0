+incdir+rtl/irm
rtl/irm/sk_irm_log_irq.v
rtl/irm/sk_irm_log.v
dv/formal/sk_irm_log_account_sva.sv
dv/formal/tb_irm_log_formal.sv
