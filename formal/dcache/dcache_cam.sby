[options]
mode bmc
depth 20

[engines]
smtbmc yices

[script]
read_slang -DBW_DCACHE_PROOF -I. bw_defs.vh bw_fp.vh bw_dcache_cam.v bw_dcache_floor.v bw_popcount.v bw_min_tree.v bw_ram_1r1w.v bw_ram_sp.v fv_fp_free.sv fv_dcache_cam.sv --top fv_dcache_cam
prep -top fv_dcache_cam

[files]
../../rtl/include/bw_defs.vh
../../rtl/include/bw_fp.vh
../../rtl/dcache/bw_dcache_cam.v
../../rtl/dcache/bw_dcache_floor.v
../../rtl/common/bw_popcount.v
../../rtl/common/bw_min_tree.v
../../rtl/common/bw_ram_1r1w.v
../../rtl/common/bw_ram_sp.v
fv_fp_free.sv
fv_dcache_cam.sv
