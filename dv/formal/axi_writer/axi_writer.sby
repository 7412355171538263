[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -G DataW=2 -G AddrW=2 rkb_pkg.sv rkb_axi_writer.sv rkb_formal_axi_writer.sv --top rkb_formal_axi_writer
prep -top rkb_formal_axi_writer

[files]
../../../rtl/common/rkb_assert.svh
../../../rtl/common/rkb_pkg.sv
../../../rtl/dma/rkb_axi_writer.sv
rkb_formal_axi_writer.sv
