dv/sva/sk_req_sva.sv
dv/sva/sk_ctx_sva.sv
dv/sva/sk_tlb_sva.sv
dv/sva/sk_ptw_sva.sv
dv/sva/sk_cmd_sva.sv
dv/sva/sk_evt_sva.sv
dv/sva/sk_csr_sva.sv
dv/sva/sk_cmd_ats_tracker_sva.sv
