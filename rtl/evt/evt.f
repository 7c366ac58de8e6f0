rtl/evt/sk_evt.v
