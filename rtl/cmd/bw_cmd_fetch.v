// Instruction ring fetch into a 64-entry buffer, read out in ring order.
module bw_cmd_fetch (
    clk,
    rst_n,
    start,
    run,
    drain,
    ring_base,
    ring_size,
    ring_tail,
    head,
    fetch_req_valid,
    fetch_req_ready,
    fetch_req_addr,
    fetch_req_beats,
    fetch_rsp_valid,
    fetch_rsp_ready,
    fetch_rsp_data,
    fetch_rsp_resp,
    fetch_rsp_last,
    out_valid,
    out_ready,
    out_instr,
    out_resp,
    out_index,
    idle
);

  `include "bw_defs.vh"
  `include "bw_cmd.vh"

  localparam LIN_W = 7;  // buffer position with a wrap bit
  localparam ENTRY_W = BW_INSTR_W + 2;
  localparam OUT_W = ENTRY_W + 16;

  localparam [1:0] REQ_CALC = 2'd0;
  localparam [1:0] REQ_SIZE = 2'd1;
  localparam [1:0] REQ_SEND = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire run;
  input wire drain;
  input wire [39:0] ring_base;
  input wire [16:0] ring_size;
  input wire [15:0] ring_tail;
  input wire [15:0] head;

  // FETCH STREAM
  output reg fetch_req_valid;
  input wire fetch_req_ready;
  output reg [39:0] fetch_req_addr;
  output reg [4:0] fetch_req_beats;
  input wire fetch_rsp_valid;
  output reg fetch_rsp_ready;
  input wire [255:0] fetch_rsp_data;
  input wire [1:0] fetch_rsp_resp;
  input wire fetch_rsp_last;

  // ENTRIES IN RING ORDER
  output wire out_valid;
  input wire out_ready;
  output wire [BW_INSTR_W-1:0] out_instr;
  output wire [1:0] out_resp;
  output wire [15:0] out_index;
  output wire idle;

  // RING STATE
  reg [39:0] base_q;
  reg [16:0] size_q;
  reg discard;
  reg [15:0] req_index;
  reg [LIN_W-1:0] req_lin;
  reg [LIN_W-1:0] wr_lin;
  reg [LIN_W-1:0] rd_lin;
  reg [15:0] rd_index;

  // REQUEST SIZING
  reg [1:0] req_state;
  reg [16:0] avail_q;
  reg [5:0] room_q;
  reg [5:0] count_q;

  // The tail comes straight from a software register, so it is taken through a
  // flop before the subtract. A request sized against the older tail is only
  // smaller, and the next one catches up.
  reg [15:0] tail_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tail_q <= 16'd0;
    else tail_q <= ring_tail;
  end

  wire [16:0] tail_ext = {1'b0, tail_q};
  wire [16:0] index_ext = {1'b0, req_index};
  wire [16:0] avail = (tail_ext >= index_ext) ? tail_ext - index_ext : size_q - index_ext;
  wire [5:0] room = 6'd32 - {1'b0, req_index[4:0]};
  wire [LIN_W-1:0] used = req_lin - rd_lin;
  wire [LIN_W-1:0] credit = BW_CMD_BUF[LIN_W-1:0] - used;

  wire [5:0] count = (avail_q < {11'd0, room_q}) ? avail_q[5:0] : room_q;
  wire [5:0] last_offset = {1'b0, req_index[4:0]} + count_q - 6'd1;
  wire [4:0] beats = {1'b0, last_offset[4:1]} - {1'b0, req_index[4:1]} + 5'd1;
  wire [16:0] next_req = index_ext + {11'd0, count_q};

  // OUTSTANDING BURSTS
  localparam BURST_W = LIN_W + 2 + 5;
  reg [BURST_W-1:0] burst_mem[0:BW_CMD_FETCH_OUT-1];
  reg [1:0] burst_wr;
  reg [1:0] burst_rd;
  reg [2:0] burst_count;
  reg [4:0] rsp_beat;

  wire burst_full = burst_count == BW_CMD_FETCH_OUT[2:0];
  wire req_fire = fetch_req_valid & fetch_req_ready;
  wire rsp_fire = fetch_rsp_valid & fetch_rsp_ready;

  wire [BURST_W-1:0] burst_head = burst_mem[burst_rd];
  wire [LIN_W-1:0] burst_lin = burst_head[BURST_W-1-:LIN_W];
  wire burst_skip_first = burst_head[6];
  wire burst_skip_last = burst_head[5];
  wire [4:0] burst_beats = burst_head[4:0];
  wire rsp_first = rsp_beat == 5'd0;
  wire rsp_final = rsp_beat == burst_beats - 5'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_rsp_ready <= 1'b0;
      fetch_req_valid <= 1'b0;
      fetch_req_addr <= 40'd0;
      fetch_req_beats <= 5'd0;
      req_state <= REQ_CALC;
      avail_q <= 17'd0;
      room_q <= 6'd0;
      count_q <= 6'd0;
      base_q <= 40'd0;
      size_q <= 17'd0;
      req_index <= 16'd0;
      req_lin <= {LIN_W{1'b0}};
      burst_wr <= 2'd0;
      discard <= 1'b1;
    end else begin
      fetch_rsp_ready <= 1'b1;
      if (start) begin
        base_q <= ring_base;
        size_q <= ring_size;
        req_index <= head;
        req_lin <= {{(LIN_W - 1) {1'b0}}, head[0]};
        req_state <= REQ_CALC;
        discard <= 1'b0;
      end else if (drain) begin
        discard <= 1'b1;
        if (!fetch_req_valid) req_state <= REQ_CALC;
      end

      // Requests are measured, sized and sent one at a time.
      case (req_state)
        REQ_CALC: begin
          if (run && !discard && !start && !burst_full) begin
            avail_q <= avail;
            room_q <= room;
            req_state <= REQ_SIZE;
          end
        end
        REQ_SIZE: begin
          count_q <= count;
          if (count == 6'd0 || {1'b0, count} > credit || !run || discard) req_state <= REQ_CALC;
          else req_state <= REQ_SEND;
        end
        default: begin
          if (!fetch_req_valid && (discard || !run)) begin
            req_state <= REQ_CALC;
          end else if (!fetch_req_valid) begin
            fetch_req_valid <= 1'b1;
            fetch_req_addr  <= base_q + {19'd0, req_index[15:1], 5'd0};
            fetch_req_beats <= beats;
          end else if (req_fire) begin
            fetch_req_valid <= 1'b0;
            req_index <= (next_req == size_q) ? 16'd0 : next_req[15:0];
            req_lin <= req_lin + {1'b0, count_q};
            burst_wr <= burst_wr + 2'd1;
            req_state <= REQ_CALC;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (req_fire)
      burst_mem[burst_wr] <= {
        req_lin - {{(LIN_W - 1) {1'b0}}, req_index[0]},
        req_index[0],
        req_index[0] ^ count_q[0],
        fetch_req_beats
      };
  end

  // RESPONSES INTO THE BUFFER
  wire write_even = rsp_fire & ~discard & ~(rsp_first & burst_skip_first);
  wire write_odd = rsp_fire & ~discard & ~(rsp_final & burst_skip_last);
  wire [LIN_W-1:0] beat_lin = burst_lin + {1'b0, rsp_beat, 1'b0};
  wire [4:0] buffer_addr = beat_lin[5:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_rd <= 2'd0;
      burst_count <= 3'd0;
      rsp_beat <= 5'd0;
      wr_lin <= {LIN_W{1'b0}};
    end else begin
      burst_count <= burst_count + {2'd0, req_fire} - {2'd0, rsp_fire & rsp_final};
      if (rsp_fire) begin
        if (rsp_final) begin
          rsp_beat <= 5'd0;
          burst_rd <= burst_rd + 2'd1;
        end else begin
          rsp_beat <= rsp_beat + 5'd1;
        end
      end
      if (start) wr_lin <= {{(LIN_W - 1) {1'b0}}, head[0]};
      else
        wr_lin <= wr_lin + {{(LIN_W - 1) {1'b0}}, write_even} + {{(LIN_W - 1) {1'b0}}, write_odd};
    end
  end

  // BUFFER BANKS (even and odd ring entries)
  // The response code sits in its own arrays so that each instruction array
  // stays at 4,096 bits and is built from flops rather than a macro.
  wire read_issue;
  wire [BW_INSTR_W-1:0] even_instr;
  wire [BW_INSTR_W-1:0] odd_instr;
  wire [1:0] even_resp;
  wire [1:0] odd_resp;
  wire [ENTRY_W-1:0] even_data = {even_resp, even_instr};
  wire [ENTRY_W-1:0] odd_data = {odd_resp, odd_instr};

  bw_ram_1r1w #(
      .DEPTH(BW_CMD_BUF / 2),
      .WIDTH(BW_INSTR_W)
  ) u_even (
      .clk(clk),
      .wr_en(write_even),
      .wr_addr(buffer_addr),
      .wr_data(fetch_rsp_data[BW_INSTR_W-1:0]),
      .rd_en(read_issue),
      .rd_addr(rd_lin[5:1]),
      .rd_data(even_instr)
  );

  bw_ram_1r1w #(
      .DEPTH(BW_CMD_BUF / 2),
      .WIDTH(2)
  ) u_even_resp (
      .clk(clk),
      .wr_en(write_even),
      .wr_addr(buffer_addr),
      .wr_data(fetch_rsp_resp),
      .rd_en(read_issue),
      .rd_addr(rd_lin[5:1]),
      .rd_data(even_resp)
  );

  bw_ram_1r1w #(
      .DEPTH(BW_CMD_BUF / 2),
      .WIDTH(BW_INSTR_W)
  ) u_odd (
      .clk(clk),
      .wr_en(write_odd),
      .wr_addr(buffer_addr),
      .wr_data(fetch_rsp_data[2*BW_INSTR_W-1:BW_INSTR_W]),
      .rd_en(read_issue),
      .rd_addr(rd_lin[5:1]),
      .rd_data(odd_instr)
  );

  bw_ram_1r1w #(
      .DEPTH(BW_CMD_BUF / 2),
      .WIDTH(2)
  ) u_odd_resp (
      .clk(clk),
      .wr_en(write_odd),
      .wr_addr(buffer_addr),
      .wr_data(fetch_rsp_resp),
      .rd_en(read_issue),
      .rd_addr(rd_lin[5:1]),
      .rd_data(odd_resp)
  );

  // READ-OUT QUEUE
  reg [OUT_W-1:0] out_mem[0:1];
  reg out_wr;
  reg out_rd;
  reg [1:0] out_count;
  reg read_pending;
  reg read_odd;
  reg [15:0] read_index;

  wire out_pop = out_valid & out_ready;
  wire [2:0] out_load = {1'b0, out_count} + {2'd0, read_pending} - {2'd0, out_pop};
  assign read_issue = (rd_lin != wr_lin) & ~discard & ~start & (out_load < 3'd2);
  wire [16:0] rd_next = {1'b0, rd_index} + 17'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_lin <= {LIN_W{1'b0}};
      rd_index <= 16'd0;
      read_pending <= 1'b0;
      read_odd <= 1'b0;
      read_index <= 16'd0;
      out_wr <= 1'b0;
      out_rd <= 1'b0;
      out_count <= 2'd0;
    end else if (start || discard) begin
      rd_lin <= {{(LIN_W - 1) {1'b0}}, head[0]};
      rd_index <= head;
      read_pending <= 1'b0;
      out_wr <= 1'b0;
      out_rd <= 1'b0;
      out_count <= 2'd0;
    end else begin
      read_pending <= read_issue;
      if (read_issue) begin
        rd_lin <= rd_lin + {{(LIN_W - 1) {1'b0}}, 1'b1};
        rd_index <= (rd_next == size_q) ? 16'd0 : rd_next[15:0];
        read_odd <= rd_lin[0];
        read_index <= rd_index;
      end
      if (read_pending) out_wr <= ~out_wr;
      if (out_pop) out_rd <= ~out_rd;
      out_count <= out_count + {1'b0, read_pending} - {1'b0, out_pop};
    end
  end

  always @(posedge clk) begin
    if (read_pending) out_mem[out_wr] <= {read_index, read_odd ? odd_data : even_data};
  end

  wire [OUT_W-1:0] out_entry = out_mem[out_rd];
  assign out_valid = out_count != 2'd0;
  assign out_instr = out_entry[BW_INSTR_W-1:0];
  assign out_resp = out_entry[BW_INSTR_W+:2];
  assign out_index = out_entry[ENTRY_W+:16];
  assign idle = burst_count == 3'd0 && !fetch_req_valid;

  wire unused_ok = &{1'b0, fetch_rsp_last, next_req[16], last_offset[5], last_offset[0], beat_lin[6], beat_lin[0]};

endmodule
