# run from the repository root: eqy -f -j 4 -d build/eqy/m14 dv/mutants/eqy/m14.eqy
# the transpose store is the same source on both sides and stays a black box
# land_last_q and the two flags that gate its use stay unmatched, so the
# partition that reads them is proved by induction over their own state

[gold]
read_slang -D FORMAL --keep-hierarchy +incdir+rtl/common rtl/common/rkb_pkg.sv rtl/dma/rkb_dma_pkg.sv rtl/dma/rkb_dma_transpose.sv rtl/dma/rkb_dma_fill.sv --top rkb_dma_fill
blackbox rkb_dma_transpose*
prep -top rkb_dma_fill

[gate]
!mkdir -p build/eqy/m14-gate && sed "s/^      land_last_q     <= 1'b0;$/      land_last_q     <= 1'b1;/" rtl/dma/rkb_dma_fill.sv > build/eqy/m14-gate/rkb_dma_fill.sv
!test "$(diff rtl/dma/rkb_dma_fill.sv build/eqy/m14-gate/rkb_dma_fill.sv | grep -c '^>')" -eq 1
read_slang -D FORMAL --keep-hierarchy +incdir+rtl/common rtl/common/rkb_pkg.sv rtl/dma/rkb_dma_pkg.sv rtl/dma/rkb_dma_transpose.sv build/eqy/m14-gate/rkb_dma_fill.sv --top rkb_dma_fill
blackbox rkb_dma_transpose*
prep -top rkb_dma_fill

[match rkb_dma_fill]
gold-nomatch land_last_q
gold-nomatch land_done_q
gold-nomatch land_valid_q

[strategy sat]
use sat
depth 5
