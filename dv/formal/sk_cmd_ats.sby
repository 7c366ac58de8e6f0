[tasks]
ownership
wait
quarantine
quarantine_cycles
reach

# k-induction for any ATS_TIMEOUT held constant. The watched tracker and ITag
# are free inputs held constant, so the proof covers every one of them.
# quarantine shows that a quarantine lasts its ticks, which come every eighth
# of a period, and that those ticks make more than 4T and at most 4.125T + 29
# cycles. quarantine_cycles checks those bounds directly in cycles, for
# timeouts up to 4095 only. reach shows a timeout, an expiry and a dropped
# late completion from reset with ATS_TIMEOUT up to 2.
[options]
~reach: mode prove
~reach: depth 2
reach: mode cover
reach: depth 24

[engines]
smtbmc bitwuzla

[script]
ownership: read_slang -D SK_FORMAL_OWNERSHIP --top sk_cmd_ats_formal sk_cmd_ats.v sk_cmd_ats_formal.sv
wait: read_slang -D SK_FORMAL_WAIT --top sk_cmd_ats_formal sk_cmd_ats.v sk_cmd_ats_formal.sv
quarantine: read_slang -D SK_FORMAL_QUARANTINE --top sk_cmd_ats_formal sk_cmd_ats.v sk_cmd_ats_formal.sv
quarantine_cycles: read_slang -D SK_FORMAL_QUARANTINE_CYCLES --top sk_cmd_ats_formal sk_cmd_ats.v sk_cmd_ats_formal.sv
reach: read_slang -D SK_FORMAL_COVER --top sk_cmd_ats_formal sk_cmd_ats.v sk_cmd_ats_formal.sv
prep -top sk_cmd_ats_formal
memory_map
opt -fast

[files]
rtl/sk_defs.vh
rtl/cmd/sk_cmd_ats.v
dv/formal/sk_cmd_ats_formal.sv
