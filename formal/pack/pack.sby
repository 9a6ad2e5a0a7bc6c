[tasks]
prove
bmc_wide
cover

[options]
prove: mode prove
bmc_wide: mode bmc
bmc_wide: depth 16
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
bmc_wide: abc bmc3
cover: smtbmc yices

[script]
read -formal rtm_pack.v
read -formal rtm_unpack.v
read -formal rtm_pack_fv.sv
prove: chparam -set PIX_W 8 -set BEAT_W 32 rtm_pack_fv
prep -top rtm_pack_fv

[files]
rtl/common/rtm_pack.v
rtl/common/rtm_unpack.v
formal/pack/rtm_pack_fv.sv
