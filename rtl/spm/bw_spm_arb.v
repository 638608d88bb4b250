// Aging arbiter for all scratchpad banks: the oldest waiting lane of a bank wins.
module bw_spm_arb #(
    parameter LANES = 10,
    parameter KW    = 8    // bank key bits
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire [   LANES-1:0] req_valid,
    input  wire [LANES*KW-1:0] req_key,       // equal exactly when two lanes in range share a bank
    input  wire [   LANES-1:0] req_in_range,
    input  wire [   LANES-1:0] req_busy,      // the lane's bank is busy
    output wire [   LANES-1:0] grant
);

  // WAITING STATE
  reg                    alive;  // low in reset so nothing is granted
  reg  [      LANES-1:0] pending;  // presented and refused last cycle
  reg  [LANES*LANES-1:0] older;  // bit i*LANES+j: lane i waits longer than lane j
  wire [LANES*LANES-1:0] beats;

  genvar i, j;
  generate
    for (i = 0; i < LANES; i = i + 1) begin : g_order
      for (j = 0; j < LANES; j = j + 1) begin : g_pair
        if (i == j) begin : g_self
          assign beats[i*LANES+j] = 1'b0;
        end else begin : g_other
          localparam INDEX_FIRST = (i < j) ? 1'b1 : 1'b0;
          assign beats[i*LANES+j] = (pending[i] && pending[j]) ? older[i*LANES+j]
                                  : (pending[i] || pending[j]) ? pending[i] : INDEX_FIRST;
        end
      end
    end
  endgenerate

  // GRANTS
  generate
    for (i = 0; i < LANES; i = i + 1) begin : g_grant
      wire [KW-1:0] key = req_key[i*KW+:KW];
      wire [LANES-1:0] blocked_by;

      for (j = 0; j < LANES; j = j + 1) begin : g_rival
        if (i == j) begin : g_self
          assign blocked_by[j] = 1'b0;
        end else begin : g_other
          assign blocked_by[j] = req_valid[j] && (req_key[j*KW+:KW] == key) && !beats[i*LANES+j];
        end
      end

      assign grant[i] = alive && req_valid[i] && !req_busy[i] && (!req_in_range[i] || !(|blocked_by));
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive   <= 1'b0;
      pending <= {LANES{1'b0}};
      older   <= {(LANES * LANES) {1'b0}};
    end else begin
      alive   <= 1'b1;
      pending <= req_valid & ~grant;
      older   <= beats;
    end
  end

endmodule
