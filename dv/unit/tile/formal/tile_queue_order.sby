[tasks]
t4
t8

[options]
mode bmc
t4: depth 50
t8: depth 114

[engines]
abc bmc3

[script]
t4: read_slang -G LOG2T=2 tile_queue_order.sv bw_tile_queue.v --top tile_queue_order
t8: read_slang -G LOG2T=3 tile_queue_order.sv bw_tile_queue.v --top tile_queue_order
prep -flatten -top tile_queue_order

[files]
tile_queue_order.sv
../../../../rtl/tile/bw_tile_queue.v
