+incdir+rtl/common
rtl/common/rkb_pkg.sv
rtl/common/rkb_tables_pkg.sv
rtl/common/rkb_sync.sv
rtl/common/rkb_reset_sync.sv
rtl/common/rkb_ram_sp.sv
rtl/common/rkb_ram_1r1w.sv
rtl/common/rkb_async_fifo.sv
rtl/common/rkb_sqrt_pipe.sv
rtl/common/rkb_div_pipe.sv
-f rtl/ingress/ingress.f
-f rtl/demod/demod.f
-f rtl/buffer/buffer.f
-f rtl/delay/delay.f
-f rtl/apod/apod.f
-f rtl/transmit/transmit.f
-f rtl/lane/lane.f
-f rtl/summation/summation.f
-f rtl/compound/compound.f
-f rtl/dma/dma.f
-f rtl/control/control.f
rtl/rkb_top.sv
