rtl/common/rtm_stream_sva.sv
-f rtl/csr/sva.f
-f rtl/seq/sva.f
-f rtl/dma/sva.f
-f rtl/spad/sva.f
-f rtl/pyr/sva.f
-f rtl/warp/sva.f
-f rtl/grad/sva.f
-f rtl/iter/sva.f
-f rtl/prop/sva.f
-f rtl/post/sva.f
formal/fifo/rtm_fifo_sva.sv
formal/pack/rtm_pack_sva.sv
formal/pack/rtm_unpack_sva.sv
formal/iter_stage/rtm_iter_stage_order_sva.sv
formal/dma/rtm_dma_resp_sva.sv
formal/dma/rtm_dma_path_sva.sv
