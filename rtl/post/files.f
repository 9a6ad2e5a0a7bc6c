rtl/post/rtm_post_median.v
rtl/post/rtm_post_conf.v
rtl/post/rtm_post.v
