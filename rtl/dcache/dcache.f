rtl/dcache/bw_dcache_floor.v
rtl/dcache/bw_dcache_dot.v
rtl/dcache/bw_dcache_hash.v
rtl/dcache/bw_dcache_cam.v
rtl/dcache/bw_dcache.v
