[tasks]
age
word
store
alone
place
cover

# all 1-inductive at full size, 16 engines and 16 buffer entries. age proves
# that an engine takes exactly one entry, which word, store, alone and place
# take as given, and place also takes alone's invariants. cover shows merges
# into an engine with its store waiting, entries held back and a word taken
# again after its posting ended.
[options]
~cover: mode prove
~cover: depth 1
cover: mode cover
cover: depth 10

[engines]
~cover: smtbmc bitwuzla
cover: smtbmc yices

[script]
age: read_slang -D SK_FORMAL_AGE --top sk_irm_post_formal -f files.f
word: read_slang -D SK_FORMAL_WORD --top sk_irm_post_formal -f files.f
store: read_slang -D SK_FORMAL_STORE --top sk_irm_post_formal -f files.f
alone: read_slang -D SK_FORMAL_ALONE --top sk_irm_post_formal -f files.f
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
