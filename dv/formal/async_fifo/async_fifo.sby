[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang -D FORMAL -G AddrW=1 -G Width=1 rkb_sync.sv rkb_reset_sync.sv rkb_async_fifo.sv rkb_formal_async_fifo.sv
prep -top rkb_formal_async_fifo

[files]
../../../rtl/common/rkb_assert.svh
../../../rtl/common/rkb_sync.sv
../../../rtl/common/rkb_reset_sync.sv
../../../rtl/common/rkb_async_fifo.sv
rkb_formal_async_fifo.sv
