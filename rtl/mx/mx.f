rtl/mx/bw_mx_walk.v
rtl/mx/bw_mx_agen.v
rtl/mx/bw_mx_xpose.v
rtl/mx/bw_mx_afetch.v
rtl/mx/bw_mx_bfetch.v
rtl/mx/bw_mx_opbuf.v
rtl/mx/bw_mx_pe.v
rtl/mx/bw_mx_array.v
rtl/mx/bw_mx_drain.v
rtl/mx/bw_mx_dcsub.v
rtl/mx/bw_mx_issue.v
rtl/mx/bw_mx.v
