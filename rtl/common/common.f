rtl/common/bw_lzc.v
rtl/common/bw_prefix_add.v
rtl/common/bw_fp32_round.v
rtl/common/bw_csa_tree.v
rtl/common/bw_mul_csa.v
rtl/common/bw_fp32_add.v
rtl/common/bw_fp32_mul.v
rtl/common/bw_fp32_fma.v
rtl/common/bw_fp16_mac_core.v
rtl/common/bw_fp16_mac.v
rtl/common/bw_fp32_recip_rom.v
rtl/common/bw_fp32_recip.v
rtl/common/bw_fp32_rsqrt_rom.v
rtl/common/bw_fp32_rsqrt.v
rtl/common/bw_fp32_exp_rom.v
rtl/common/bw_fp32_exp.v
rtl/common/bw_fp16_to_fp32.v
rtl/common/bw_fp32_to_fp16.v
rtl/common/bw_int32_to_fp32.v
rtl/common/bw_fp32_cmp.v
rtl/common/bw_popcount.v
rtl/common/bw_min_tree.v
rtl/common/bw_fifo.v
rtl/common/bw_reg_slice.v
rtl/common/bw_ram_sp.v
rtl/common/bw_ram_1r1w.v
