[tasks]
age
word
store
place
cover

[options]
~cover: mode prove
~cover: depth 1
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
age: read_slang -D SK_FORMAL_AGE --top sk_irm_post_formal -f files.f
word: read_slang -D SK_FORMAL_WORD --top sk_irm_post_formal -f files.f
store: read_slang -D SK_FORMAL_STORE --top sk_irm_post_formal -f files.f
place: read_slang -D SK_FORMAL_PLACE --top sk_irm_post_formal -f files.f
cover: read_slang -D SK_FORMAL_COVER --top sk_irm_post_formal -f files.f
prep -top sk_irm_post_formal
memory_map
opt -fast

[file files.f]
sk_fifo.v
sk_rr_arb.v
sk_irm_post_buffer.v
sk_irm_post_engine.v
sk_irm_post.v
sk_irm_post_formal.sv

[files]
rtl/irm/sk_irm_defs.vh
rtl/lib/sk_fifo.v
rtl/lib/sk_rr_arb.v
rtl/irm/sk_irm_post_buffer.v
rtl/irm/sk_irm_post_engine.v
rtl/irm/sk_irm_post.v
dv/formal/sk_irm_post_formal.sv
