rtl/pyr/rtm_pyr_sva.sv
