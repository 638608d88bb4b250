+incdir+rtl/include
-f rtl/common/common.f
-f rtl/reg/reg.f
-f rtl/cmd/cmd.f
-f rtl/dma/dma.f
-f rtl/spm/spm.f
-f rtl/mx/mx.f
-f rtl/vec/vec.f
-f rtl/smp/smp.f
-f rtl/dcache/dcache.f
-f rtl/tile/tile.f
-f rtl/wr/wr.f
rtl/top/bw_top.v
