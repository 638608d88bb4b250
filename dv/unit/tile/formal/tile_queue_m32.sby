[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang tile_queue_m32.sv bw_tile_queue.v bw_tile_queue_mut.v --top tile_queue_m32
prep -flatten -top tile_queue_m32

[files]
tile_queue_m32.sv
bw_tile_queue.v
bw_tile_queue_mut.v
