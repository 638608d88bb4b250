// Issue queue, scoreboard of eight in-flight slots, retire and precise fault tracking.
module bw_cmd_issue (
    clk,
    rst_n,
    clear,
    run,
    abort,
    push_valid,
    push_ready,
    push_data,
    op_valid,
    op_ready,
    op_desc,
    op_tag,
    op_skip,
    op_seq,
    ret_valid,
    ret_tag,
    ret_fault,
    tile_path,
    wring_full,
    wring_open,
    wring_rel,
    wnote_valid,
    wnote_spm_base,
    wnote_spm_len,
    wnote_dram_base,
    wnote_dram_bytes,
    fence_end,
    fence_frame,
    fence_index,
    fault_known,
    fault_code,
    fault_index,
    empty,
    retired,
    stall
);

  `include "bw_defs.vh"
  `include "bw_cmd.vh"

  localparam NS = BW_CMD_SLOTS;
  localparam NU = BW_CMD_UNITS;
  localparam IW = BW_CMD_IDX_W;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire run;
  input wire abort;

  // DECODED OPERATIONS
  input wire push_valid;
  output wire push_ready;
  input wire [BW_DOP_W-1:0] push_data;

  // ISSUE
  output wire [NU-1:0] op_valid;
  input wire [NU-1:0] op_ready;
  output wire [BW_DESC_W-1:0] op_desc;
  output wire [BW_TAG_W-1:0] op_tag;
  output wire op_skip;
  output wire [BW_SEQ_W-1:0] op_seq;

  // RETIRE
  input wire [NU-1:0] ret_valid;
  input wire [NU*BW_TAG_W-1:0] ret_tag;
  input wire [NU*BW_FAULT_W-1:0] ret_fault;
  input wire [1:0] tile_path;

  // WEIGHT RING SLOTS
  output wire [BW_CMD_RSLOTS-1:0] wring_full;
  output wire wring_open;  // a fault is pending, every slot may be read
  input wire [BW_CMD_RSLOTS-1:0] wring_rel;

  // WRITE NOTICE
  output reg wnote_valid;
  output reg [12:0] wnote_spm_base;
  output reg [12:0] wnote_spm_len;
  output reg [39:0] wnote_dram_base;
  output reg [31:0] wnote_dram_bytes;

  // FENCES AND FAULTS
  output reg fence_end;
  output reg fence_frame;
  output reg [15:0] fence_index;
  output reg fault_known;
  output wire [4:0] fault_code;
  output wire [15:0] fault_index;
  output wire empty;
  output wire [2:0] retired;
  output wire stall;

  // SCOREBOARD CONFLICT TEST
  function overlap;
    input [12:0] a_start;
    input [13:0] a_end;
    input [12:0] b_start;
    input [13:0] b_end;
    begin
      overlap = ({1'b0, a_start} < b_end) && ({1'b0, b_start} < a_end);
    end
  endfunction

  function dram_overlap;
    input [39:0] a_start;
    input [40:0] a_end;
    input [39:0] b_start;
    input [40:0] b_end;
    begin
      dram_overlap = ({1'b0, a_start} < b_end) && ({1'b0, b_start} < a_end);
    end
  endfunction

  // True when operation n, younger, must wait for operation s.
  function conflict;
    input [BW_RES_W-1:0] n;
    input [BW_RES_W-1:0] s;
    reg raw_a, raw_b, war_a, war_b, waw, dram, pseudo;
    begin
      raw_a = n[BW_RES_RA_V] & s[BW_RES_W_V] &
          overlap(n[BW_RES_RA_S+:13], n[BW_RES_RA_E+:14], s[BW_RES_W_S+:13], s[BW_RES_W_E+:14]);
      raw_b = n[BW_RES_RB_V] & s[BW_RES_W_V] &
          overlap(n[BW_RES_RB_S+:13], n[BW_RES_RB_E+:14], s[BW_RES_W_S+:13], s[BW_RES_W_E+:14]);
      war_a = n[BW_RES_W_V] & s[BW_RES_RA_V] &
          overlap(n[BW_RES_W_S+:13], n[BW_RES_W_E+:14], s[BW_RES_RA_S+:13], s[BW_RES_RA_E+:14]);
      // A ring load is ordered against a ring CONV's weight reads by the slot credit.
      war_b = n[BW_RES_W_V] & s[BW_RES_RB_V] & ~(n[BW_RES_RING_LD] & s[BW_RES_RING_CONV]) &
          overlap(n[BW_RES_W_S+:13], n[BW_RES_W_E+:14], s[BW_RES_RB_S+:13], s[BW_RES_RB_E+:14]);
      waw = n[BW_RES_W_V] & s[BW_RES_W_V] &
          overlap(n[BW_RES_W_S+:13], n[BW_RES_W_E+:14], s[BW_RES_W_S+:13], s[BW_RES_W_E+:14]);
      dram = ((n[BW_RES_DRAM_RD] & s[BW_RES_DRAM_WR]) |
              (n[BW_RES_DRAM_WR] & (s[BW_RES_DRAM_RD] | s[BW_RES_DRAM_WR]))) &
          dram_overlap(n[BW_RES_DRAM_S+:40], n[BW_RES_DRAM_E+:41], s[BW_RES_DRAM_S+:40],
                       s[BW_RES_DRAM_E+:41]);
      pseudo = (n[BW_RES_HYP_RD] & s[BW_RES_HYP_WR]) |
          (n[BW_RES_HYP_WR] & (s[BW_RES_HYP_RD] | s[BW_RES_HYP_WR])) |
          (n[BW_RES_PATH_RD] & s[BW_RES_PATH_WR]) |
          (n[BW_RES_PATH_WR] & (s[BW_RES_PATH_RD] | s[BW_RES_PATH_WR])) |
          (n[BW_RES_WRITER_WR] & s[BW_RES_WRITER_WR]);
      conflict = raw_a | raw_b | war_a | war_b | waw | dram | pseudo;
    end
  endfunction

  // DECODED QUEUE
  localparam QW = $clog2(BW_CMD_QUEUE);
  reg [BW_DOP_W-1:0] queue[0:BW_CMD_QUEUE-1];
  reg [QW-1:0] queue_wr;
  reg [QW-1:0] queue_rd;
  reg [QW:0] queue_count;

  wire queue_valid = queue_count != 0;
  wire [BW_DOP_W-1:0] next_op = queue[queue_rd];
  wire queue_pop;
  assign push_ready = queue_count != BW_CMD_QUEUE[QW:0];
  wire queue_push = push_valid & push_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr <= {QW{1'b0}};
      queue_rd <= {QW{1'b0}};
      queue_count <= {(QW + 1) {1'b0}};
    end else if (clear) begin
      queue_wr <= {QW{1'b0}};
      queue_rd <= {QW{1'b0}};
      queue_count <= {(QW + 1) {1'b0}};
    end else begin
      if (queue_push) queue_wr <= queue_wr + 1'b1;
      if (queue_pop) queue_rd <= queue_rd + 1'b1;
      queue_count <= queue_count + {{QW{1'b0}}, queue_push} - {{QW{1'b0}}, queue_pop};
    end
  end

  always @(posedge clk) begin
    if (queue_push) queue[queue_wr] <= push_data;
  end

  // IN-FLIGHT SLOTS
  reg [NS-1:0] slot_valid;
  reg [BW_RES_W-1:0] slot_res[0:NS-1];
  reg [IW-1:0] slot_idx[0:NS-1];
  reg [15:0] slot_ring[0:NS-1];
  reg [IW-1:0] issue_count;

  // HEAD OPERATION
  reg head_valid;
  reg [BW_DOP_W-1:0] head;
  reg [NS-1:0] head_wait;  // slots the head must see retire

  wire [1:0] head_kind = head[BW_DOP_KIND+:2];
  wire [BW_RES_W-1:0] head_res = head[BW_DOP_RES+:BW_RES_W];
  wire [BW_INSTR_W-1:0] head_instr = head[BW_DOP_DESC+:BW_INSTR_W];
  wire [2:0] head_pmask = head_instr[BW_I_PMASK+:3];

  reg fence_pass;

  // OUTPUT REGISTER
  reg out_valid;
  reg [BW_DESC_W-1:0] out_desc;
  reg [BW_TAG_W-1:0] out_tag;
  reg out_skip;
  reg [BW_SEQ_W-1:0] out_seq;
  reg [2:0] out_unit;
  reg out_wnote;
  reg [12:0] out_w_base;
  reg [12:0] out_w_len;
  reg [39:0] out_dram_base;
  reg [31:0] out_dram_bytes;

  wire [NU-1:0] out_onehot;
  wire out_accept = |(out_onehot & op_ready);

  // FAULT PENDING
  reg pend_valid;
  reg [IW-1:0] pend_idx;
  reg [4:0] pend_code;
  reg [15:0] pend_ring;

  // FREE SLOT
  reg [BW_TAG_W-1:0] free_slot;
  reg free_any;
  integer fi;
  always @(*) begin
    free_slot = {BW_TAG_W{1'b0}};
    free_any  = 1'b0;
    for (fi = NS - 1; fi >= 0; fi = fi - 1) begin
      if (!slot_valid[fi]) begin
        free_slot = fi[BW_TAG_W-1:0];
        free_any  = 1'b1;
      end
    end
  end

  // RING SLOT STATE
  localparam [1:0] WS_FULL = 2'd0;
  localparam [1:0] WS_FREE = 2'd1;
  localparam [1:0] WS_LOADING = 2'd2;
  reg [1:0] wstate[0:BW_CMD_RSLOTS-1];
  wire [1:0] head_rslot = head_res[BW_RES_RSLOT+:2];
  wire ring_wait = head_res[BW_RES_RING_LD] & (wstate[head_rslot] != WS_FREE);

  // HEAD DECISIONS
  wire head_blocked = |(head_wait & slot_valid) | ring_wait;
  wire head_go = head_valid & run & ~pend_valid & ~abort;
  wire head_issue = head_go & (head_kind == BW_KIND_OP) & ~head_blocked & free_any &
      (~out_valid | out_accept);
  wire drained = (slot_valid == {NS{1'b0}}) & ~out_valid;
  wire head_fence = head_go & (head_kind == BW_KIND_FENCE) & drained;
  wire head_fault = head_go & (head_kind == BW_KIND_FAULT);
  wire head_leave = head_issue | head_fence | head_fault;
  assign queue_pop = queue_valid & (~head_valid | head_leave) & ~clear;
  assign stall = head_go & (head_kind == BW_KIND_OP) & head_blocked;

  // Compare the next operation with every slot now, and with the head in case
  // the head takes a slot in this same cycle.
  reg [NS-1:0] next_wait;
  integer ci;
  always @(*) begin
    for (ci = 0; ci < NS; ci = ci + 1)
    next_wait[ci] = slot_valid[ci] & conflict(next_op[BW_DOP_RES+:BW_RES_W], slot_res[ci]);
    if (head_issue && conflict(next_op[BW_DOP_RES+:BW_RES_W], head_res))
      next_wait[free_slot] = 1'b1;
  end

  // A path other than L0, L1 or Full skips every predicated operation.
  reg path_on;
  always @(*) begin
    case (tile_path)
      BW_PATH_L0: path_on = head_pmask[0];
      BW_PATH_L1: path_on = head_pmask[1];
      BW_PATH_FULL: path_on = head_pmask[2];
      default: path_on = 1'b0;
    endcase
  end
  wire path_skip = (head_pmask != 3'd0) & ~path_on;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid  <= 1'b0;
      head_wait   <= {NS{1'b0}};
      out_valid   <= 1'b0;
      issue_count <= {IW{1'b0}};
      fence_pass  <= 1'b0;
      fence_end   <= 1'b0;
      fence_frame <= 1'b0;
      fence_index <= 16'd0;
      wnote_valid <= 1'b0;
    end else begin
      fence_pass  <= head_fence;
      fence_end   <= head_fence & head_instr[BW_I_FENCE_END];
      fence_frame <= head_fence & head_instr[BW_I_FENCE_FRAME];
      if (head_fence) fence_index <= head[BW_DOP_RING+:16];
      wnote_valid <= out_accept & out_wnote;
      if (clear) begin
        head_valid <= 1'b0;
        out_valid  <= 1'b0;
      end else begin
        if (queue_pop) begin
          head_valid <= 1'b1;
          head_wait  <= next_wait;
        end else if (head_leave) begin
          head_valid <= 1'b0;
        end
        if (head_issue) begin
          out_valid   <= 1'b1;
          issue_count <= issue_count + 1'b1;
        end else if (out_accept || abort) begin
          out_valid <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (queue_pop) head <= next_op;
    if (head_issue) begin
      out_desc <= head[BW_DOP_DESC+:BW_DESC_W];
      out_tag <= free_slot;
      out_skip <= path_skip;
      out_seq <= head[BW_DOP_SEQ+:BW_SEQ_W];
      out_unit <= head[BW_DOP_UNIT+:3];
      out_wnote <= head_res[BW_RES_W_V] | head_res[BW_RES_DRAM_WR];
      out_w_base <= head_res[BW_RES_W_V] ? head_res[BW_RES_W_S+:13] : 13'd0;
      out_w_len <= head_res[BW_RES_W_V] ? head_instr[BW_I_W_LEN+:13] : 13'd0;
      out_dram_base <= head_res[BW_RES_DRAM_WR] ? head_res[BW_RES_DRAM_S+:40] : 40'd0;
      out_dram_bytes <= head_res[BW_RES_DRAM_WR] ? head[BW_DOP_DESC+BW_INSTR_W+BW_X_DRAM_BYTES+:32] :
          32'd0;
    end
    if (out_accept) begin
      wnote_spm_base <= out_w_base;
      wnote_spm_len <= out_w_len;
      wnote_dram_base <= out_dram_base;
      wnote_dram_bytes <= out_dram_bytes;
    end
  end

  genvar ui;
  generate
    for (ui = 0; ui < NU; ui = ui + 1) begin : g_op_valid
      assign out_onehot[ui] = out_valid & ~abort & (out_unit == ui);
    end
  endgenerate

  assign op_valid = out_onehot;
  assign op_desc  = out_desc;
  assign op_tag   = out_tag;
  assign op_skip  = out_skip;
  assign op_seq   = out_seq;

  // RETIRE REGISTERS
  reg [NU-1:0] r_valid;
  reg [NU*BW_TAG_W-1:0] r_tag;
  reg [NU*BW_FAULT_W-1:0] r_fault;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) r_valid <= {NU{1'b0}};
    else r_valid <= ret_valid & {NU{~abort}};
  end

  always @(posedge clk) begin
    r_tag   <= ret_tag;
    r_fault <= ret_fault;
  end

  // OLDEST FAULT
  // Ages count back from the next issue index, so larger is older; at most
  // nine indices are live, which the 5-bit difference covers. Candidate 0 is
  // the pending fault and candidate 1 + u the retire of unit u. Every pair is
  // compared at once and the single winner drives a one-hot select, because a
  // chain of five compare-and-select steps did not fit the cycle.
  localparam NC = NU + 1;

  function [4:0] lowest_bit;
    input [4:0] bits;
    begin
      lowest_bit = bits & (~bits + 5'd1);
    end
  endfunction

  reg [NC-1:0] cand_valid;
  reg [IW-1:0] cand_idx[0:NC-1];
  reg [IW-1:0] cand_age[0:NC-1];
  reg [4:0] cand_code[0:NC-1];
  reg [15:0] cand_ring[0:NC-1];
  reg [BW_TAG_W-1:0] cand_tag;
  reg [4:0] cand_fault;
  integer ri;

  always @(*) begin
    cand_valid[0] = pend_valid;
    cand_idx[0]   = pend_idx;
    cand_code[0]  = pend_code;
    cand_ring[0]  = pend_ring;
    for (ri = 0; ri < NU; ri = ri + 1) begin
      cand_tag = r_tag[ri*BW_TAG_W+:BW_TAG_W];
      cand_fault = r_fault[ri*BW_FAULT_W+:BW_FAULT_W];
      cand_valid[ri+1] = r_valid[ri] && cand_fault != 5'd0;
      cand_idx[ri+1] = slot_idx[cand_tag];
      cand_code[ri+1] = lowest_bit(cand_fault);
      cand_ring[ri+1] = slot_ring[cand_tag];
    end
    for (ri = 0; ri < NC; ri = ri + 1) cand_age[ri] = issue_count - cand_idx[ri];
  end

  // On equal ages the lower candidate wins, as in a scan from candidate 0.
  reg [NC-1:0] cand_win;
  integer wi;
  integer wj;
  always @(*) begin
    for (wi = 0; wi < NC; wi = wi + 1) begin
      cand_win[wi] = cand_valid[wi];
      for (wj = 0; wj < NC; wj = wj + 1) begin
        if (wj < wi && cand_valid[wj] && cand_age[wj] >= cand_age[wi]) cand_win[wi] = 1'b0;
        if (wj > wi && cand_valid[wj] && cand_age[wj] > cand_age[wi]) cand_win[wi] = 1'b0;
      end
    end
  end

  reg best_valid;
  reg [IW-1:0] best_idx;
  reg [4:0] best_code;
  reg [15:0] best_ring;
  always @(*) begin
    best_valid = |cand_valid;
    best_idx   = {IW{1'b0}};
    best_code  = 5'd0;
    best_ring  = 16'd0;
    for (ri = 0; ri < NC; ri = ri + 1) begin
      best_idx  = best_idx | ({IW{cand_win[ri]}} & cand_idx[ri]);
      best_code = best_code | ({5{cand_win[ri]}} & cand_code[ri]);
      best_ring = best_ring | ({16{cand_win[ri]}} & cand_ring[ri]);
    end
    if (head_fault && !best_valid) begin
      best_valid = 1'b1;
      best_idx   = issue_count;
      best_code  = head[BW_DOP_CODE+:5];
      best_ring  = head[BW_DOP_RING+:16];
    end
  end

  // The fault is known once no slot older than it is still in flight.
  reg older_live;
  integer oi;
  always @(*) begin
    older_live = 1'b0;
    for (oi = 0; oi < NS; oi = oi + 1)
    if (slot_valid[oi] && (issue_count - slot_idx[oi]) > (issue_count - pend_idx))
      older_live = 1'b1;
  end

  // SLOT UPDATE
  reg [NS-1:0] slot_free;
  integer ti;
  always @(*) begin
    slot_free = {NS{1'b0}};
    for (ti = 0; ti < NU; ti = ti + 1)
    if (r_valid[ti]) slot_free[r_tag[ti*BW_TAG_W+:BW_TAG_W]] = 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid <= {NS{1'b0}};
      pend_valid <= 1'b0;
      pend_idx <= {IW{1'b0}};
      pend_code <= 5'd0;
      pend_ring <= 16'd0;
      fault_known <= 1'b0;
    end else if (clear) begin
      slot_valid  <= {NS{1'b0}};
      pend_valid  <= 1'b0;
      fault_known <= 1'b0;
    end else begin
      slot_valid <= (slot_valid & ~slot_free) | ({{(NS - 1) {1'b0}}, head_issue} << free_slot);
      pend_valid <= best_valid;
      pend_idx <= best_idx;
      pend_code <= best_code;
      pend_ring <= best_ring;
      fault_known <= pend_valid & ~older_live;
    end
  end

  always @(posedge clk) begin
    if (head_issue) begin
      slot_res[free_slot]  <= head_res;
      slot_idx[free_slot]  <= issue_count;
      slot_ring[free_slot] <= head[BW_DOP_RING+:16];
    end
  end

  // RING SLOT UPDATE
  // A ring load makes its slot loading at issue and full at retire, and a release from the
  // MAC array frees it. Every slot counts as full outside a ring segment, and a cold ring CONV
  // frees all four when it issues. Nothing else touches the slots then, because it is the first
  // ring operation since the last FENCE or START.
  wire cold_issue = head_issue & head_res[BW_RES_RING_CONV] & head_instr[BW_I_WCOLD];
  reg [BW_CMD_RSLOTS-1:0] ring_loaded;
  reg [BW_RES_W-1:0] ret_res;
  integer li;
  always @(*) begin
    ring_loaded = {BW_CMD_RSLOTS{1'b0}};
    ret_res = {BW_RES_W{1'b0}};
    for (li = 0; li < NU; li = li + 1) begin
      ret_res = slot_res[r_tag[li*BW_TAG_W+:BW_TAG_W]];
      if (r_valid[li] && ret_res[BW_RES_RING_LD]) ring_loaded[ret_res[BW_RES_RSLOT+:2]] = 1'b1;
    end
  end

  genvar rs;
  generate
    for (rs = 0; rs < BW_CMD_RSLOTS; rs = rs + 1) begin : g_wslot
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) wstate[rs] <= WS_FULL;
        else if (clear || head_fence) wstate[rs] <= WS_FULL;
        else if (cold_issue) wstate[rs] <= WS_FREE;
        else if (head_issue && head_res[BW_RES_RING_LD] && (head_rslot == rs))
          wstate[rs] <= WS_LOADING;
        else if (ring_loaded[rs]) wstate[rs] <= WS_FULL;
        else if (wring_rel[rs]) wstate[rs] <= WS_FREE;
      end
      assign wring_full[rs] = wstate[rs] == WS_FULL;
    end
  endgenerate

  // A pending fault stops issue, so a ring CONV older than it could wait for a ring load that
  // never issues. The slots are opened instead, and the job's memory is unspecified after the
  // abort anyway.
  assign wring_open = pend_valid;

  assign fault_code = pend_code;
  assign fault_index = pend_ring;
  assign empty = drained & ~head_valid & ~queue_valid;
  wire unused_ok = &{1'b0, next_op[BW_DOP_RES-1:0]};

  assign retired = {2'd0, fence_pass} + {2'd0, r_valid[0]} + {2'd0, r_valid[1]} + {2'd0, r_valid[2]} +
      {2'd0, r_valid[3]} + {2'd0, r_valid[4]};

endmodule
