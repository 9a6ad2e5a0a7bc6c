[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read -formal rtm_spad_arb.v
read -formal rtm_spad_arb_fv.sv
prep -top rtm_spad_arb_fv

[files]
rtl/spad/rtm_spad_arb.v
formal/spad/rtm_spad_arb_fv.sv
