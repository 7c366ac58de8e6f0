[tasks]
ownership
timers

# bounded to 10 cycles from reset: induction does not finish, because showing
# that a free itag always exists is a pigeonhole argument (8 trackers, 32
# itags), so the itag wrap past quarantined trackers is left to the simulation
# of the same properties
[options]
mode bmc
depth 10

[engines]
smtbmc boolector

[script]
ownership: read_slang -D SK_FORMAL_OWNERSHIP --top sk_cmd_ats_formal sk_cmd_ats.v sk_cmd_ats_formal.sv
timers: read_slang -D SK_FORMAL_TIMERS --top sk_cmd_ats_formal sk_cmd_ats.v sk_cmd_ats_formal.sv
prep -top sk_cmd_ats_formal

[files]
rtl/sk_defs.vh
rtl/cmd/sk_cmd_ats.v
dv/formal/sk_cmd_ats_formal.sv
