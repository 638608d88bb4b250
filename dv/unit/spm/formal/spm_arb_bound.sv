// Grant bound of the scratchpad arbiter at four lanes and two banks.
module spm_arb_bound (
    input wire       clk,
    input wire [3:0] req_valid,
    input wire [7:0] req_bank,
    input wire [3:0] partial
);

  localparam LANES = 4;
  localparam BANKS = 2;
  localparam BW = 2;
  localparam BOUND = 1 + 2 * (LANES - 1);

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  wire [LANES-1:0] grant;
  reg  [BANKS-1:0] bank_busy = '0;
  reg  [LANES-1:0] in_range;
  reg  [LANES-1:0] busy;

  // The bank index serves as the key, and the bank past the last stands for an address outside.
  always @(*) begin
    for (int l = 0; l < LANES; l++) begin
      in_range[l] = req_bank[l*BW+:BW] < BANKS;
      busy[l] = in_range[l] && bank_busy[req_bank[l*BW+:BW]];
    end
  end

  bw_spm_arb #(
      .LANES(LANES),
      .KW   (BW)
  ) u_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_valid   (req_valid),
      .req_key     (req_bank),
      .req_in_range(in_range),
      .req_busy    (busy),
      .grant       (grant)
  );

  // A granted partial write makes its bank busy for one cycle.
  always @(posedge clk) begin
    for (int b = 0; b < BANKS; b++) begin
      bank_busy[b] <= 1'b0;
      for (int l = 0; l < LANES; l++)
      if (grant[l] && partial[l] && req_bank[l*BW+:BW] == b) bank_busy[b] <= 1'b1;
    end
  end

  reg [4:0] waited[LANES];
  reg [LANES-1:0] held = '0;
  reg [LANES*BW-1:0] held_bank;

  initial for (int l = 0; l < LANES; l++) waited[l] = 0;

  always @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      held[l] <= req_valid[l] && !grant[l];
      held_bank[l*BW+:BW] <= req_bank[l*BW+:BW];
      waited[l] <= (req_valid[l] && !grant[l]) ? waited[l] + 5'd1 : 5'd0;
    end
  end

  always @(*) begin
    for (int l = 0; l < LANES; l++) begin
      // requesters hold a refused request and its bank, and name a real bank
      if (held[l]) assume (req_valid[l] && req_bank[l*BW+:BW] == held_bank[l*BW+:BW]);
      assume (req_bank[l*BW+:BW] <= BANKS);
      if (!rst_n) assume (!req_valid[l]);
      assert (waited[l] <= BOUND);
    end
  end

endmodule
