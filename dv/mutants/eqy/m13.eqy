# run from the repository root: eqy -f -j 4 -d build/eqy/m13 dv/mutants/eqy/m13.eqy

[gold]
read_slang -D FORMAL +incdir+rtl/common rtl/common/rkb_pkg.sv rtl/control/rkb_event_fsm.sv --top rkb_event_fsm
prep -top rkb_event_fsm

[gate]
!mkdir -p build/eqy/m13-gate && sed "s/^    swap = 1'b0;$/    swap = 1'b1;/" rtl/control/rkb_event_fsm.sv > build/eqy/m13-gate/rkb_event_fsm.sv
!test "$(diff rtl/control/rkb_event_fsm.sv build/eqy/m13-gate/rkb_event_fsm.sv | grep -c '^>')" -eq 1
read_slang -D FORMAL +incdir+rtl/common rtl/common/rkb_pkg.sv build/eqy/m13-gate/rkb_event_fsm.sv --top rkb_event_fsm
prep -top rkb_event_fsm

[strategy sat]
use sat
depth 5
