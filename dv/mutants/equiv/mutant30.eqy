[gold]
read_verilog -I . gold/sk_evt_queue.v
prep -top sk_evt_queue
memory -nomap

[gate]
read_verilog -I . gate/sk_evt_queue.v
prep -top sk_evt_queue
memory -nomap

[strategy induct]
use sat
depth 5
