rtl/iter/rtm_iter_stage.v
rtl/iter/rtm_iter_gdelay.v
rtl/iter/rtm_iter_chain.v
rtl/iter/rtm_iter_pair_fifo.v
rtl/iter/rtm_iter.v
