rtl/spad/rtm_spad_sva.sv
