[tasks]
prove arb
cover arb
resp
resp_cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16
resp: mode prove
resp_cover: mode cover
resp_cover: depth 8

[engines]
prove: abc pdr
cover: smtbmc yices
resp: abc pdr
resp_cover: smtbmc yices

[script]
arb: read -formal rtm_spad_arb.v
arb: read -formal rtm_spad_arb_fv.sv
arb: prep -top rtm_spad_arb_fv
resp: read_slang -I rtl rtl/common/rtm_ram_1p.v -f rtl/spad/files.f rtm_spad_fv.sv --top rtm_spad_fv
resp_cover: read_slang -I rtl rtl/common/rtm_ram_1p.v -f rtl/spad/files.f rtm_spad_fv.sv --top rtm_spad_fv
resp: prep -top rtm_spad_fv
resp_cover: prep -top rtm_spad_fv

[files]
rtl
rtl/spad/rtm_spad_arb.v
formal/spad/rtm_spad_arb_fv.sv
formal/spad/rtm_spad_fv.sv
