rtl/summation/rkb_sum_tree.sv
rtl/summation/rkb_sum_deskew.sv
rtl/summation/rkb_sum_renorm.sv
rtl/summation/rkb_summation.sv
