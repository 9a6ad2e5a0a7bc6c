rtl/spad/rtm_spad_slots.v
rtl/spad/rtm_spad_order.v
rtl/spad/rtm_spad_bank.v
rtl/spad/rtm_spad.v
