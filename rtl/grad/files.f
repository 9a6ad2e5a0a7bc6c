rtl/grad/rtm_grad_seed.v
rtl/grad/rtm_grad_mul.v
rtl/grad/rtm_grad_recip.v
rtl/grad/rtm_grad.v
