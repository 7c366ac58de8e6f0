[tasks]
slots4
slots32
cover

# four slots, then the full 32. The invariants make the properties
# 1-inductive, and both proofs also check that no combinational path runs
# from s_msi_valid to s_msi_ready. The covers show every slot taken,
# replays, re-lookups, kills and flips with four slots.
[options]
~cover: mode prove
~cover: depth 2
cover: mode cover
cover: depth 20

[engines]
smtbmc yices

[script]
slots4: read_slang -D IRM_SLOTS=4 -D IRM_SLOT_W=2 --top sk_irm_msi_formal -f files.f
slots32: read_slang --top sk_irm_msi_formal -f files.f
cover: read_slang -D IRM_SLOTS=4 -D IRM_SLOT_W=2 -D SK_FORMAL_COVER --top sk_irm_msi_formal -f files.f
prep -top sk_irm_msi_formal
~cover: flatten
~cover: select -assert-none w:s_msi_valid %co*:-$dff,$sdff,$dffe,$sdffe,$sdffce,$adff,$adffe,$ff w:s_msi_ready %i
memory_map
opt -fast

[file files.f]
sk_rr_arb.v
sk_onehot_index.v
sk_irm_msi_decode.v
sk_irm_msi_slots.v
sk_irm_msi_contain.v
sk_irm_msi.v
sk_irm_msi_formal.sv

[files]
rtl/irm/sk_irm_defs.vh
rtl/lib/sk_rr_arb.v
rtl/lib/sk_onehot_index.v
rtl/irm/sk_irm_msi_decode.v
rtl/irm/sk_irm_msi_slots.v
rtl/irm/sk_irm_msi_contain.v
rtl/irm/sk_irm_msi.v
dv/formal/sk_irm_msi_formal.sv
