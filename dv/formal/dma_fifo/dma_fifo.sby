[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -G Width=2 rkb_pkg.sv rkb_ram_1r1w.sv rkb_dma_fifo.sv rkb_formal_dma_fifo.sv --top rkb_formal_dma_fifo
prep -top rkb_formal_dma_fifo

[files]
../../../rtl/common/rkb_assert.svh
../../../rtl/common/rkb_pkg.sv
../../../rtl/common/rkb_ram_1r1w.sv
../../../rtl/dma/rkb_dma_fifo.sv
rkb_formal_dma_fifo.sv
