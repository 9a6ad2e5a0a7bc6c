rtl/warp/rtm_warp_sva.sv
rtl/warp/rtm_warp_cache_sva.sv
rtl/warp/rtm_warp_up_sva.sv
