module spm_model #(
    parameter LANES = 2,
    parameter WORDS = 8192,
    parameter LAT   = 4
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [    LANES-1:0] req_valid,
    output logic [    LANES-1:0] req_ready,
    input  logic [    LANES-1:0] req_write,
    input  logic [ LANES*13-1:0] req_addr,
    input  logic [LANES*512-1:0] req_wdata,
    input  logic [ LANES*64-1:0] req_wstrb,
    output logic [    LANES-1:0] rsp_valid,
    output logic [LANES*512-1:0] rsp_data
);

  logic [511:0] mem[0:WORDS-1];
  int stall_pct;
  int seed;
  logic [LANES-1:0] pipe_valid[0:LAT-1];
  logic [511:0] pipe_data[0:LAT-1][0:LANES-1];
  longint reads;
  longint writes;

  initial begin
    string path;
    stall_pct = 0;
    seed = 1;
    reads = 0;
    writes = 0;
    void'($value$plusargs("stall=%d", stall_pct));
    void'($value$plusargs("seed=%d", seed));
    for (int i = 0; i < WORDS; i++) mem[i] = '0;
    if ($value$plusargs("mem_in=%s", path)) $readmemh(path, mem);
  end

  task automatic dump(input string path);
    $writememh(path, mem);
  endtask

  // backdoor write of the testbench's ring feeder
  task automatic poke(input int addr, input logic [511:0] data);
    mem[addr] = data;
  endtask

  // GRANTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) req_ready <= '0;
    else for (int l = 0; l < LANES; l++) req_ready[l] <= ($urandom_range(99) >= stall_pct);
  end

  // ACCESSES AND READ LATENCY
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < LAT; s++) pipe_valid[s] <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        logic [12:0] a;
        a = req_addr[l*13+:13];
        pipe_valid[0][l] <= req_valid[l] && req_ready[l] && !req_write[l];
        pipe_data[0][l]  <= mem[a];
        if (req_valid[l] && req_ready[l]) begin
          if (req_write[l]) begin
            for (int b = 0; b < 64; b++)
            if (req_wstrb[l*64+b]) mem[a][b*8+:8] <= req_wdata[l*512+b*8+:8];
            writes++;
          end else begin
            reads++;
          end
        end
      end
      for (int s = 1; s < LAT; s++) begin
        pipe_valid[s] <= pipe_valid[s-1];
        for (int l = 0; l < LANES; l++) pipe_data[s][l] <= pipe_data[s-1][l];
      end
    end
  end

  always_comb begin
    rsp_valid = pipe_valid[LAT-1];
    for (int l = 0; l < LANES; l++)
    rsp_data[l*512+:512] = pipe_valid[LAT-1][l] ? pipe_data[LAT-1][l] : {16{32'hDEADBEEF}};
  end

endmodule
