rtl/wr/bw_wr_comb.v
rtl/wr/bw_wr.v
