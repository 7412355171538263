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

# the outputs are flops and wiring, so their thousands of bit partitions are
# proved together
[partition *]
merge *_o

[strategy sat]
use sat
depth 5
