rtl/iter/rtm_iter_stage_sva.sv
rtl/iter/rtm_iter_sva.sv
