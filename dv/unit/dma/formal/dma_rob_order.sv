// Read reorder buffer: every beat delivered once, in order, to its own client.
module dma_rob_order #(
    parameter CLIENTS   = 2,
    parameter MAX_BEATS = 16
) (
    input wire                 clk,
    input wire [  CLIENTS-1:0] req_valid,
    input wire [5*CLIENTS-1:0] req_beats,
    input wire                 ar_ready,
    input wire                 r_valid,
    input wire [          5:0] r_id,
    input wire [  CLIENTS-1:0] out_ready
);

  localparam SLOTS = 32;
  localparam CW = (CLIENTS > 2) ? 2 : 1;

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  integer c, s;

  // REQUESTERS
  // A request names its client, its number and its length in the address, so
  // the slave can return beats that identify themselves.
  reg  [            3:0] issued  [0:CLIENTS-1];
  reg  [            3:0] done    [0:CLIENTS-1];
  reg  [            3:0] beat_at [0:CLIENTS-1];
  reg  [40*CLIENTS-1:0] req_addr;
  wire [  CLIENTS-1:0] req_ready;

  always @(*) begin
    req_addr = '0;
    for (c = 0; c < CLIENTS; c = c + 1)
      req_addr[40*c+:40] = {27'd0, req_beats[5*c+:5], c[3:0], issued[c]};
  end

  reg [CLIENTS-1:0] held;
  reg [5*CLIENTS-1:0] held_beats;

  always @(posedge clk) begin
    if (!rst_n) held <= '0;
    else held <= req_valid & ~req_ready;
    held_beats <= req_beats;
  end

  always @(*) begin
    for (c = 0; c < CLIENTS; c = c + 1) begin
      assume (req_beats[5*c+:5] >= 5'd1 && req_beats[5*c+:5] <= MAX_BEATS);
      if (held[c]) assume (req_valid[c] && req_beats[5*c+:5] == held_beats[5*c+:5]);
      if (!rst_n) assume (!req_valid[c]);
    end
  end

  // DUT
  wire [          5:0] ar_id;
  wire [         39:0] ar_addr;
  wire [          7:0] ar_len;
  wire                 ar_valid;
  wire                 r_ready;
  wire [  CLIENTS-1:0] out_valid;
  wire [256*CLIENTS-1:0] out_data;
  wire [2*CLIENTS-1:0] out_resp;
  wire [  CLIENTS-1:0] out_last;
  wire                 idle;
  reg  [        255:0] r_data;
  reg  [          1:0] r_resp;

  bw_dma_rob #(
      .CLIENTS(CLIENTS)
  ) u_rob (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req_addr (req_addr),
      .req_beats(req_beats),
      .ar_id    (ar_id),
      .ar_addr  (ar_addr),
      .ar_len   (ar_len),
      .ar_valid (ar_valid),
      .ar_ready (ar_ready),
      .r_id     (r_id),
      .r_data   (r_data),
      .r_resp   (r_resp),
      .r_valid  (r_valid),
      .r_ready  (r_ready),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .out_resp (out_resp),
      .out_last (out_last),
      .idle     (idle)
  );

  // ABSTRACT AXI SLAVE
  // Bursts of different IDs interleave freely, beats of one ID come in order.
  reg [SLOTS-1:0] open;
  reg [     12:0] open_addr [0:SLOTS-1];
  reg [      7:0] open_len  [0:SLOTS-1];
  reg [      3:0] open_beat [0:SLOTS-1];
  wire [4:0] slot = r_id[4:0];

  always @(*) begin
    r_data = {239'd0, open_addr[slot], open_beat[slot]};
    r_resp = open_beat[slot][1:0] ^ open_addr[slot][1:0];
    if (!rst_n) assume (!r_valid);
    if (r_valid) assume (!r_id[5] && open[slot]);
  end

  always @(posedge clk) begin
    if (!rst_n) open <= '0;
    else begin
      if (r_valid && r_ready) begin
        open_beat[slot] <= open_beat[slot] + 4'd1;
        if ({4'd0, open_beat[slot]} == open_len[slot]) open[slot] <= 1'b0;
      end
      if (ar_valid && ar_ready) begin
        open[ar_id[4:0]] <= 1'b1;
        open_addr[ar_id[4:0]] <= ar_addr[12:0];
        open_len[ar_id[4:0]] <= ar_len;
        open_beat[ar_id[4:0]] <= 4'd0;
      end
    end
  end

  // DELIVERY
  always @(posedge clk) begin
    for (c = 0; c < CLIENTS; c = c + 1) begin
      if (!rst_n) begin
        issued[c] <= 4'd0;
        done[c] <= 4'd0;
        beat_at[c] <= 4'd0;
      end else begin
        if (req_valid[c] && req_ready[c]) issued[c] <= issued[c] + 4'd1;
        if (out_valid[c] && out_ready[c]) begin
          beat_at[c] <= out_last[c] ? 4'd0 : beat_at[c] + 4'd1;
          if (out_last[c]) done[c] <= done[c] + 4'd1;
        end
      end
    end
  end

  // TRACKED READS
  // The beat store keeps one word at an arbitrary address, so a beat is
  // checked only when its read hit that word. Flags follow the output queues.
  reg [3:0] data_flags[0:CLIENTS-1];
  reg [3:0] resp_flags[0:CLIENTS-1];
  reg [2:0] flag_count[0:CLIENTS-1];
  wire [CLIENTS-1:0] pop = out_valid & out_ready;
  reg  [CLIENTS-1:0] push;

  always @(*) begin
    for (c = 0; c < CLIENTS; c = c + 1) push[c] = u_rob.rd_v && u_rob.rd_client == c;
  end

  always @(posedge clk) begin
    for (c = 0; c < CLIENTS; c = c + 1) begin
      if (!rst_n) flag_count[c] <= 3'd0;
      else flag_count[c] <= flag_count[c] + {2'd0, push[c]} - {2'd0, pop[c]};
      if (pop[c]) begin
        data_flags[c] <= data_flags[c] >> 1;
        resp_flags[c] <= resp_flags[c] >> 1;
      end
      if (push[c]) begin
        data_flags[c][flag_count[c] - {2'd0, pop[c]}] <= u_rob.u_beats.tracked_read;
        resp_flags[c][flag_count[c] - {2'd0, pop[c]}] <= u_rob.u_resps.tracked_read;
      end
    end
  end

  // PROPERTIES
  reg [3:0] got_number;
  reg [3:0] got_client;
  reg [4:0] got_beats;
  reg [3:0] got_beat;

  always @(*) begin
    if (rst_n) begin
      // a burst ID is reused only after its last beat
      if (ar_valid) assert (!ar_id[5] && !open[ar_id[4:0]] || !ar_ready);
      if (ar_valid && ar_ready) assert (!open[ar_id[4:0]]);

      for (c = 0; c < CLIENTS; c = c + 1) begin
        {got_beats, got_client, got_number, got_beat} = out_data[256*c+:17];
        if (out_valid[c]) assert (done[c] != issued[c] && flag_count[c] != 3'd0);
        if (out_valid[c] && data_flags[c][0]) begin
          // the next beat of the oldest open request of this client
          assert (got_client == c[3:0]);
          assert (got_number == done[c]);
          assert (got_beat == beat_at[c]);
          assert (out_last[c] == ({1'b0, got_beat} == got_beats - 5'd1));
        end
        if (out_valid[c] && resp_flags[c][0])
          assert (out_resp[2*c+:2] == (beat_at[c][1:0] ^ done[c][1:0]));
        // idle only once every accepted request is delivered
        if (idle) assert (done[c] == issued[c]);
      end
    end
  end

endmodule
