rtl/warp/rtm_warp_up.v
rtl/warp/rtm_warp_cache.v
rtl/warp/rtm_warp_sample.v
rtl/warp/rtm_warp.v
