rtl/tile/bw_tile_queue.v
rtl/tile/bw_tile.v
