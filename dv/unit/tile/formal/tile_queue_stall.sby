[tasks]
prove

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang tile_queue_stall.sv bw_tile_queue.v --top tile_queue_stall
prep -flatten -top tile_queue_stall

[files]
tile_queue_stall.sv
../../../../rtl/tile/bw_tile_queue.v
