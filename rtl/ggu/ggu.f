rtl/ggu/bw_ggu_align.v
rtl/ggu/bw_ggu_pack.v
rtl/ggu/bw_ggu_to_e.v
rtl/ggu/bw_ggu_efma.v
rtl/ggu/bw_ggu_e48_round.v
rtl/ggu/bw_ggu_f32_fix.v
rtl/ggu/bw_ggu_rnd_fix.v
rtl/ggu/bw_ggu_mul.v
rtl/ggu/bw_ggu_backproj.v
rtl/ggu/bw_ggu_extrinsic.v
rtl/ggu/bw_ggu_position.v
rtl/ggu/bw_ggu_quat.v
rtl/ggu/bw_ggu_norm.v
rtl/ggu/bw_ggu_local.v
rtl/ggu/bw_ggu_rot.v
rtl/ggu/bw_ggu_cov.v
rtl/ggu/bw_ggu_wigner_ops.v
rtl/ggu/bw_ggu_wigner_rom.v
rtl/ggu/bw_ggu_wigner_lane.v
rtl/ggu/bw_ggu_wigner.v
rtl/ggu/bw_ggu_shrot.v
rtl/ggu/bw_ggu_pipe.v
rtl/ggu/bw_ggu_core.v
rtl/ggu/bw_ggu_pair_queue.v
rtl/ggu/bw_ggu.v
