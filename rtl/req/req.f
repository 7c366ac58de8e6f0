rtl/req/sk_req_encode.v
rtl/req/sk_req_mux.v
rtl/req/sk_req_age.v
rtl/req/sk_req_oldest.v
rtl/req/sk_req_result.v
rtl/req/sk_req_check.v
rtl/req/sk_req_slot.v
rtl/req/sk_req_walker.v
rtl/req/sk_req_table.v
rtl/req/sk_req_entry.v
rtl/req/sk_req_pipe.v
rtl/req/sk_req_rsp.v
rtl/req/sk_req_event.v
rtl/req/sk_req_cbuf.v
rtl/req/sk_req_epoch.v
rtl/req/sk_req.v
