+incdir+rtl/irm
rtl/lib/sk_rr_arb.v
rtl/lib/sk_onehot_index.v
rtl/irm/sk_irm_msi_decode.v
rtl/irm/sk_irm_msi_slots.v
rtl/irm/sk_irm_msi_contain.v
rtl/irm/sk_irm_msi.v
dv/formal/sk_irm_msi_slot_sva.sv
dv/formal/tb_irm_msi_formal.sv
