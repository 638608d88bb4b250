[tasks]
prove

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -I . dcache_lag_count.sv fp_delay.sv bw_popcount.v bw_min_tree.v ram_one_word.sv bw_dcache_floor.v bw_dcache_cam.v --top dcache_lag_count
prep -flatten -top dcache_lag_count

[files]
dcache_lag_count.sv
fp_delay.sv
../../../../rtl/include/bw_defs.vh
../../../../rtl/include/bw_fp.vh
../../../../rtl/common/bw_popcount.v
../../../../rtl/common/bw_min_tree.v
ram_one_word.sv
../../../../rtl/dcache/bw_dcache_floor.v
../../../../rtl/dcache/bw_dcache_cam.v
