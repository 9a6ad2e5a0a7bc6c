rtl/csr/rtm_csr.v
