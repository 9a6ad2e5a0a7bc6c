rtl/common/rtm_stream_sva.sv
-f rtl/csr/sva.f
-f rtl/seq/sva.f
-f rtl/dma/sva.f
-f rtl/pyr/sva.f
-f rtl/warp/sva.f
-f rtl/grad/sva.f
-f rtl/iter/sva.f
-f rtl/prop/sva.f
-f rtl/post/sva.f
