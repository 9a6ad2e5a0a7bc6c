rtl/spad/rtm_spad_arb.v
rtl/spad/rtm_spad_bank.v
rtl/spad/rtm_spad.v
