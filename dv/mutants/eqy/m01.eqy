# run from the repository root: eqy -f -j 4 -d build/eqy/m01 dv/mutants/eqy/m01.eqy
# the extra pass of the kill loop indexes bit NumDesc of vectors NumDesc bits
# wide, so its writes are dropped and its read is x, which does not take the if
# the units around the kill loop are the same source on both sides and stay black boxes
# its 503 bit partitions take about 40 minutes at -j 3 on a loaded machine

[gold]
read_slang -D FORMAL --keep-hierarchy +incdir+rtl/common rtl/common/rkb_pkg.sv rtl/dma/rkb_dma_pkg.sv dv/mutants/eqy/ram_macros.v rtl/common/rkb_ram_1r1w.sv rtl/dma/rkb_dma_fifo.sv rtl/dma/rkb_dma_transpose.sv rtl/dma/rkb_ring_alloc.sv rtl/dma/rkb_axi_writer.sv rtl/dma/rkb_dma_fill.sv rtl/dma/rkb_dma_drain.sv rtl/dma/rkb_dma_firing.sv rtl/dma/rkb_dma_drops.sv rtl/dma/rkb_out_dma.sv --top rkb_out_dma
blackbox rkb_ram_1r1w* rkb_dma_fifo* rkb_ring_alloc* rkb_axi_writer* rkb_dma_fill* rkb_dma_drain* rkb_dma_firing* rkb_dma_drops*
prep -top rkb_out_dma

[gate]
!mkdir -p build/eqy/m01-gate && sed "/^    kill_lines = '0;$/{n;s/^    for (int d = 0; d < NumDesc; d++) begin$/    for (int d = 0; d <= NumDesc; d++) begin/}" rtl/dma/rkb_out_dma.sv > build/eqy/m01-gate/rkb_out_dma.sv
!test "$(diff rtl/dma/rkb_out_dma.sv build/eqy/m01-gate/rkb_out_dma.sv | grep -c '^>')" -eq 1
read_slang -D FORMAL --keep-hierarchy +incdir+rtl/common rtl/common/rkb_pkg.sv rtl/dma/rkb_dma_pkg.sv dv/mutants/eqy/ram_macros.v rtl/common/rkb_ram_1r1w.sv rtl/dma/rkb_dma_fifo.sv rtl/dma/rkb_dma_transpose.sv rtl/dma/rkb_ring_alloc.sv rtl/dma/rkb_axi_writer.sv rtl/dma/rkb_dma_fill.sv rtl/dma/rkb_dma_drain.sv rtl/dma/rkb_dma_firing.sv rtl/dma/rkb_dma_drops.sv build/eqy/m01-gate/rkb_out_dma.sv --top rkb_out_dma
blackbox rkb_ram_1r1w* rkb_dma_fifo* rkb_ring_alloc* rkb_axi_writer* rkb_dma_fill* rkb_dma_drain* rkb_dma_firing* rkb_dma_drops*
prep -top rkb_out_dma

[strategy sat]
use sat
depth 5
