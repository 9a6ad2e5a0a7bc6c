rtl/csr/rtm_csr_sva.sv
rtl/csr/rtm_csr_page_sva.sv
formal/csr/rtm_csr_queue_sva.sv
