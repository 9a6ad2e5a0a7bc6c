[tasks]
prove order_small
cover order_small
prove_mid order_mid
prove_full order_full
cover_full order_full
resp
resp_cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 12
prove_mid: mode prove
prove_mid: depth 3
prove_full: mode prove
prove_full: depth 3
cover_full: mode cover
cover_full: depth 26
resp: mode prove
resp_cover: mode cover
resp_cover: depth 8

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices
prove_mid: smtbmc yices
prove_full: smtbmc yices
cover_full: smtbmc yices
resp: abc pdr
resp_cover: smtbmc yices

[script]
order_small: read_slang rtm_spad_slots.v rtm_spad_order.v rtm_spad_order_fv.sv --top rtm_spad_order_fv -G REQS=4 -G BANKS=2 -G BANK_W=1
order_mid: read_slang rtm_spad_slots.v rtm_spad_order.v rtm_spad_order_fv.sv --top rtm_spad_order_fv -G REQS=6 -G BANKS=4 -G BANK_W=2
order_full: read_slang rtm_spad_slots.v rtm_spad_order.v rtm_spad_order_fv.sv --top rtm_spad_order_fv
order_small: prep -top rtm_spad_order_fv
order_mid: prep -top rtm_spad_order_fv
order_full: prep -top rtm_spad_order_fv
resp: read_slang -I rtl rtl/common/rtm_ram_1p.v -f rtl/spad/files.f rtm_spad_fv.sv --top rtm_spad_fv
resp_cover: read_slang -I rtl rtl/common/rtm_ram_1p.v -f rtl/spad/files.f rtm_spad_fv.sv --top rtm_spad_fv
resp: prep -top rtm_spad_fv
resp_cover: prep -top rtm_spad_fv

[files]
rtl
rtl/spad/rtm_spad_slots.v
rtl/spad/rtm_spad_order.v
formal/spad/rtm_spad_order_fv.sv
formal/spad/rtm_spad_fv.sv
