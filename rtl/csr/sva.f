rtl/csr/rtm_csr_sva.sv
