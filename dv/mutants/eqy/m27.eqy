# run from the repository root: eqy -f -j 4 -d build/eqy/m27 dv/mutants/eqy/m27.eqy
# the extra pass of the reset loop writes conv_result_q[NumConv], which is past
# the end of the array, so it writes nothing

[gold]
read_slang -D FORMAL +incdir+rtl/common rtl/common/rkb_pkg.sv rtl/apod/rkb_apod_pkg.sv rtl/apod/rkb_apod_prep.sv --top rkb_apod_prep
prep -top rkb_apod_prep

[gate]
!mkdir -p build/eqy/m27-gate && sed "s/^      for (int i = 0; i < NumConv; i++) begin$/      for (int i = 0; i <= NumConv; i++) begin/" rtl/apod/rkb_apod_prep.sv > build/eqy/m27-gate/rkb_apod_prep.sv
!test "$(diff rtl/apod/rkb_apod_prep.sv build/eqy/m27-gate/rkb_apod_prep.sv | grep -c '^>')" -eq 1
read_slang -D FORMAL +incdir+rtl/common rtl/common/rkb_pkg.sv rtl/apod/rkb_apod_pkg.sv build/eqy/m27-gate/rkb_apod_prep.sv --top rkb_apod_prep
prep -top rkb_apod_prep

# slang drops the write past the end of the array, so gold and gate elaborate to the
# same netlist and every register is matched. Each partition is then the logic between
# matched registers, which one step of induction proves. Signals are merged by their
# first letter because a rule must name at least two signals, and the bits of a wide
# register share most of their logic. Depth 5 is kept for any partition that one step
# does not prove.
[partition *]
merge a*
merge b*
merge c*
merge e*
merge i*
merge o*
merge p*
merge s*

[strategy sat_step]
use sat
depth 1

[strategy sat]
use sat
depth 5
