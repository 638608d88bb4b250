// Group issue of the MAC array: operand buffers, the array edge and the array itself.
/* verilator lint_off PINCONNECTEMPTY */  // unused outputs of shared blocks are left open
module bw_mx_issue #(
    parameter DIM = 32
) (
    clk,
    rst_n,
    cfg,
    start,
    flush,
    running,
    a_filled,
    b_filled,
    a_wr_valid,
    a_wr_half,
    a_wr_addr,
    a_wr_data,
    b_wr_valid,
    b_wr_half,
    b_wr_addr,
    b_wr_data,
    shadow_busy,
    shift,
    issue_done,
    cap_busy,
    rel_count,
    read_group,
    reserve,
    iw_g,
    iw_h,
    iw_b,
    cap_valid,
    cap_slot,
    head,
    perf_active
);

  `include "bw_mx.vh"

  input wire clk;
  input wire rst_n;
  input wire [BW_MX_CFG_W-1:0] cfg;
  input wire start;
  input wire flush;
  input wire running;  // the operation is in its run state
  input wire [23:0] a_filled;  // groups filled in the activation buffer
  input wire [23:0] b_filled;
  input wire a_wr_valid;
  input wire a_wr_half;
  input wire [6:0] a_wr_addr;
  input wire [DIM*16-1:0] a_wr_data;
  input wire b_wr_valid;
  input wire b_wr_half;
  input wire [4:0] b_wr_addr;
  input wire [DIM*16-1:0] b_wr_data;
  input wire shadow_busy;  // the drain still holds the pass before the current one
  input wire shift;
  output wire issue_done;
  output wire cap_busy;
  output reg [23:0] rel_count;  // groups whose buffer halves may be refilled
  output wire [1:0] read_group;
  output wire reserve;  // the last group of a pass starts
  output wire [3:0] iw_g;
  output wire [1:0] iw_h;
  output wire [11:0] iw_b;
  output wire cap_valid;
  output wire [1:0] cap_slot;
  output wire [DIM*33-1:0] head;
  output wire perf_active;

  wire [4:0] cfg_cw = cfg[BW_MX_F_CW+:5];
  reg [23:0] group_m;

  // GROUP ISSUE
  reg [1:0] phase;
  reg in_group;
  reg [4:0] quad;
  wire [3:0] iw_s;
  wire iw_first;
  wire iw_last;
  wire iw_done;
  wire group_go = running && (phase == 2'd0) && !in_group && !iw_done &&
      (group_m < a_filled) && (group_m < b_filled);

  // The sums of a pass reach the shadow registers four cycles after its last quad, so that
  // quad waits while the drain still shifts out the pass before. It waits in whole quads, so
  // every slot takes the same bubbles, which add -0 and leave the sums as they are.
  reg hold_q;
  wire hold_now = in_group && iw_last && (quad == 5'd31) && shadow_busy;
  wire hold = (phase == 2'd0) ? hold_now : hold_q;
  wire step = group_go || (in_group && !hold);
  wire [4:0] step_c = group_go ? 5'd0 : quad;
  wire group_end = in_group && step && (phase == 2'd3) && (quad == 5'd31);

  assign issue_done = iw_done && !in_group;
  assign reserve = group_go && iw_last;
  assign read_group = group_m[1:0];

  bw_mx_walk #(
      .DIM(DIM)
  ) u_issue_walk (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .start(start),
      .stop(flush),
      .step(group_end),
      .g(iw_g),
      .h(iw_h),
      .b(iw_b),
      .gi(),
      .ky(),
      .kx(),
      .s(iw_s),
      .first_grp(iw_first),
      .last_grp(iw_last),
      .last_pass(),
      .last_of_g(),
      .done(iw_done)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= 2'd0;
      in_group <= 1'b0;
      quad <= 5'd0;
      group_m <= 24'd0;
      rel_count <= 24'd0;
      hold_q <= 1'b0;
    end else begin
      phase  <= phase + 2'd1;
      hold_q <= hold;
      if (start || flush) begin
        in_group <= 1'b0;
        quad <= 5'd0;
        group_m <= 24'd0;
        rel_count <= 24'd0;
      end else begin
        if (group_go) in_group <= 1'b1;
        else if (group_end) in_group <= 1'b0;
        if (step && (phase == 2'd3)) quad <= (quad == 5'd31) ? 5'd0 : quad + 5'd1;
        if (group_end) group_m <= group_m + 24'd1;

        // Release the buffers of a group one quad before it ends. Refill writes take at
        // least seven cycles to land, so they never overtake the last reads.
        if (step && (phase == 2'd0) && (step_c == 5'd31)) rel_count <= rel_count + 24'd1;
      end
    end
  end

  // BUFFERS
  wire [DIM*16-1:0] a_rd_data;
  wire [DIM*16-1:0] b_rd_data;
  wire b_read = step && (phase == 2'd0);

  bw_mx_opbuf #(
      .DIM  (DIM),
      .DEPTH(128)
  ) u_abuf (
      .clk(clk),
      .wr_valid(a_wr_valid),
      .wr_half(a_wr_half),
      .wr_addr(a_wr_addr),
      .wr_data(a_wr_data),
      .rd_valid(step),
      .rd_half(group_m[0]),
      .rd_addr({phase, step_c}),
      .rd_data(a_rd_data)
  );

  bw_mx_opbuf #(
      .DIM  (DIM),
      .DEPTH(32)
  ) u_bbuf (
      .clk(clk),
      .wr_valid(b_wr_valid),
      .wr_half(b_wr_half),
      .wr_addr(b_wr_addr),
      .wr_data(b_wr_data),
      .rd_valid(b_read),
      .rd_half(group_m[0]),
      .rd_addr(step_c),
      .rd_data(b_rd_data)
  );

  // SEQUENCE TAIL
  // Terms past the sequence length of a context GEMM become bubbles. In INT8 a pair index can
  // hold one element of the sequence and one past it, and then only the odd element is zeroed.
  wire [5:0] tail = cfg[BW_MX_F_TAIL+:6];
  wire tail_word = cfg[BW_MX_F_CTX] && (tail != 6'd0) && ({1'b0, iw_s} == cfg_cw - 5'd1);
  wire [5:0] tail_pairs = cfg[BW_MX_F_INT8] ? {1'b0, tail[5:1]} : tail;
  wire tail_kill = tail_word && ({1'b0, step_c} >= tail_pairs + {5'd0, cfg[BW_MX_F_INT8] & tail[0]});
  wire tail_half = tail_word && cfg[BW_MX_F_INT8] && tail[0] && ({1'b0, step_c} == tail_pairs);

  // ARRAY EDGE
  // The buffers answer a cycle after the read, and a register follows them before the array.
  reg step_read;
  reg kill_read;
  reg half_read;
  reg b_read_q;
  reg first_read;
  reg last_read;
  reg [1:0] slot_read;
  reg [DIM*16-1:0] a_edge;
  reg [DIM*16-1:0] b_edge;
  reg last_edge;
  reg [1:0] slot_edge;
  reg [3:0] cap_line;
  reg [1:0] slot_line[0:3];
  reg active_edge;

  always @(posedge clk) begin
    b_read_q   <= b_read;
    kill_read  <= tail_kill;
    half_read  <= tail_half;
    first_read <= step && iw_first && (step_c == 5'd0);
    slot_read  <= phase;
    if (!step_read || kill_read) a_edge <= {DIM{BW_MX_ACT_BUBBLE}};
    else if (half_read) a_edge <= a_rd_data & {DIM{16'h00FF}};
    else a_edge <= a_rd_data;
    if (!step_read || kill_read) b_edge <= {DIM{BW_MX_WGT_BUBBLE}};
    else if (b_read_q) b_edge <= b_rd_data;
    slot_edge <= slot_read;
    slot_line[0] <= slot_edge;
    slot_line[1] <= slot_line[0];
    slot_line[2] <= slot_line[1];
    slot_line[3] <= slot_line[2];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_read <= 1'b0;
      last_read <= 1'b0;
      last_edge <= 1'b0;
      cap_line <= 4'd0;
      active_edge <= 1'b0;
    end else begin
      step_read <= step;
      last_read <= step && iw_last && (step_c == 5'd31);
      last_edge <= last_read;
      cap_line <= {cap_line[2:0], last_edge};
      active_edge <= step_read;
    end
  end

  assign cap_busy = last_read || last_edge || (|cap_line);
  assign cap_valid = cap_line[3];
  assign cap_slot = slot_line[3];
  assign perf_active = active_edge;


  bw_mx_array #(
      .DIM(DIM)
  ) u_array (
      .clk(clk),
      .rst_n(rst_n),
      .int8(cfg[BW_MX_F_INT8]),
      .a_vec(a_edge),
      .b_vec(b_edge),
      .first(first_read),
      .cap_valid(cap_line[3]),
      .cap_slot(slot_line[3]),
      .shift(shift),
      .head(head)
  );
endmodule
