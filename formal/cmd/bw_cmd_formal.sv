// Formal harness: the issue stage with a shadow of the operations in flight.
module bw_cmd_formal (
    input logic clk,
    input logic rst_n,
    input logic push_valid,
    input logic [5:0] opcode,
    input logic [2:0] pmask,
    input logic [17:0] spm_fields,  // six 3-bit base and length fields
    input logic seqf,
    input logic table_flag,
    input logic [2:0] dram_base,
    input logic [3:0] dram_bytes,
    input logic [4:0] op_ready,
    input logic [4:0] ret_valid,
    input logic [14:0] ret_tag,
    input logic [1:0] tile_path
);

  `include "bw_defs.vh"
  `include "bw_cmd.vh"

  // SMALL OPERATION SPACE
  // Ranges of up to 7 words at bases 0 to 7 and one system-memory range of up to
  // 15 bytes at 0 to 7, over every class, so that resources meet often.
  always_comb begin
    assume (opcode inside {6'h01, 6'h03, 6'h05, 6'h06, 6'h08, 6'h09, 6'h0C, 6'h10, 6'h11, 6'h12,
                           6'h13});
  end

  logic [127:0] instr;
  logic [127:0] ext;
  always_comb begin
    instr = '0;
    instr[5:0] = opcode;
    instr[8:6] = pmask;
    instr[18:16] = spm_fields[2:0];
    instr[31:29] = spm_fields[5:3];
    instr[44:42] = spm_fields[8:6];
    instr[57:55] = spm_fields[11:9];
    instr[70:68] = spm_fields[14:12];
    instr[83:81] = spm_fields[17:15];
    instr[101] = seqf;
    instr[102] = table_flag & (opcode == 6'h08);
    ext = '0;
    ext[2:0] = dram_base;
    ext[43:40] = dram_bytes;
  end

  // Resource block as the decoder builds it.
  logic [BW_RES_W-1:0] res;
  logic [40:0] dram_end;
  assign dram_end = {38'd0, dram_base} + {37'd0, dram_bytes};
  always_comb begin
    res = '0;
    res[BW_RES_RA_V] = instr[41:29] != 0;
    res[BW_RES_RA_S+:13] = instr[28:16];
    res[BW_RES_RA_E+:14] = instr[28:16] + instr[41:29];
    res[BW_RES_RB_V] = instr[67:55] != 0;
    res[BW_RES_RB_S+:13] = instr[54:42];
    res[BW_RES_RB_E+:14] = instr[54:42] + instr[67:55];
    res[BW_RES_W_V] = instr[93:81] != 0;
    res[BW_RES_W_S+:13] = instr[80:68];
    res[BW_RES_W_E+:14] = instr[80:68] + instr[93:81];
    res[BW_RES_DRAM_RD] = dram_bytes != 0 && (opcode == 6'h06 || opcode == 6'h08);
    res[BW_RES_DRAM_WR] = dram_bytes != 0 && (opcode == 6'h09 || opcode == 6'h13);
    res[BW_RES_DRAM_S+:40] = {37'd0, dram_base};
    res[BW_RES_DRAM_E+:41] = dram_end;
    res[BW_RES_HYP_RD] = opcode == 6'h06 && seqf;
    res[BW_RES_HYP_WR] = opcode == 6'h08 && instr[102];
    res[BW_RES_PATH_RD] = opcode == 6'h11 || opcode == 6'h13 || pmask != 0;
    res[BW_RES_PATH_WR] = opcode == 6'h10 || opcode == 6'h12;
    res[BW_RES_WRITER_WR] = opcode == 6'h13;
  end

  logic [2:0] unit;
  always_comb begin
    case (opcode)
      6'h01: unit = 3'd1;
      6'h03, 6'h05: unit = 3'd2;
      6'h06: unit = 3'd3;
      6'h08, 6'h09: unit = 3'd0;
      default: unit = 3'd4;
    endcase
  end

  logic [BW_DOP_W-1:0] push_data;
  always_comb begin
    push_data = '0;
    push_data[BW_DOP_DESC+:256] = {ext, instr};
    push_data[BW_DOP_UNIT+:3] = unit;
    push_data[BW_DOP_KIND+:2] = (opcode == 6'h0C) ? BW_KIND_FENCE : BW_KIND_OP;
    push_data[BW_DOP_RES+:BW_RES_W] = (opcode == 6'h0C) ? '0 : res;
  end

  // DUT
  logic push_ready;
  logic [4:0] op_valid;
  logic [255:0] op_desc;
  logic [2:0] op_tag;
  logic op_skip;
  logic [16:0] op_seq;
  logic [4:0] fault_code;
  logic [15:0] fault_index;
  logic fence_end, fence_frame, fault_known, empty, stall, wnote_valid;
  logic [15:0] fence_index;
  logic [ 2:0] retired;
  logic [12:0] wnote_spm_base, wnote_spm_len;
  logic [39:0] wnote_dram_base;
  logic [31:0] wnote_dram_bytes;

  bw_cmd_issue u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .run(1'b1),
      .abort(1'b0),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data(push_data),
      .op_valid(op_valid),
      .op_ready(op_ready),
      .op_desc(op_desc),
      .op_tag(op_tag),
      .op_skip(op_skip),
      .op_seq(op_seq),
      .ret_valid(ret_valid),
      .ret_tag(ret_tag),
      .ret_fault(25'd0),
      .tile_path(tile_path),
      .wnote_valid(wnote_valid),
      .wnote_spm_base(wnote_spm_base),
      .wnote_spm_len(wnote_spm_len),
      .wnote_dram_base(wnote_dram_base),
      .wnote_dram_bytes(wnote_dram_bytes),
      .fence_end(fence_end),
      .fence_frame(fence_frame),
      .fence_index(fence_index),
      .fault_known(fault_known),
      .fault_code(fault_code),
      .fault_index(fault_index),
      .empty(empty),
      .retired(retired),
      .stall(stall)
  );

  // RESET
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);
  always_comb if (started) assume (rst_n);

  // SHADOW OF THE OPERATIONS IN FLIGHT
  logic [7:0] live;
  logic [255:0] live_desc[8];
  logic issue;
  assign issue = |(op_valid & op_ready);

  // Units retire only live tags, and two units never retire the same tag.
  always_comb begin
    for (int u = 0; u < 5; u++) begin
      if (ret_valid[u]) assume (live[ret_tag[3*u+:3]]);
      for (int w = 0; w < u; w++)
      if (ret_valid[u] && ret_valid[w]) assume (ret_tag[3*u+:3] != ret_tag[3*w+:3]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= 8'd0;
    end else begin
      for (int u = 0; u < 5; u++) if (ret_valid[u]) live[ret_tag[3*u+:3]] <= 1'b0;
      if (issue) begin
        live[op_tag] <= 1'b1;
        live_desc[op_tag] <= op_desc;
      end
    end
  end

  function automatic logic hit(logic [12:0] a_base, logic [12:0] a_len, logic [12:0] b_base,
                               logic [12:0] b_len);
    return a_len != 0 && b_len != 0 && a_base < b_base + b_len && b_base < a_base + a_len;
  endfunction

  // An operation y must not run beside an older operation o that it depends on.
  function automatic logic depends(logic [255:0] y, logic [255:0] o);
    logic [5:0] yc, oc;
    logic y_dr, y_dw, o_dr, o_dw, y_pr, y_pw, o_pr, o_pw, y_hr, y_hw, o_hr, o_hw;
    logic [39:0] yb, ob;
    logic [31:0] yl, ol;
    yc   = y[5:0];
    oc   = o[5:0];
    yb   = y[167:128];
    yl   = y[199:168];
    ob   = o[167:128];
    ol   = o[199:168];
    y_dr = (yc == 6'h08 || yc == 6'h06) && yl != 0;
    y_dw = (yc == 6'h09 || yc == 6'h13) && yl != 0;
    o_dr = (oc == 6'h08 || oc == 6'h06) && ol != 0;
    o_dw = (oc == 6'h09 || oc == 6'h13) && ol != 0;
    y_hr = yc == 6'h06 && y[101];
    o_hr = oc == 6'h06 && o[101];
    y_hw = yc == 6'h08 && y[102];
    o_hw = oc == 6'h08 && o[102];
    y_pw = yc == 6'h10 || yc == 6'h12;
    o_pw = oc == 6'h10 || oc == 6'h12;
    y_pr = yc == 6'h11 || yc == 6'h13 || y[8:6] != 0;
    o_pr = oc == 6'h11 || oc == 6'h13 || o[8:6] != 0;
    return hit(
        y[28:16], y[41:29], o[80:68], o[93:81]
    ) || hit(
        y[54:42], y[67:55], o[80:68], o[93:81]
    ) || hit(
        y[80:68], y[93:81], o[28:16], o[41:29]
    ) || hit(
        y[80:68], y[93:81], o[54:42], o[67:55]
    ) || hit(
        y[80:68], y[93:81], o[80:68], o[93:81]
    ) || (((y_dr && o_dw) || (y_dw && (o_dr || o_dw))) && {1'b0, yb} < {1'b0, ob} + {9'd0, ol} &&
          {1'b0, ob} < {1'b0, yb} + {9'd0, yl}) || (y_hr && o_hw) || (y_hw && (o_hr || o_hw)) ||
        (y_pr && o_pw) || (y_pw && (o_pr || o_pw)) || (yc == 6'h13 && oc == 6'h13);
  endfunction

  // PROPERTIES
  // No issue while a producer or reader it depends on is in flight, and no
  // tag reused before it retires.
  always_comb begin
    if (rst_n && issue) begin
      assert (!live[op_tag]);
      for (int t = 0; t < 8; t++) assert (!(live[t] && depends(op_desc, live_desc[t])));
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      cover (issue && live != 8'd0);
      cover (issue && $countones(live) >= 3);
      cover (live == 8'hFF);
    end
  end

endmodule
