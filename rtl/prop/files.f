rtl/prop/rtm_prop.v
