+incdir+rtl
rtl/pri_pkg.sv
rtl/pri_dma_pkg.sv
rtl/pri_fifo.sv
rtl/pri_dma_unpack.sv
rtl/pri_dma_read.sv
rtl/pri_dma_pack.sv
rtl/pri_dma_write.sv
rtl/pri_dma.sv
