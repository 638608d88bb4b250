// FIFO and register slice checkers

module bw_fifo_chk #(
    parameter W     = 32,
    parameter DEPTH = 4,
    parameter CW    = $clog2(DEPTH + 1)
) (
    input wire          clk,
    input wire          rst_n,
    input wire          in_valid,
    input wire          in_ready,
    input wire [ W-1:0] in_data,
    input wire          out_valid,
    input wire          out_ready,
    input wire [ W-1:0] out_data,
    input wire [CW-1:0] count
);

  // OCCUPANCY
  assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH)
  else $error("bw_fifo count above depth");

  assert property (@(posedge clk) disable iff (!rst_n) (count == DEPTH) |-> !in_ready)
  else $error("bw_fifo ready while full");

  assert property (@(posedge clk) disable iff (!rst_n) (count == 0) |-> !out_valid)
  else $error("bw_fifo output valid while empty");

  assert property (@(posedge clk) disable iff (!rst_n)
                   count == $past(count) + ($past(in_valid && in_ready) ? 1 : 0)
                            - ($past(out_valid && out_ready) ? 1 : 0))
  else $error("bw_fifo count does not follow the handshakes");

  // OUTPUT HANDSHAKE
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid)
  else $error("bw_fifo dropped an offered word");

  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid && !out_ready |=> $stable(out_data))
  else $error("bw_fifo changed an offered word");

  assert property (@(posedge clk) !rst_n |-> !in_ready)
  else $error("bw_fifo ready in reset");

endmodule

module bw_reg_slice_chk #(
    parameter W = 32
) (
    input wire         clk,
    input wire         rst_n,
    input wire         in_valid,
    input wire         in_ready,
    input wire [W-1:0] in_data,
    input wire         out_valid,
    input wire         out_ready,
    input wire [W-1:0] out_data
);

  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid)
  else $error("bw_reg_slice dropped an offered word");

  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid && !out_ready |=> $stable(out_data))
  else $error("bw_reg_slice changed an offered word");

  assert property (@(posedge clk) !rst_n |-> !in_ready)
  else $error("bw_reg_slice ready in reset");

  // Full throughput: a slice that is not stalled never refuses input.
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && $past(out_ready) |-> in_ready)
  else $error("bw_reg_slice refused input while draining");

endmodule

bind bw_fifo bw_fifo_chk #(
    .W    (W),
    .DEPTH(DEPTH),
    .CW   (CW)
) u_bw_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);

bind bw_reg_slice bw_reg_slice_chk #(
    .W(W)
) u_bw_reg_slice_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);
