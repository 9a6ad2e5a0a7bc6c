rtl/pyr/rtm_pyr_pair.v
rtl/pyr/rtm_pyr_mul.v
rtl/pyr/rtm_pyr_level.v
rtl/pyr/rtm_pyr.v
