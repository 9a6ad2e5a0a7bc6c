+incdir+formal/iter_hold
rtl/iter/rtm_iter_stage_sva.sv
rtl/iter/rtm_iter_sva.sv
rtl/iter/rtm_iter_tail_sva.sv
formal/iter_chain/rtm_iter_chain_sva.sv
formal/iter_hold/rtm_iter_hold_sva.sv
