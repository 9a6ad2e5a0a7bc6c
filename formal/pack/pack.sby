[tasks]
prove pack
bmc_wide pack
cover pack
two_prove two
two_prove8 two
two_wide two
two_cover two

[options]
prove: mode prove
bmc_wide: mode bmc
bmc_wide: depth 16
cover: mode cover
cover: depth 24
two_prove: mode prove
two_prove8: mode prove
two_wide: mode bmc
two_wide: depth 16
two_cover: mode cover
two_cover: depth 24

[engines]
prove: abc pdr
bmc_wide: abc bmc3
cover: smtbmc yices
two_prove: abc pdr
two_prove8: abc pdr
two_wide: abc bmc3
two_cover: smtbmc yices

[script]
read -formal rtm_pack.v
read -formal rtm_unpack.v
pack: read -formal rtm_pack_fv.sv
two: read -formal rtm_unpack_two_fv.sv
prove: chparam -set PIX_W 8 -set BEAT_W 32 rtm_pack_fv
two_prove8: chparam -set PIX_W 4 -set BEAT_W 32 rtm_unpack_two_fv
two_wide: chparam -set PIX_W 64 -set BEAT_W 256 rtm_unpack_two_fv
pack: prep -top rtm_pack_fv
two: prep -top rtm_unpack_two_fv

[files]
rtl/common/rtm_pack.v
rtl/common/rtm_unpack.v
formal/pack/rtm_pack_fv.sv
formal/pack/rtm_unpack_two_fv.sv
