[tasks]
prove

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang dcache_min.sv bw_popcount.v bw_min_tree.v -G ENTRIES=64 --top dcache_min
prep -flatten -top dcache_min

[files]
dcache_min.sv
../../../../rtl/common/bw_popcount.v
../../../../rtl/common/bw_min_tree.v
