rtl/reg/bw_reg.v
