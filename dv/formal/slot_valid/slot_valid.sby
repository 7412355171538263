[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -G Slots=4 -G Hold=3 rkb_pkg.sv rkb_slot_valid.sv rkb_formal_slot_valid.sv --top rkb_formal_slot_valid
prep -top rkb_formal_slot_valid

[files]
../../../rtl/common/rkb_assert.svh
../../../rtl/common/rkb_pkg.sv
../../../rtl/compound/rkb_slot_valid.sv
rkb_formal_slot_valid.sv
