rtl/evt/sk_evt_queue.v
rtl/evt/sk_evt_irq.v
rtl/evt/sk_evt.v
