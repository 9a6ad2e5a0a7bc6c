rtl/csr/rtm_csr_sva.sv
formal/csr/rtm_csr_queue_sva.sv
