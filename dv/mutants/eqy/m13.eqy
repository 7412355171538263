# run from the repository root: eqy -f -j 4 -d build/eqy/m13 dv/mutants/eqy/m13.eqy
# submodules are the same source on both sides and stay black boxes

[gold]
read_verilog -lib dv/mutants/eqy/ram_macros.v
read_slang -D FORMAL --keep-hierarchy +incdir+rtl/common rtl/common/rkb_pkg.sv rtl/common/rkb_ram_sp.sv rtl/common/rkb_sync.sv rtl/control/rkb_event_table.sv rtl/control/rkb_trigger.sv rtl/control/rkb_rx_timeline.sv rtl/control/rkb_event_seq.sv --top rkb_event_seq
blackbox rkb_event_table* rkb_rx_timeline* rkb_trigger*
prep -top rkb_event_seq

[gate]
!mkdir -p build/eqy/m13-gate && sed "s/^    swap = 1'b0;$/    swap = 1'b1;/" rtl/control/rkb_event_seq.sv > build/eqy/m13-gate/rkb_event_seq.sv
!test "$(diff rtl/control/rkb_event_seq.sv build/eqy/m13-gate/rkb_event_seq.sv | grep -c '^>')" -eq 1
read_verilog -lib dv/mutants/eqy/ram_macros.v
read_slang -D FORMAL --keep-hierarchy +incdir+rtl/common rtl/common/rkb_pkg.sv rtl/common/rkb_ram_sp.sv rtl/common/rkb_sync.sv rtl/control/rkb_event_table.sv rtl/control/rkb_trigger.sv rtl/control/rkb_rx_timeline.sv build/eqy/m13-gate/rkb_event_seq.sv --top rkb_event_seq
blackbox rkb_event_table* rkb_rx_timeline* rkb_trigger*
prep -top rkb_event_seq

[strategy sat]
use sat
depth 5
