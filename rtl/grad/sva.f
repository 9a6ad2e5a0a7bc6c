rtl/grad/rtm_grad_sva.sv
