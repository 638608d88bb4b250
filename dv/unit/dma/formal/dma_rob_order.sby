[tasks]
c2

[options]
mode bmc
depth 11

[engines]
smtbmc bitwuzla

[script]
c2: read_slang -G CLIENTS=2 -G MAX_BEATS=2 dma_rob_order.sv bw_dma_rob.v ram_one_word.sv bw_fifo.v bw_reg_slice.v --top dma_rob_order
prep -flatten -top dma_rob_order

[files]
dma_rob_order.sv
../../../../rtl/dma/bw_dma_rob.v
../../dcache/formal/ram_one_word.sv
../../../../rtl/common/bw_fifo.v
../../../../rtl/common/bw_reg_slice.v
