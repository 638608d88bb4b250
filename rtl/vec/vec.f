rtl/vec/bw_vec_inv_rom.v
rtl/vec/bw_vec_delay.v
rtl/vec/bw_vec_lanes_add.v
rtl/vec/bw_vec_lanes_mul.v
rtl/vec/bw_vec_lanes_fma.v
rtl/vec/bw_vec_lanes_exp.v
rtl/vec/bw_vec_lanes_recip.v
rtl/vec/bw_vec_tree.v
rtl/vec/bw_vec_acc.v
rtl/vec/bw_vec_out.v
rtl/vec/bw_vec_chain.v
rtl/vec/bw_vec_decode.v
rtl/vec/bw_vec_step.v
rtl/vec/bw_vec_seq.v
rtl/vec/bw_vec_issue.v
rtl/vec/bw_vec_feed.v
rtl/vec/bw_vec.v
