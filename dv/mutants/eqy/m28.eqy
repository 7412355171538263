# run from the repository root: eqy -f -j 2 -d build/eqy/m28 dv/mutants/eqy/m28.eqy
# the sequencer, its counters and the valid flags of the multiply-add stages stay
# unmatched, and their gold and gate copies agree only in states reachable from reset,
# so sim writes the reset state back as the initial value of every reset register and
# pdr proves the partitions that hold them

[gold]
read_slang -D FORMAL +incdir+rtl/common rtl/common/rkb_pkg.sv rtl/apod/rkb_apod_pkg.sv rtl/apod/rkb_apod_prep.sv --top rkb_apod_prep
prep -top rkb_apod_prep
sim -clock clk_i -resetn rst_ni -rstlen 2 -n 1 -w rkb_apod_prep

[gate]
!mkdir -p build/eqy/m28-gate && sed "s/^  assign busy = issue_q.valid || product_ctrl_q.valid || addend_ctrl_q.valid || acc_valid_q$/  assign busy = issue_q.valid \&\& product_ctrl_q.valid || addend_ctrl_q.valid || acc_valid_q/" rtl/apod/rkb_apod_prep.sv > build/eqy/m28-gate/rkb_apod_prep.sv
!test "$(diff rtl/apod/rkb_apod_prep.sv build/eqy/m28-gate/rkb_apod_prep.sv | grep -c '^>')" -eq 1
read_slang -D FORMAL +incdir+rtl/common rtl/common/rkb_pkg.sv rtl/apod/rkb_apod_pkg.sv build/eqy/m28-gate/rkb_apod_prep.sv --top rkb_apod_prep
prep -top rkb_apod_prep
sim -clock clk_i -resetn rst_ni -rstlen 2 -n 1 -w rkb_apod_prep

[match rkb_apod_prep]
gold-nomatch state_q
gold-nomatch piece_q
gold-nomatch line_q
gold-nomatch issue_q
gold-nomatch product_ctrl_q
gold-nomatch addend_ctrl_q
gold-nomatch acc_valid_q
gold-nomatch high_valid_q
gold-nomatch result_valid_q
gold-nomatch busy
gold-nomatch ctrl
gold-nomatch issue

# output ports, window sums, event fields and result path hold no unmatched register
[partition *]
merge *_o
merge cum_*
merge entry origin_*
merge acc_value result_*

[strategy sat_step]
use sat
depth 1

[strategy pdr]
use sby
engine abc pdr
