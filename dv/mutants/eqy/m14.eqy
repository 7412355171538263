# run from the repository root: eqy -f -j 4 -d build/eqy/m14 dv/mutants/eqy/m14.eqy
# submodules are the same source on both sides and stay black boxes
# land_last_q and the two flags that gate its use stay unmatched, so the
# partition that reads them is proved by induction over their own state

[gold]
read_verilog -lib dv/mutants/eqy/ram_macros.v
read_slang -D FORMAL --keep-hierarchy +incdir+rtl/common rtl/common/rkb_pkg.sv rtl/common/rkb_ram_sp.sv rtl/common/rkb_ram_1r1w.sv rtl/dma/rkb_dma_fifo.sv rtl/dma/rkb_dma_transpose.sv rtl/dma/rkb_ring_alloc.sv rtl/dma/rkb_axi_writer.sv rtl/dma/rkb_out_dma.sv --top rkb_out_dma
blackbox rkb_dma_fifo* rkb_dma_transpose* rkb_ring_alloc* rkb_axi_writer*
prep -top rkb_out_dma

[gate]
!mkdir -p build/eqy/m14-gate && sed "s/^      land_last_q     <= 1'b0;$/      land_last_q     <= 1'b1;/" rtl/dma/rkb_out_dma.sv > build/eqy/m14-gate/rkb_out_dma.sv
!test "$(diff rtl/dma/rkb_out_dma.sv build/eqy/m14-gate/rkb_out_dma.sv | grep -c '^>')" -eq 1
read_verilog -lib dv/mutants/eqy/ram_macros.v
read_slang -D FORMAL --keep-hierarchy +incdir+rtl/common rtl/common/rkb_pkg.sv rtl/common/rkb_ram_sp.sv rtl/common/rkb_ram_1r1w.sv rtl/dma/rkb_dma_fifo.sv rtl/dma/rkb_dma_transpose.sv rtl/dma/rkb_ring_alloc.sv rtl/dma/rkb_axi_writer.sv build/eqy/m14-gate/rkb_out_dma.sv --top rkb_out_dma
blackbox rkb_dma_fifo* rkb_dma_transpose* rkb_ring_alloc* rkb_axi_writer*
prep -top rkb_out_dma

[match rkb_out_dma]
gold-nomatch land_last_q
gold-nomatch land_done_q
gold-nomatch land_valid_q

[strategy sat]
use sat
depth 5
