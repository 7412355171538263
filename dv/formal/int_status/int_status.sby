[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL rkb_pkg.sv rkb_regfile.sv rkb_formal_int_status.sv --top rkb_formal_int_status
prep -top rkb_formal_int_status

[files]
../../../rtl/common/rkb_assert.svh
../../../rtl/common/rkb_pkg.sv
../../../rtl/control/rkb_regfile.sv
rkb_formal_int_status.sv
