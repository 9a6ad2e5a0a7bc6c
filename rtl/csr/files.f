rtl/csr/rtm_csr_page.v
rtl/csr/rtm_csr.v
