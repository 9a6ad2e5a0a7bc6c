rtl/post/rtm_post_sva.sv
