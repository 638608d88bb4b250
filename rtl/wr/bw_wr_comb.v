// Write combining into 512-byte lines and burst drain to the DMA record stream.
module bw_wr_comb (
    input clk,
    input rst_n,
    input abort,

    input chunk_valid,
    output chunk_ready,
    input [34:0] chunk_beat,  // system address / 32
    input [7:0] chunk_lanes,  // 32-bit lanes written
    input [255:0] chunk_data,

    input  flush,  // queue every open line
    output empty,  // no line held or being sent

    output aw_valid,
    input aw_ready,
    output [39:0] aw_addr,
    output [3:0] aw_len,

    output w_valid,
    input w_ready,
    output [255:0] w_data,
    output [31:0] w_strb,
    output w_last,

    output perf_full_line
);

  localparam LINES = 8;
  localparam [1:0] FREE = 2'd0;
  localparam [1:0] OPEN = 2'd1;
  localparam [1:0] QUEUED = 2'd2;
  localparam [1:0] SENDING = 2'd3;

  integer l;
  integer b;

  reg [1:0] state[0:LINES-1];
  reg [30:0] tag[0:LINES-1];
  reg [127:0] mask[0:LINES-1];  // beat * 8 + lane

  // LINE LOOKUP
  wire [30:0] chunk_tag = chunk_beat[34:4];
  wire [3:0] chunk_index = chunk_beat[3:0];
  reg hit;
  reg [2:0] hit_line;
  reg any_free;
  reg [2:0] free_line;
  reg any_draining;
  always @(*) begin
    hit = 1'b0;
    hit_line = 3'd0;
    any_free = 1'b0;
    free_line = 3'd0;
    any_draining = 1'b0;
    for (l = LINES - 1; l >= 0; l = l - 1) begin
      if (state[l] == QUEUED || state[l] == SENDING) any_draining = 1'b1;
      if (state[l] == OPEN && tag[l] == chunk_tag) begin
        hit = 1'b1;
        hit_line = l[2:0];
      end
      if (state[l] == FREE) begin
        any_free  = 1'b1;
        free_line = l[2:0];
      end
    end
  end

  wire write = chunk_valid && chunk_ready;
  wire [2:0] write_line = hit ? hit_line : free_line;
  wire [127:0] lane_bits = {120'd0, chunk_lanes} << {chunk_index, 3'b000};
  wire [127:0] mask_next = mask[write_line] | lane_bits;
  wire line_full = (mask_next == {128{1'b1}});

  assign chunk_ready = !abort && (hit || any_free);

  // A miss with no free line pushes out the open line written longest ago, so
  // the sequential record lines stay until they are full. Nothing more is pushed
  // out while a line is still on its way out.
  reg [2:0] rank[0:LINES-1];
  reg [2:0] victim;
  reg victim_any;
  always @(*) begin
    victim = 3'd0;
    victim_any = 1'b0;
    for (l = 0; l < LINES; l = l + 1) begin
      if (state[l] == OPEN && (!victim_any || rank[l] > rank[victim])) begin
        victim = l[2:0];
        victim_any = 1'b1;
      end
    end
  end
  wire need_victim = chunk_valid && !hit && !any_free && !any_draining;

  // DRAIN PICK
  reg [2:0] send_turn;
  reg queued_any;
  reg [2:0] queued_line;
  reg [2:0] send_index;
  always @(*) begin
    queued_any  = 1'b0;
    queued_line = 3'd0;
    for (l = LINES - 1; l >= 0; l = l - 1) begin
      send_index = send_turn + l[2:0];
      if (state[send_index] == QUEUED) begin
        queued_any  = 1'b1;
        queued_line = send_index;
      end
    end
  end

  reg [15:0] beat_used;
  reg [ 3:0] first_beat;
  reg [ 3:0] last_beat;
  always @(*) begin
    for (b = 0; b < 16; b = b + 1) beat_used[b] = (mask[queued_line][8*b+:8] != 8'd0);
    first_beat = 4'd0;
    last_beat  = 4'd0;
    for (b = 15; b >= 0; b = b - 1) if (beat_used[b]) first_beat = b[3:0];
    for (b = 0; b < 16; b = b + 1) if (beat_used[b]) last_beat = b[3:0];
  end

  reg aw_valid_q;
  reg [39:0] aw_addr_q;
  reg [3:0] aw_len_q;
  wire job_ready;
  wire aw_load = !abort && queued_any && (!aw_valid_q || aw_ready) && job_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      send_turn  <= 3'd0;
    end else begin
      if (aw_load) begin
        aw_valid_q <= 1'b1;
        send_turn  <= queued_line + 1'b1;
      end else if (aw_ready) begin
        aw_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (aw_load) begin
      aw_addr_q <= {tag[queued_line], first_beat, 5'd0};
      aw_len_q  <= last_beat - first_beat;
    end
  end

  assign aw_valid = aw_valid_q;
  assign aw_addr  = aw_addr_q;
  assign aw_len   = aw_len_q;

  // W JOBS
  wire job_valid;
  wire [10:0] job;
  wire job_take;

  bw_fifo #(
      .W(11),
      .DEPTH(LINES)
  ) u_jobs (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(aw_load),
      .in_ready(job_ready),
      .in_data({queued_line, first_beat, last_beat}),
      .out_valid(job_valid),
      .out_ready(job_take),
      .out_data(job),
      .count()
  );

  wire [2:0] job_line = job[10:8];
  wire [3:0] job_first = job[7:4];
  wire [3:0] job_last = job[3:0];
  reg [3:0] job_beat;
  reg job_started;
  reg [1:0] w_held;  // beats queued or being read
  wire w_pop;
  wire read_beat = job_valid && (w_held < 2'd2);
  wire [3:0] read_index = job_started ? job_beat : job_first;
  wire read_last = (read_index == job_last);
  assign job_take = read_beat && read_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_started <= 1'b0;
      job_beat <= 4'd0;
      w_held <= 2'd0;
    end else begin
      if (read_beat) begin
        job_started <= !read_last;
        job_beat <= read_index + 1'b1;
      end
      w_held <= w_held + read_beat - w_pop;
    end
  end

  // LINE STORE, ONE RAM PER 32-BIT LANE
  wire [255:0] ram_data;
  genvar g;
  generate
    for (g = 0; g < 8; g = g + 1) begin : g_lane
      bw_ram_1r1w #(
          .DEPTH(16 * LINES),
          .WIDTH(32)
      ) u_lane (
          .clk(clk),
          .wr_en(write && chunk_lanes[g]),
          .wr_addr({write_line, chunk_index}),
          .wr_data(chunk_data[32*g+:32]),
          .rd_en(read_beat),
          .rd_addr({job_line, read_index}),
          .rd_data(ram_data[32*g+:32])
      );
    end
  endgenerate

  reg read_pending;
  reg [31:0] read_strb;
  reg read_last_q;
  reg [7:0] lane_used;
  always @(*) lane_used = mask[job_line][{read_index, 3'b000}+:8];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_pending <= 1'b0;
    else read_pending <= read_beat;
  end

  always @(posedge clk) begin
    if (read_beat) begin
      read_last_q <= read_last;
      for (b = 0; b < 8; b = b + 1) read_strb[4*b+:4] <= {4{lane_used[b]}};
    end
  end

  wire unused_out_ready;

  bw_fifo #(
      .W(289),
      .DEPTH(2)
  ) u_w_out (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(read_pending),
      .in_ready(unused_out_ready),
      .in_data({read_last_q, read_strb, ram_data}),
      .out_valid(w_valid),
      .out_ready(w_ready),
      .out_data({w_last, w_strb, w_data}),
      .count()
  );
  assign w_pop = w_valid && w_ready;

  // LINE STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (l = 0; l < LINES; l = l + 1) begin
        state[l] <= FREE;
        mask[l]  <= 128'd0;
      end
      for (l = 0; l < LINES; l = l + 1) rank[l] <= l[2:0];
    end else begin
      for (l = 0; l < LINES; l = l + 1) begin
        if (write && write_line == l[2:0]) rank[l] <= 3'd0;
        else if (write && rank[l] < rank[write_line]) rank[l] <= rank[l] + 1'b1;
      end
      for (l = 0; l < LINES; l = l + 1) begin
        if (abort && state[l] != SENDING) begin
          state[l] <= FREE;
          mask[l]  <= 128'd0;
        end else if (job_take && job_line == l[2:0]) begin
          state[l] <= FREE;
          mask[l]  <= 128'd0;
        end else if (aw_load && queued_line == l[2:0]) begin
          state[l] <= SENDING;
        end else if (write && write_line == l[2:0]) begin
          mask[l] <= mask_next;
          if (line_full || flush) state[l] <= QUEUED;
          else state[l] <= OPEN;
        end else if ((flush || (need_victim && victim_any && victim == l[2:0])) && state[l] == OPEN) begin
          state[l] <= QUEUED;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (write && !hit) tag[free_line] <= chunk_tag;
  end

  assign empty = (state[0] == FREE) && (state[1] == FREE) && (state[2] == FREE) &&
      (state[3] == FREE) && (state[4] == FREE) && (state[5] == FREE) && (state[6] == FREE) &&
      (state[7] == FREE) && !aw_valid_q && !job_valid && !read_pending && !w_valid;

  assign perf_full_line = aw_load && (first_beat == 4'd0) && (last_beat == 4'd15) &&
      (mask[queued_line] == {128{1'b1}});

endmodule
