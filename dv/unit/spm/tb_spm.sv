// Testbench for the scratchpad: reference memory, exact read latency and the grant bound.
module tb_spm;

  `include "bw_defs.vh"

  localparam LANES = BW_SPM_LANES;
  localparam AW = 13;
  localparam DW = 512;
  localparam SW = 64;
  localparam WORDS = 7168;
  localparam READ_LATENCY = 4;
  localparam GRANT_BOUND = 23;  // cycles with valid high and ready low

  typedef enum int {
    MODE_INIT,
    MODE_HAMMER,
    MODE_GROUPS,
    MODE_RANDOM
  } mode_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [LANES-1:0] req_valid = '0;
  wire [LANES-1:0] req_ready;
  logic [LANES-1:0] req_write = '0;
  logic [LANES*AW-1:0] req_addr = '0;
  logic [LANES*DW-1:0] req_wdata = '0;
  logic [LANES*SW-1:0] req_wstrb = '0;
  wire [LANES-1:0] rsp_valid;
  wire [LANES*DW-1:0] rsp_data;

  always #5 clk = !clk;

  bw_spm #(
      .LANES(LANES)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .lane_req_valid(req_valid),
      .lane_req_ready(req_ready),
      .lane_req_write(req_write),
      .lane_req_addr (req_addr),
      .lane_req_wdata(req_wdata),
      .lane_req_wstrb(req_wstrb),
      .lane_rsp_valid(rsp_valid),
      .lane_rsp_data (rsp_data)
  );

  // REFERENCE MODEL
  logic [DW-1:0] memory[WORDS];
  logic [WORDS-1:0] known = '0;
  int cycle = 0;
  int passed = 0;
  int failed = 0;
  int wait_cycles[LANES];
  int worst_wait = 0;
  int accepted_count = 0;
  int due_cycle[LANES][$];
  logic [DW-1:0] due_data[LANES][$];
  logic due_known[LANES][$];

  task automatic fail(string message);
    failed++;
    if (failed <= 20) $display("MISMATCH cycle %0d: %s", cycle, message);
  endtask

  function automatic logic [DW-1:0] merge(logic [DW-1:0] old, logic [DW-1:0] data,
                                          logic [SW-1:0] strobe);
    logic [DW-1:0] result = old;
    for (int i = 0; i < SW; i++) if (strobe[i]) result[i*8+:8] = data[i*8+:8];
    return result;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      if (req_ready != '0) fail("ready asserted in reset");
      for (int l = 0; l < LANES; l++) begin
        due_cycle[l].delete();
        due_data[l].delete();
        due_known[l].delete();
        wait_cycles[l] = 0;
      end
    end else begin
      for (int l = 0; l < LANES; l++) begin
        logic [AW-1:0] addr;
        addr = req_addr[l*AW+:AW];

        // responses
        if (rsp_valid[l]) begin
          if (due_cycle[l].size() == 0 || due_cycle[l][0] != cycle) begin
            fail($sformatf("lane %0d response not due", l));
          end else begin
            void'(due_cycle[l].pop_front());
            if (due_known[l].pop_front() && rsp_data[l*DW+:DW] !== due_data[l][0]) begin
              fail($sformatf("lane %0d read data", l));
            end else begin
              passed++;
            end
            void'(due_data[l].pop_front());
          end
        end else if (due_cycle[l].size() != 0 && due_cycle[l][0] == cycle) begin
          fail($sformatf("lane %0d response missing", l));
          void'(due_cycle[l].pop_front());
          void'(due_data[l].pop_front());
          void'(due_known[l].pop_front());
        end

        // acceptance and the grant bound
        if (req_valid[l] && !req_ready[l]) begin
          wait_cycles[l]++;
          if (wait_cycles[l] > worst_wait) worst_wait = wait_cycles[l];
          if (wait_cycles[l] > GRANT_BOUND) fail($sformatf("lane %0d waited past the bound", l));
        end else begin
          wait_cycles[l] = 0;
        end
        if (req_valid[l] && req_ready[l]) begin
          accepted_count++;
          if (req_write[l]) begin
            if (addr < WORDS) begin
              memory[addr] = merge(memory[addr], req_wdata[l*DW+:DW], req_wstrb[l*SW+:SW]);
              if (&req_wstrb[l*SW+:SW]) known[addr] = 1'b1;
            end
          end else begin
            due_cycle[l].push_back(cycle + READ_LATENCY);
            due_data[l].push_back((addr < WORDS) ? memory[addr] : '0);
            due_known[l].push_back((addr < WORDS) ? known[addr] : 1'b1);
          end
        end
      end
    end
    cycle++;
  end

  // LANE DRIVERS
  // The Gaussian lanes only read, lane k only words whose address ends in k.
  // The initial fill goes through the other lanes.
  function automatic bit gaussian_lane(int l);
    return l >= BW_LANE_GGU && l < BW_LANE_GGU + 4;
  endfunction

  localparam WRITERS = LANES - 4;
  localparam logic [LANES-1:0] SMP_LANES = LANES'(4'b1111) << BW_LANE_SMP;

  function automatic int writer_index(int l);
    return (l < BW_LANE_GGU) ? l : l - 4;
  endfunction

  mode_t mode = MODE_INIT;
  int init_next[LANES];
  int rate = 100;

  function automatic logic [DW-1:0] random_word();
    logic [DW-1:0] word;
    for (int i = 0; i < DW / 32; i++) word[i*32+:32] = $urandom;
    return word;
  endfunction

  function automatic logic [SW-1:0] random_strobe();
    logic [SW-1:0] strobe;
    strobe = {$urandom, $urandom};
    case ($urandom_range(0, 3))
      0: strobe = '1;
      1: strobe = '0;
      default: ;
    endcase
    return strobe;
  endfunction

  // Feature bank 0 of group 0 holds the words whose bits 12, 4:3 and 1:0 are zero.
  function automatic logic [AW-1:0] hammer_address();
    logic [7:0] row = 8'($urandom_range(0, 255));
    return {1'b0, row[7:1], 2'b00, row[0], 2'b00};
  endfunction

  task automatic new_request(int l);
    logic [AW-1:0] addr;
    logic write;
    logic [SW-1:0] strobe = '1;
    case (mode)
      MODE_INIT: begin
        if (init_next[l] >= WORDS) begin
          req_valid[l] = 1'b0;
          return;
        end
        addr = init_next[l];
        init_next[l] += WRITERS;
        write = 1'b1;
      end
      MODE_HAMMER: begin
        addr = hammer_address();
        write = $urandom_range(0, 1);
        strobe = {$urandom, $urandom};
      end
      MODE_GROUPS: begin
        addr = AW'($urandom_range(0, 4095));
        addr[4:3] = 2'(l - BW_LANE_SMP);
        write = 1'b0;
      end
      default: begin
        addr = ($urandom_range(0, 9) == 0) ? AW'($urandom_range(WORDS, 8191)) :
            AW'($urandom_range(0, WORDS - 1));
        if ($urandom_range(0, 3) == 0) addr = {addr[12:4], 2'b00, addr[1:0]};
        write = $urandom_range(0, 1);
        strobe = random_strobe();
      end
    endcase
    if (gaussian_lane(l)) begin
      addr[1:0] = 2'(l - BW_LANE_GGU);
      write = 1'b0;
    end
    req_valid[l] = 1'b1;
    req_write[l] = write;
    req_addr[l*AW+:AW] = addr;
    req_wdata[l*DW+:DW] = random_word();
    req_wstrb[l*SW+:SW] = strobe;
  endtask

  logic [LANES-1:0] active = '1;
  logic [LANES-1:0] req_ready_last = '0;

  always @(posedge clk) req_ready_last <= req_ready & req_valid;

  always @(negedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (!req_valid[l] || req_ready_last[l]) begin
        if (active[l] && rst_n && $urandom_range(0, 99) < rate) new_request(l);
        else req_valid[l] = 1'b0;
      end
    end
  end

  task automatic drain();
    active = '0;
    repeat (30) @(posedge clk);
  endtask

  task automatic phase(mode_t new_mode, logic [LANES-1:0] lanes, int percent, int cycles);
    int start_failed = failed;
    int start_passed = passed;
    mode = new_mode;
    rate = percent;
    worst_wait = 0;
    active = lanes;
    repeat (cycles) @(posedge clk);
    drain();
    $display("phase %s: %0d reads checked, worst wait %0d cycles, %0d failures", new_mode.name(),
             passed - start_passed, worst_wait, failed - start_failed);
  endtask

  // Reset falls after time zero so that the asynchronous reset sees an edge.
  initial begin
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // fill every word with full writes
    for (int l = 0; l < LANES; l++) init_next[l] = gaussian_lane(l) ? WORDS : writer_index(l);
    mode = MODE_INIT;
    active = '1;
    for (int l = 0; l < LANES; l++) wait (init_next[l] >= WORDS);
    drain();
    if (known != '1)
      fail($sformatf("initial fill incomplete, %0d words after %0d requests", $countones(known),
                     accepted_count));

    // every lane on one bank, half of them read-modify-writes
    phase(MODE_HAMMER, '1, 100, 4000);
    if (worst_wait < 10) fail("hammer phase did not load the bank");

    // the four sampler lanes read their own groups without waiting
    phase(MODE_GROUPS, SMP_LANES, 100, 1000);
    if (worst_wait != 0) fail("sampler group reads waited");

    // random traffic with backpressure from idle lanes
    phase(MODE_RANDOM, '1, 60, 20000);
    phase(MODE_RANDOM, '1, 100, 20000);

    // reset in mid traffic, then requests in the first cycle after it
    mode = MODE_RANDOM;
    rate = 100;
    active = '1;
    repeat (500) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    req_valid = '0;
    active = '0;
    repeat (3) @(negedge clk);
    known = '0;
    active = '1;
    rst_n = 1'b1;
    phase(MODE_RANDOM, '1, 100, 5000);

    $display("test-spm: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "scratchpad mismatches");
    $finish;
  end

endmodule
