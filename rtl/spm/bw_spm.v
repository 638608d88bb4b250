// Banked scratchpad with a full crossbar from its lanes to 28 banks.
module bw_spm #(
    parameter LANES = 13
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire [    LANES-1:0] lane_req_valid,
    output wire [    LANES-1:0] lane_req_ready,
    input  wire [    LANES-1:0] lane_req_write,
    input  wire [ 13*LANES-1:0] lane_req_addr,
    input  wire [512*LANES-1:0] lane_req_wdata,
    input  wire [ 64*LANES-1:0] lane_req_wstrb,
    output reg  [    LANES-1:0] lane_rsp_valid,
    output reg  [512*LANES-1:0] lane_rsp_data
);

  // The shared definitions hold far more than the scratchpad uses.
  `include "bw_defs.vh"

  localparam AW = BW_SPM_AW;
  localparam DW = BW_SPM_DW;
  localparam SW = BW_SPM_SW;
  localparam BANKS = 28;
  localparam BW = 5;  // bank index, BANKS means outside the scratchpad
  localparam RW = 8;  // row within a bank
  localparam [BW-1:0] NO_BANK = BANKS;
  localparam [BW-1:0] WGT_FIRST = 16;
  localparam [BW-1:0] TILE_FIRST = 24;
  localparam [AW-1:0] SPM_END = BW_SPM_WORDS;
  localparam KW = 8;  // arbitration key

  // ADDRESS DECODE
  wire [LANES*BW-1:0] lane_bank;
  wire [LANES*RW-1:0] lane_row;
  wire [LANES*KW-1:0] lane_key;
  wire [   LANES-1:0] lane_in_range;
  wire [   LANES-1:0] lane_busy;
  wire [   BANKS-1:0] bank_busy;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_decode
      wire [AW-1:0] addr = lane_req_addr[lane*AW+:AW];
      reg  [BW-1:0] bank;
      reg  [RW-1:0] row;

      always @(*) begin
        if (addr < BW_SPM_WGT_BASE) begin
          bank = {1'b0, addr[4:3], addr[1:0]};
          row  = {addr[11:5], addr[2]};
        end else if (addr < BW_SPM_TILE_BASE) begin
          bank = WGT_FIRST + {2'b00, addr[2:0]};
          row  = addr[10:3];
        end else if (addr < SPM_END) begin
          bank = TILE_FIRST + {3'b000, addr[1:0]};
          row  = addr[9:2];
        end else begin
          bank = NO_BANK;
          row  = {RW{1'b0}};
        end
      end

      assign lane_bank[lane*BW+:BW] = bank;
      assign lane_row[lane*RW+:RW]  = row;

      // The arbiter compares a key and looks up the busy bank straight from the address bits,
      // not from the bank index, because the ready path from the address missed the clock.
      wire in_feature = addr < BW_SPM_WGT_BASE;
      wire in_weight = !in_feature && (addr < BW_SPM_TILE_BASE);
      wire in_tile = !in_feature && !in_weight && (addr < SPM_END);
      wire [15:0] feature_busy = bank_busy[15:0];
      wire [7:0] weight_busy = bank_busy[23:16];
      wire [3:0] tile_busy = bank_busy[27:24];

      assign lane_key[lane*KW+:KW] = {
        in_feature, in_weight, in_tile, addr[4:3] & {2{in_feature}}, addr[2] & in_weight, addr[1:0]
      };
      assign lane_in_range[lane] = in_feature || in_weight || in_tile;
      assign lane_busy[lane] = (in_feature && feature_busy[{addr[4:3], addr[1:0]}]) ||
          (in_weight && weight_busy[addr[2:0]]) || (in_tile && tile_busy[addr[1:0]]);
    end
  endgenerate

  // ARBITRATION
  wire [LANES-1:0] accept;

  bw_spm_arb #(
      .LANES(LANES),
      .KW   (KW)
  ) u_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_valid   (lane_req_valid),
      .req_key     (lane_key),
      .req_in_range(lane_in_range),
      .req_busy    (lane_busy),
      .grant       (accept)
  );

  assign lane_req_ready = accept;

  // REQUEST CROSSBAR AND BANKS
  wire [BANKS*DW-1:0] bank_rdata;

  genvar bank, source;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire    [LANES-1:0] select;
      reg                 cmd_valid;
      reg                 cmd_write;
      reg     [   RW-1:0] cmd_row;
      reg     [   DW-1:0] cmd_wdata;
      reg     [   SW-1:0] cmd_wstrb;
      reg                 next_write;
      reg     [   RW-1:0] next_row;
      reg     [   DW-1:0] next_wdata;
      reg     [   SW-1:0] next_wstrb;
      integer             l;

      for (source = 0; source < LANES; source = source + 1) begin : g_select
        assign select[source] = accept[source] && (lane_bank[source*BW+:BW] == bank);
      end

      always @(*) begin
        next_write = 1'b0;
        next_row   = {RW{1'b0}};
        next_wdata = {DW{1'b0}};
        next_wstrb = {SW{1'b0}};
        for (l = 0; l < LANES; l = l + 1) begin
          next_write = next_write | (select[l] & lane_req_write[l]);
          next_row   = next_row | ({RW{select[l]}} & lane_row[l*RW+:RW]);
          next_wdata = next_wdata | ({DW{select[l]}} & lane_req_wdata[l*DW+:DW]);
          next_wstrb = next_wstrb | ({SW{select[l]}} & lane_req_wstrb[l*SW+:SW]);
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) cmd_valid <= 1'b0;
        else cmd_valid <= |select;
      end

      always @(posedge clk) begin
        if (|select) begin
          cmd_write <= next_write;
          cmd_row   <= next_row;
          cmd_wdata <= next_wdata;
          cmd_wstrb <= next_wstrb;
        end
      end

      bw_spm_bank #(
          .ROWS (256),
          .RW   (RW),
          .WIDTH(DW)
      ) u_bank (
          .clk      (clk),
          .rst_n    (rst_n),
          .cmd_valid(cmd_valid),
          .cmd_write(cmd_write),
          .cmd_row  (cmd_row),
          .cmd_wdata(cmd_wdata),
          .cmd_wstrb(cmd_wstrb),
          .busy     (bank_busy[bank]),
          .rdata    (bank_rdata[bank*DW+:DW])
      );
    end
  endgenerate

  // RESPONSE CROSSBAR
  // Each lane tracks its reads for three cycles and then takes the data from
  // the bank output register, so the response is four cycles after acceptance.
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_response
      reg [2:0] read_pipe;
      reg [BW-1:0] bank_pipe[0:2];
      wire [BW-1:0] source_bank = bank_pipe[2];
      wire [DW-1:0] data = (source_bank == NO_BANK) ? {DW{1'b0}} : bank_rdata[source_bank*DW+:DW];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          read_pipe <= 3'b000;
          lane_rsp_valid[lane] <= 1'b0;
        end else begin
          read_pipe <= {read_pipe[1:0], accept[lane] && !lane_req_write[lane]};
          lane_rsp_valid[lane] <= read_pipe[2];
        end
      end

      always @(posedge clk) begin
        bank_pipe[0] <= lane_bank[lane*BW+:BW];
        bank_pipe[1] <= bank_pipe[0];
        bank_pipe[2] <= bank_pipe[1];
        if (read_pipe[2]) lane_rsp_data[lane*DW+:DW] <= data;
      end
    end
  endgenerate

endmodule
