// Read bursts: AR issue, out-of-order R capture and in-order delivery per client.
module bw_dma_rob #(
    parameter CLIENTS = 3
) (
    input clk,
    input rst_n,

    input [CLIENTS-1:0] req_valid,
    output [CLIENTS-1:0] req_ready,
    input [40*CLIENTS-1:0] req_addr,
    input [5*CLIENTS-1:0] req_beats,

    output [5:0] ar_id,
    output [39:0] ar_addr,
    output [7:0] ar_len,
    output ar_valid,
    input ar_ready,

    input [5:0] r_id,
    input [255:0] r_data,
    input [1:0] r_resp,
    input r_valid,
    output r_ready,

    output [CLIENTS-1:0] out_valid,
    input [CLIENTS-1:0] out_ready,
    output [256*CLIENTS-1:0] out_data,
    output [2*CLIENTS-1:0] out_resp,
    output [CLIENTS-1:0] out_last,

    output idle
);

  // An ID is free again when its last beat arrives, and a buffer slot when its
  // last beat is delivered. The buffer has twice as many slots as there are
  // IDs, so bursts that arrived early can wait for delivery while the full
  // number of reads stays outstanding.
  localparam IDS = 32;
  localparam SLOTS = 64;
  localparam OUT_DEPTH = 4;
  localparam CW = (CLIENTS > 4) ? 3 : ((CLIENTS > 2) ? 2 : 1);
  localparam integer LAST_INDEX = CLIENTS - 1;
  localparam [CW-1:0] LAST_CLIENT = LAST_INDEX[CW-1:0];

  integer c;
  integer s;

  // ID AND SLOT STATE
  reg [IDS-1:0] id_busy;
  reg [5:0] id_slot[0:IDS-1];
  reg [4:0] id_beats[0:IDS-1];
  reg [3:0] id_count[0:IDS-1];
  reg [SLOTS-1:0] slot_busy;
  reg [4:0] slot_count[0:SLOTS-1];

  reg [4:0] free_id;
  reg any_id;
  always @(*) begin
    free_id = 5'd0;
    any_id  = 1'b0;
    for (s = IDS - 1; s >= 0; s = s - 1) begin
      if (!id_busy[s]) begin
        free_id = s[4:0];
        any_id  = 1'b1;
      end
    end
  end

  reg [5:0] free_slot;
  reg any_slot;
  always @(*) begin
    free_slot = 6'd0;
    any_slot  = 1'b0;
    for (s = SLOTS - 1; s >= 0; s = s - 1) begin
      if (!slot_busy[s]) begin
        free_slot = s[5:0];
        any_slot  = 1'b1;
      end
    end
  end

  // AR ARBITRATION
  reg ar_v;
  reg [5:0] ar_id_q;
  reg [39:0] ar_addr_q;
  reg [7:0] ar_len_q;
  reg [CW-1:0] ar_turn;
  reg [CW-1:0] ar_pick;
  reg ar_any;
  reg [CW-1:0] ar_high_pick;
  reg ar_high_any;

  // The first request at or after the turn wins, else the lowest. Every index
  // is a constant, so a turn past the last client reads nothing undefined.
  always @(*) begin
    ar_high_pick = {CW{1'b0}};
    ar_high_any  = 1'b0;
    ar_pick      = ar_turn;
    ar_any       = 1'b0;
    for (c = CLIENTS - 1; c >= 0; c = c - 1) begin
      if (req_valid[c]) begin
        ar_pick = c[CW-1:0];
        ar_any  = 1'b1;
        if (c[CW-1:0] >= ar_turn) begin
          ar_high_pick = c[CW-1:0];
          ar_high_any  = 1'b1;
        end
      end
    end
    if (ar_high_any) ar_pick = ar_high_pick;
  end

  reg [4:0] ar_beats;
  reg [39:0] ar_addr_pick;
  always @(*) begin
    ar_beats = 5'd0;
    ar_addr_pick = 40'd0;
    for (c = 0; c < CLIENTS; c = c + 1) begin
      if (ar_pick == c[CW-1:0]) begin
        ar_beats = req_beats[5*c+:5];
        ar_addr_pick = req_addr[40*c+:40];
      end
    end
  end

  reg alive;  // low in reset so no request is taken
  wire ar_load = alive && (!ar_v || ar_ready) && any_id && any_slot && ar_any;

  genvar g;
  generate
    for (g = 0; g < CLIENTS; g = g + 1) begin : g_req_ready
      assign req_ready[g] = ar_load && (ar_pick == g[CW-1:0]);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive <= 1'b0;
      ar_v <= 1'b0;
      ar_turn <= {CW{1'b0}};
    end else begin
      alive <= 1'b1;
      if (ar_load) begin
        ar_v <= 1'b1;
        ar_turn <= (ar_pick == LAST_CLIENT) ? {CW{1'b0}} : ar_pick + 1'b1;
      end else if (ar_ready) begin
        ar_v <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (ar_load) begin
      ar_id_q   <= {1'b0, free_id};
      ar_addr_q <= ar_addr_pick;
      ar_len_q  <= {3'd0, ar_beats - 1'b1};
    end
  end

  assign ar_valid = ar_v;
  assign ar_id = ar_id_q;
  assign ar_addr = ar_addr_q;
  assign ar_len = ar_len_q;

  // PER-CLIENT SLOT ORDER
  reg [5:0] order_slot[0:CLIENTS-1][0:SLOTS-1];
  reg [4:0] order_beats[0:CLIENTS-1][0:SLOTS-1];
  reg [6:0] order_wr[0:CLIENTS-1];
  reg [6:0] order_rd[0:CLIENTS-1];
  reg [3:0] beat_index[0:CLIENTS-1];
  reg [2:0] out_count[0:CLIENTS-1];

  // R CAPTURE
  // The beat is registered first, so that the ID lookup and the array's write
  // address start from a flop.
  reg r_ready_q;
  reg r_take;
  reg [4:0] r_id_q;
  reg [255:0] r_data_q;
  reg [1:0] r_resp_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_ready_q <= 1'b0;
      r_take <= 1'b0;
    end else begin
      r_ready_q <= 1'b1;
      r_take <= r_valid && r_ready_q;
    end
  end
  assign r_ready = r_ready_q;

  always @(posedge clk) begin
    r_id_q   <= r_id[4:0];
    r_data_q <= r_data;
    r_resp_q <= r_resp;
  end

  wire [5:0] r_slot = id_slot[r_id_q];
  wire [3:0] r_beat = id_count[r_id_q];
  wire r_final = ({1'b0, r_beat} + 5'd1 == id_beats[r_id_q]);
  wire [9:0] ram_wr_addr = {r_slot, r_beat};

  // DRAIN ARBITRATION
  reg [CLIENTS-1:0] can_read;
  reg [5:0] head_slot[0:CLIENTS-1];
  reg [4:0] head_beats[0:CLIENTS-1];
  always @(*) begin
    for (c = 0; c < CLIENTS; c = c + 1) begin
      can_read[c] = (order_wr[c] != order_rd[c]) &&
          (slot_count[head_slot[c]] > {1'b0, beat_index[c]}) && (out_count[c] < OUT_DEPTH);
    end
  end

  reg [CW-1:0] rd_turn;
  reg [CW-1:0] rd_pick;
  reg rd_any;
  reg [CW-1:0] rd_high_pick;
  reg rd_high_any;
  always @(*) begin
    rd_high_pick = {CW{1'b0}};
    rd_high_any  = 1'b0;
    rd_pick      = rd_turn;
    rd_any       = 1'b0;
    for (c = CLIENTS - 1; c >= 0; c = c - 1) begin
      if (can_read[c]) begin
        rd_pick = c[CW-1:0];
        rd_any  = 1'b1;
        if (c[CW-1:0] >= rd_turn) begin
          rd_high_pick = c[CW-1:0];
          rd_high_any  = 1'b1;
        end
      end
    end
    if (rd_high_any) rd_pick = rd_high_pick;
  end

  // PICKED HEAD
  // A pick past the last client selects zeros rather than an undefined entry.
  reg [5:0] rd_slot;
  reg [3:0] rd_beat;
  reg [4:0] rd_beats;
  always @(*) begin
    rd_slot  = 6'd0;
    rd_beat  = 4'd0;
    rd_beats = 5'd0;
    for (c = 0; c < CLIENTS; c = c + 1) begin
      if (rd_pick == c[CW-1:0]) begin
        rd_slot  = head_slot[c];
        rd_beat  = beat_index[c];
        rd_beats = head_beats[c];
      end
    end
  end

  wire rd_last = ({1'b0, rd_beat} == rd_beats - 1'b1);
  wire [9:0] pick_addr = {rd_slot, rd_beat};

  // The picked read is registered before it reaches the array, because the pick
  // and the array's own address decode do not fit one cycle together.
  reg read_v;
  reg [9:0] ram_rd_addr;
  reg [CW-1:0] read_client;
  reg read_last;
  reg rd_v;
  reg [CW-1:0] rd_client;
  reg rd_last_q;

  // HEAD OF EACH CLIENT ORDER
  // The head entry is kept in flops, and the entry behind it is read ahead, so
  // that a delivered last beat only selects between the two. Reading the head
  // through the order array and then the slot counts took too long.
  reg [5:0] after_slot[0:CLIENTS-1];
  reg [4:0] after_beats[0:CLIENTS-1];
  reg [6:0] after_rd[0:CLIENTS-1];
  always @(*) begin
    for (c = 0; c < CLIENTS; c = c + 1) begin
      after_rd[c] = order_rd[c] + 1'b1;
      after_slot[c] = order_slot[c][after_rd[c][5:0]];
      after_beats[c] = order_beats[c][after_rd[c][5:0]];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < CLIENTS; c = c + 1) begin
        head_slot[c]  <= 6'd0;
        head_beats[c] <= 5'd0;
      end
    end else begin
      for (c = 0; c < CLIENTS; c = c + 1) begin
        if (rd_any && rd_pick == c[CW-1:0] && rd_last) begin
          if (ar_load && ar_pick == c[CW-1:0] && order_wr[c] == after_rd[c]) begin
            head_slot[c]  <= free_slot;
            head_beats[c] <= ar_beats;
          end else begin
            head_slot[c]  <= after_slot[c];
            head_beats[c] <= after_beats[c];
          end
        end else if (ar_load && ar_pick == c[CW-1:0] && order_wr[c] == order_rd[c]) begin
          head_slot[c]  <= free_slot;
          head_beats[c] <= ar_beats;
        end
      end
    end
  end

  // ORDER AND SLOT BOOKKEEPING
  reg [CLIENTS-1:0] pop;
  always @(*) begin
    for (c = 0; c < CLIENTS; c = c + 1) pop[c] = out_valid[c] && out_ready[c];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_busy <= {IDS{1'b0}};
      for (s = 0; s < IDS; s = s + 1) id_count[s] <= 4'd0;
      slot_busy <= {SLOTS{1'b0}};
      for (s = 0; s < SLOTS; s = s + 1) slot_count[s] <= 5'd0;
      for (c = 0; c < CLIENTS; c = c + 1) begin
        order_wr[c]   <= 7'd0;
        order_rd[c]   <= 7'd0;
        beat_index[c] <= 4'd0;
        out_count[c]  <= 3'd0;
      end
      rd_turn <= {CW{1'b0}};
      read_v <= 1'b0;
      rd_v <= 1'b0;
    end else begin
      for (s = 0; s < IDS; s = s + 1) begin
        if (ar_load && free_id == s[4:0]) id_busy[s] <= 1'b1;
        else if (r_take && r_final && r_id_q == s[4:0]) id_busy[s] <= 1'b0;
        if (ar_load && free_id == s[4:0]) id_count[s] <= 4'd0;
        else if (r_take && r_id_q == s[4:0]) id_count[s] <= id_count[s] + 1'b1;
      end
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (ar_load && free_slot == s[5:0]) slot_busy[s] <= 1'b1;
        else if (rd_any && rd_last && rd_slot == s[5:0]) slot_busy[s] <= 1'b0;
        if (rd_any && rd_last && rd_slot == s[5:0]) slot_count[s] <= 5'd0;
        else if (r_take && r_slot == s[5:0]) slot_count[s] <= slot_count[s] + 1'b1;
      end
      for (c = 0; c < CLIENTS; c = c + 1) begin
        if (ar_load && ar_pick == c[CW-1:0]) order_wr[c] <= order_wr[c] + 1'b1;
        if (rd_any && rd_pick == c[CW-1:0]) begin
          beat_index[c] <= rd_last ? 4'd0 : beat_index[c] + 1'b1;
          if (rd_last) order_rd[c] <= order_rd[c] + 1'b1;
        end
        out_count[c] <= out_count[c] + {2'd0, rd_any && rd_pick == c[CW-1:0]} - {2'd0, pop[c]};
      end
      if (rd_any) rd_turn <= (rd_pick == LAST_CLIENT) ? {CW{1'b0}} : rd_pick + 1'b1;
      read_v <= rd_any;
      rd_v   <= read_v;
    end
  end

  always @(posedge clk) begin
    if (ar_load) begin
      id_slot[free_id] <= free_slot;
      id_beats[free_id] <= ar_beats;
    end
    for (c = 0; c < CLIENTS; c = c + 1) begin
      if (ar_load && ar_pick == c[CW-1:0]) begin
        order_slot[c][order_wr[c][5:0]]  <= free_slot;
        order_beats[c][order_wr[c][5:0]] <= ar_beats;
      end
    end
    ram_rd_addr <= pick_addr;
    read_client <= rd_pick;
    read_last   <= rd_last;
    rd_client   <= read_client;
    rd_last_q   <= read_last;
  end

  // BEAT STORE
  // Responses sit in their own small array so that the data array stays
  // exactly one macro wide.
  wire [255:0] ram_rd_data;
  wire [  1:0] ram_rd_resp;

  bw_ram_1r1w #(
      .DEPTH(SLOTS * 16),
      .WIDTH(256)
  ) u_beats (
      .clk(clk),
      .wr_en(r_take),
      .wr_addr(ram_wr_addr),
      .wr_data(r_data_q),
      .rd_en(read_v),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  bw_ram_1r1w #(
      .DEPTH(SLOTS * 16),
      .WIDTH(2)
  ) u_resps (
      .clk(clk),
      .wr_en(r_take),
      .wr_addr(ram_wr_addr),
      .wr_data(r_resp_q),
      .rd_en(read_v),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_resp)
  );

  // CLIENT OUTPUT QUEUES
  wire [CLIENTS-1:0] queue_ready;  // always set, room is reserved before each read
  generate
    for (g = 0; g < CLIENTS; g = g + 1) begin : g_out
      bw_fifo #(
          .W(259),
          .DEPTH(OUT_DEPTH)
      ) u_queue (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(rd_v && rd_client == g),
          .in_ready(queue_ready[g]),
          .in_data({rd_last_q, ram_rd_resp, ram_rd_data}),
          .out_valid(out_valid[g]),
          .out_ready(out_ready[g]),
          .out_data({out_last[g], out_resp[2*g+:2], out_data[256*g+:256]}),
          .count()
      );
    end
  endgenerate

  wire unused = r_id[5] | (|queue_ready);

  assign idle = (id_busy == {IDS{1'b0}}) && (slot_busy == {SLOTS{1'b0}}) && !ar_v && !r_take &&
      !read_v && !rd_v && (out_valid == {CLIENTS{1'b0}});

endmodule
