[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL rkb_pkg.sv rkb_ring_alloc.sv rkb_formal_ring_alloc.sv --top rkb_formal_ring_alloc
prep -top rkb_formal_ring_alloc

[files]
../../../rtl/common/rkb_assert.svh
../../../rtl/common/rkb_pkg.sv
../../../rtl/dma/rkb_ring_alloc.sv
rkb_formal_ring_alloc.sv
