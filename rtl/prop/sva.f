rtl/prop/rtm_prop_sva.sv
