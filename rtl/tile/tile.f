-f rtl/ggu/ggu.f
rtl/tile/bw_tile_queue.v
rtl/tile/bw_tile_dist.v
rtl/tile/bw_tile_lane.v
rtl/tile/bw_tile_fold.v
rtl/tile/bw_tile_position.v
rtl/tile/bw_tile_program.v
rtl/tile/bw_tile_saes.v
rtl/tile/bw_tile_sparse.v
rtl/tile/bw_tile_geometry.v
rtl/tile/bw_tile_port.v
rtl/tile/bw_tile_sequencer.v
rtl/tile/bw_tile.v
