rtl/dma/rkb_dma_pkg.sv
rtl/dma/rkb_dma_fifo.sv
rtl/dma/rkb_dma_transpose.sv
rtl/dma/rkb_ring_alloc.sv
rtl/dma/rkb_axi_writer.sv
rtl/dma/rkb_dma_fill.sv
rtl/dma/rkb_dma_drain.sv
rtl/dma/rkb_dma_firing.sv
rtl/dma/rkb_dma_drops.sv
rtl/dma/rkb_out_dma.sv
