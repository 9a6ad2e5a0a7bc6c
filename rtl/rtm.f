+incdir+rtl
rtl/common/rtm_fifo.v
rtl/common/rtm_ram_1p.v
rtl/common/rtm_ram_1r1w.v
rtl/common/rtm_pack.v
rtl/common/rtm_unpack.v
rtl/common/rtm_stream_mux.v
rtl/common/rtm_stream_demux.v
-f rtl/csr/files.f
-f rtl/seq/files.f
-f rtl/dma/files.f
-f rtl/spad/files.f
-f rtl/pyr/files.f
-f rtl/warp/files.f
-f rtl/grad/files.f
-f rtl/iter/files.f
-f rtl/prop/files.f
-f rtl/post/files.f
rtl/rtm_top.v
