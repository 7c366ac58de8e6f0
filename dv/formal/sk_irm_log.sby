[tasks]
stages
entries
running
tail
total
reach

# The accounting is split so that each proof stays small. stages, entries,
# running and tail are 1-inductive with the writer invariants. total takes
# what they proved at one cycle and adds it up, so it needs no induction.
# Counters are 16 bits and wrap, which hides no error because no cycle moves a
# count by 1024 or more. reach shows merged records written, a full queue,
# queue drops, error drops and a tail that wraps, from reset.
[options]
~reach: mode prove
~total: depth 2
total: depth 1
reach: mode cover
reach: depth 24

[engines]
smtbmc bitwuzla

[script]
stages: read_slang -D SK_FORMAL_STAGES --top sk_irm_log_formal -f files.f
entries: read_slang -D SK_FORMAL_ENTRIES --top sk_irm_log_formal -f files.f
running: read_slang -D SK_FORMAL_RUNNING --top sk_irm_log_formal -f files.f
tail: read_slang -D SK_FORMAL_TAIL --top sk_irm_log_formal -f files.f
total: read_slang -D SK_FORMAL_TOTAL --top sk_irm_log_formal -f files.f
reach: read_slang -D SK_FORMAL_COVER --top sk_irm_log_formal -f files.f
prep -top sk_irm_log_formal
memory_map
opt -fast

[file files.f]
sk_irm_log_irq.v
sk_irm_log.v
sk_irm_log_formal.sv

[files]
rtl/irm/sk_irm_defs.vh
rtl/irm/sk_irm_log_irq.v
rtl/irm/sk_irm_log.v
dv/formal/sk_irm_log_formal.sv
