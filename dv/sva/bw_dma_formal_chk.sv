// Read reorder buffer, checked in simulation as the formal proof states it.
module bw_dma_formal_chk #(
    parameter CLIENTS = 3,
    parameter CW      = 2
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [    CLIENTS-1:0] req_valid,
    input logic [    CLIENTS-1:0] req_ready,
    input logic [  5*CLIENTS-1:0] req_beats,
    input logic [            5:0] ar_id,
    input logic                   ar_valid,
    input logic                   ar_ready,
    input logic [            5:0] r_id,
    input logic [          255:0] r_data,
    input logic [            1:0] r_resp,
    input logic                   r_valid,
    input logic                   r_ready,
    input logic [    CLIENTS-1:0] out_valid,
    input logic [    CLIENTS-1:0] out_ready,
    input logic [256*CLIENTS-1:0] out_data,
    input logic [  2*CLIENTS-1:0] out_resp,
    input logic [    CLIENTS-1:0] out_last,
    input logic                   idle,
    input logic                   ar_load,
    input logic [         CW-1:0] ar_pick,
    input logic [            4:0] free_id
);
  localparam IDS = 32;
  localparam ENTRIES = 128;

  // BURST MODEL
  // Beats are kept by client and request, because an ID is handed out again
  // while the beats of its previous burst still wait for delivery. One client
  // can hold all 64 buffer slots and still have older requests draining, so
  // the request ring holds 128.
  logic [IDS-1:0] id_open;
  logic [  CW-1:0] id_client [0:IDS-1];
  logic [     6:0] id_entry  [0:IDS-1];
  logic [     4:0] id_arrived[0:IDS-1];
  logic [     4:0] entry_beats [0:CLIENTS-1][0:ENTRIES-1];
  logic [     4:0] entry_arrived[0:CLIENTS-1][0:ENTRIES-1];
  logic [   255:0] beat_data   [0:CLIENTS-1][0:ENTRIES*16-1];
  logic [     1:0] beat_resp   [0:CLIENTS-1][0:ENTRIES*16-1];
  logic [     7:0] order_head  [0:CLIENTS-1];
  logic [     7:0] order_tail  [0:CLIENTS-1];
  logic [     3:0] beat_at     [0:CLIENTS-1];

  wire [4:0] r_burst = r_id[4:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_open <= '0;
      for (int c = 0; c < CLIENTS; c++) begin
        order_head[c] <= 8'd0;
        order_tail[c] <= 8'd0;
        beat_at[c] <= 4'd0;
      end
    end else begin
      if (ar_load) begin
        id_client[free_id] <= ar_pick;
        id_entry[free_id] <= order_tail[ar_pick][6:0];
        id_arrived[free_id] <= 5'd0;
        entry_beats[ar_pick][order_tail[ar_pick][6:0]] <= req_beats[5*ar_pick+:5];
        entry_arrived[ar_pick][order_tail[ar_pick][6:0]] <= 5'd0;
        order_tail[ar_pick] <= order_tail[ar_pick] + 8'd1;
      end
      if (ar_valid && ar_ready) id_open[ar_id[4:0]] <= 1'b1;
      if (r_valid && r_ready) begin
        beat_data[id_client[r_burst]][{id_entry[r_burst], id_arrived[r_burst][3:0]}] <= r_data;
        beat_resp[id_client[r_burst]][{id_entry[r_burst], id_arrived[r_burst][3:0]}] <= r_resp;
        entry_arrived[id_client[r_burst]][id_entry[r_burst]] <= id_arrived[r_burst] + 5'd1;
        id_arrived[r_burst] <= id_arrived[r_burst] + 5'd1;
        if (id_arrived[r_burst] + 5'd1 == entry_beats[id_client[r_burst]][id_entry[r_burst]])
          id_open[r_burst] <= 1'b0;
      end
      for (int c = 0; c < CLIENTS; c++) begin
        if (out_valid[c] && out_ready[c]) begin
          beat_at[c] <= out_last[c] ? 4'd0 : beat_at[c] + 4'd1;
          if (out_last[c]) order_head[c] <= order_head[c] + 8'd1;
        end
      end
    end
  end

  // a burst ID is reused only after its last beat
  assert property (@(posedge clk) disable iff (!rst_n) (ar_valid && ar_ready) |-> !id_open[ar_id[4:0]]);

  // every beat once, in request order, to its own client
  for (genvar g = 0; g < CLIENTS; g++) begin : g_client
    wire [6:0] entry = order_head[g][6:0];
    wire [10:0] index = {entry, beat_at[g]};
    wire [7:0] pending = order_tail[g] - order_head[g];

    assert property (@(posedge clk) disable iff (!rst_n)
                     out_valid[g] |-> order_head[g] != order_tail[g] && {1'b0, beat_at[g]} < entry_arrived[g][entry]);
    assert property (@(posedge clk) disable iff (!rst_n)
                     out_valid[g] |-> out_data[256*g+:256] == beat_data[g][index] && out_resp[2*g+:2] == beat_resp[g][index]);
    assert property (@(posedge clk) disable iff (!rst_n)
                     out_valid[g] |-> out_last[g] == ({1'b0, beat_at[g]} == entry_beats[g][entry] - 5'd1));
    assert property (@(posedge clk) disable iff (!rst_n) idle |-> order_head[g] == order_tail[g]);

    // the model's own ring must not wrap
    assert property (@(posedge clk) disable iff (!rst_n) pending <= 8'(ENTRIES));
  end

endmodule

bind bw_dma_rob bw_dma_formal_chk #(
    .CLIENTS(CLIENTS),
    .CW     (CW)
) u_bw_dma_formal_chk (
    .*
);
