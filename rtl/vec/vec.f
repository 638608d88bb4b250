rtl/vec/bw_vec_inv_rom.v
rtl/vec/bw_vec_prog.v
rtl/vec/bw_vec_alu.v
rtl/vec/bw_vec.v
