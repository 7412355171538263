[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --blackboxed-module rkb_axi_writer --blackboxed-module rkb_ram_1r1w --blackboxed-module rkb_dma_transpose ram_macros.v rkb_pkg.sv rkb_line_roles.sv rkb_dma_pkg.sv rkb_ram_1r1w.sv rkb_ring_alloc.sv rkb_dma_fifo.sv rkb_dma_transpose.sv rkb_dma_fill.sv rkb_dma_drain.sv rkb_axi_writer.sv rkb_dma_firing.sv rkb_dma_drops.sv rkb_out_dma.sv rkb_formal_dma_ring.sv --top rkb_formal_dma_ring
cutpoint -blackbox
prep -top rkb_formal_dma_ring

[files]
../../../rtl/common/rkb_assert.svh
../../../rtl/common/rkb_pkg.sv
../../../rtl/compound/rkb_line_roles.sv
../../../rtl/common/rkb_ram_1r1w.sv
../../../dv/mutants/eqy/ram_macros.v
../../../rtl/dma/rkb_dma_pkg.sv
../../../rtl/dma/rkb_ring_alloc.sv
../../../rtl/dma/rkb_dma_fifo.sv
../../../rtl/dma/rkb_dma_transpose.sv
../../../rtl/dma/rkb_dma_fill.sv
../../../rtl/dma/rkb_dma_drain.sv
../../../rtl/dma/rkb_axi_writer.sv
../../../rtl/dma/rkb_dma_firing.sv
../../../rtl/dma/rkb_dma_drops.sv
../../../rtl/dma/rkb_out_dma.sv
rkb_formal_dma_ring.sv
