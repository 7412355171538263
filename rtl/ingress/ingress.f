rtl/ingress/rkb_ingress_tables.sv
rtl/ingress/rkb_pattern_check.sv
rtl/ingress/rkb_afe_ingress.sv
