// Depth-cache search and lag, checked in simulation as the formal proofs state them.
module bw_dcache_formal_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        flush,
    input logic [ 7:0] lag,
    input logic [ 5:0] ham_thresh,
    input logic [ 8:0] hyps,
    input logic [ 1:0] log2r,
    input logic        sig_valid,
    input logic        sig_ready,
    input logic [31:0] sig_data,
    input logic [16:0] sig_seq,
    input logic        sig_null,
    input logic        fault_pending,
    input logic        commit_valid,
    input logic        commit_ready,
    input logic [16:0] commit_seq,
    input logic        commit_null,
    input logic [ 2:0] state,
    input logic [16:0] look_seq,
    input logic [31:0] look_sig,
    input logic [63:0] entry_valid,
    input logic [31:0] entry_sig    [0:63],
    input logic [11:0] entry_xi     [0:63],
    input logic        search_done,
    input logic [ 6:0] tree_min,
    input logic [ 5:0] tree_index,
    input logic        look_hit,
    input logic [ 8:0] win_push_data,
    input logic [29:0] queue_head,
    input logic        commit_void,
    input logic [31:0] commit_sig
);
  localparam [2:0] ST_APPLY = 3'd4;
  localparam [2:0] ST_LOOK = 3'd5;

  // SEARCH REFERENCE
  logic        [ 6:0] best;
  logic        [ 5:0] best_index;
  logic               any_valid;
  logic signed [13:0] start_ref;

  always_comb begin
    best = 7'h7F;
    best_index = 6'd0;
    any_valid = |entry_valid;
    for (int e = 63; e >= 0; e--) begin
      if (entry_valid[e] && {1'b0, 6'($countones(entry_sig[e] ^ look_sig))} <= best) begin
        best = {1'b0, 6'($countones(entry_sig[e] ^ look_sig))};
        best_index = 6'(e);
      end
    end
    start_ref = $signed({{2{entry_xi[best_index][11]}}, entry_xi[best_index]}) + 14'sd1 -
        $signed({5'd0, (hyps >> log2r) >> 1});
    if (start_ref < 0) start_ref = 14'sd0;
    if (start_ref > $signed({5'd0, hyps - (hyps >> log2r)}))
      start_ref = $signed({5'd0, hyps - (hyps >> log2r)});
  end

  // minimum distance, lowest index on ties, and the window of the winner
  assert property (@(posedge clk) disable iff (!rst_n)
                   search_done |-> tree_min == best && (!any_valid || tree_index == best_index));
  assert property (@(posedge clk) disable iff (!rst_n)
                   search_done |-> look_hit == (any_valid && best <= {1'b0, ham_thresh}));
  assert property (@(posedge clk) disable iff (!rst_n)
                   search_done |-> win_push_data == (look_hit ? {1'b1, start_ref[7:0]} : 9'd0));

  // LAG
  logic [16:0] applied;
  logic [32:0] lookup_sig     [0:255];  // null flag and signature by lookup number
  logic        commit_was_null[0:511];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) applied <= 17'd0;
    else if (flush) applied <= 17'd0;
    else if (state == ST_APPLY) applied <= applied + 17'd1;
  end

  always_ff @(posedge clk) begin
    if (sig_valid && sig_ready) lookup_sig[sig_seq[7:0]] <= {sig_null, sig_data};
    if (commit_valid && commit_ready) commit_was_null[commit_seq[8:0]] <= commit_null;
  end

  function automatic logic [16:0] look_after(input logic [16:0] seq, input logic [7:0] lag_value);
    return (seq >= {9'd0, lag_value}) ? seq - {9'd0, lag_value} + 17'd1 : 17'd0;
  endfunction

  wire [16:0] head_seq = queue_head[29:13];
  wire [32:0] head_lookup = lookup_sig[head_seq[7:0]];

  // The lag checks are off from the first cycle of a pending fault until the next flush, because
  // the cache drops commits then and the job is aborted. The applied count is cleared by the same
  // flush and needs no fault handling of its own.
  logic dropped;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) dropped <= 1'b0;
    else if (flush) dropped <= 1'b0;
    else if (fault_pending) dropped <= 1'b1;
  end

  wire lag_held = !dropped && !fault_pending;

  // a search sees commits 0 to n - L, all of them applied
  assert property (@(posedge clk) disable iff (!rst_n || flush)
                   state == ST_LOOK && lag_held |-> applied == look_after(
      look_seq, lag
  ));

  // commit m is applied by lookup m + L with the signature of lookup m
  assert property (@(posedge clk) disable iff (!rst_n || flush)
                   state == ST_APPLY && lag_held |-> head_seq == look_seq - {9'd0, lag});
  assert property (@(posedge clk) disable iff (!rst_n || flush)
                   state == ST_APPLY && lag_held |->
                   commit_void == (head_lookup[32] || commit_was_null[head_seq[8:0]]));
  assert property (@(posedge clk) disable iff (!rst_n || flush)
                   state == ST_APPLY && lag_held && !commit_void |-> commit_sig == head_lookup[31:0]);

endmodule

module bw_min_tree_formal_chk #(
    parameter N      = 64,
    parameter DW     = 6,
    parameter STAGES = 2,
    parameter IW     = 6
) (
    input logic            clk,
    input logic            rst_n,
    input logic            en,
    input logic [N*DW-1:0] in_vals,
    input logic            out_valid,
    input logic [  DW-1:0] out_min,
    input logic [  IW-1:0] out_idx
);
  logic [N*DW-1:0] history[0:STAGES];
  logic [DW-1:0] best;
  logic [IW-1:0] best_index;

  always_comb history[0] = in_vals;

  for (genvar stage = 1; stage <= STAGES; stage++) begin : g_stage
    always_ff @(posedge clk) if (en) history[stage] <= history[stage-1];
  end

  always_comb begin
    best = {DW{1'b1}};
    best_index = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (history[STAGES][i*DW+:DW] <= best) begin
        best = history[STAGES][i*DW+:DW];
        best_index = IW'(i);
      end
    end
  end

  // the minimum, and the lowest index that holds it
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_min == best && out_idx == best_index);

endmodule

bind bw_dcache_cam bw_dcache_formal_chk u_bw_dcache_formal_chk (.*);
bind bw_min_tree bw_min_tree_formal_chk #(
    .N     (N),
    .DW    (DW),
    .STAGES(STAGES),
    .IW    (IW)
) u_bw_min_tree_formal_chk (.*);
