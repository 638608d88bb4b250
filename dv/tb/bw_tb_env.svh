class bw_tb_env;
  virtual bw_tb_ctl_if ctl;
  bw_tb_apb apb;
  bw_tb_mem mem;

  // RUN SETTINGS
  string test_name = "regs";
  string case_dir = "";
  string dump_path = "";
  string mismatch_path = "";
  int unsigned seed = 1;
  int job_timeout = 5_000_000;
  int case_cycles = 0;  // budget of the loaded case, from its meta.txt
  int scribble = 0;
  realtime half_period;
  logic [31:0] build_value;

  // RESULTS
  int checks = 0;
  int failures = 0;
  longint cycle = 0;
  longint irq_rise_edge = -1;  // clock edge after which irq last rose, counted as cycle
  bit finished = 0;

  // RING
  logic [39:0] ring_base;
  int ring_size;

  int unsigned tb_state;

  function new(virtual bw_tb_ctl_if ctl, bw_tb_apb apb, bw_tb_mem mem, realtime half_period,
               int unsigned seed);
    this.ctl = ctl;
    this.apb = apb;
    this.mem = mem;
    this.half_period = half_period;
    this.seed = seed;
    tb_state = 32'h1234_5678 ^ (seed * 32'h0101_0101);
    if (tb_state == 0) tb_state = 1;
  endfunction

  function int unsigned tb_random();
    tb_state ^= tb_state << 13;
    tb_state ^= tb_state >> 17;
    tb_state ^= tb_state << 5;
    return tb_state;
  endfunction

  // CHECKS
  function void fail(string message);
    failures++;
    $display("[%0d] FAIL %s", cycle, message);
    $fflush();
  endfunction

  function void check(bit ok, string message);
    checks++;
    if (!ok) fail(message);
  endfunction

  function void check_value(logic [31:0] got, logic [31:0] want, logic [31:0] mask, string what);
    checks++;
    if (((got ^ want) & mask) != 0 || $isunknown(got & mask))
      fail($sformatf("%s read %08h, expected %08h under mask %08h", what, got, want, mask));
  endfunction

  function void finish_run();
    if (finished) return;
    finished = 1;
    if (mem.protocol_errors > 0) fail($sformatf("%0d AXI protocol errors", mem.protocol_errors));
    checks += apb.checks;
    failures += apb.failures;
    $display("bw_tb %s: %0d checks, %0d failed, %0d cycles, read bursts %0d, write bursts %0d",
             test_name, checks, failures, cycle, mem.rd_bursts, mem.wr_bursts);
    if (failures > 0) $fatal(1, "bw_tb %s failed", test_name);
    $finish;
  endfunction

  // APB
  task apb_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                  input logic [3:0] strb, output logic [31:0] rdata, output logic slverr);
    apb.access(write, addr, wdata, strb, rdata, slverr);
  endtask

  task apb_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF, int idle = -1);
    apb.write(addr, data, strb, idle);
  endtask

  task apb_read(input logic [11:0] addr, output logic [31:0] data, input int idle = -1);
    apb.read(addr, data, idle);
  endtask

  task apb_expect(logic [11:0] addr, logic [31:0] want, logic [31:0] mask = '1, string what = "");
    apb.expect_value(addr, want, mask, what);
  endtask

  task cycles(int count);
    repeat (count) @(posedge ctl.clk);
  endtask

  // RESET
  task reset_assert();
    // asserted between edges, as an asynchronous reset arrives
    @(posedge ctl.clk);
    #(half_period / 3);
    ctl.rst_n = 1'b0;
  endtask

  // Released just after an edge. With access_first set, the setup phase of an APB read of
  // STATUS is driven in the first cycle with rst_n high.
  task reset_release(int count, bit access_first);
    logic [31:0] data;
    logic slverr;
    cycles(count);
    #(half_period / 8);
    ctl.rst_n = 1'b1;
    if (access_first) begin
      apb_access(0, REG_STATUS, 32'h0, 4'h0, data, slverr);
      check(slverr === 1'b0, "first APB access after reset: pslverr");
      check_value(data, 32'h0, '1, "STATUS in the first access after reset");
    end else begin
      cycles(1);
    end
  endtask

  // RING
  function logic [127:0] fence(bit end_job, bit frame = 0);
    logic [127:0] instr = '0;
    instr[5:0] = BW_OPC_FENCE;
    instr[BW_I_FENCE_END] = end_job;
    instr[BW_I_FENCE_FRAME] = frame;
    return instr;
  endfunction

  function logic [39:0] entry_addr(int index);
    return ring_base + 40'(16 * (index % ring_size));
  endfunction

  function void put_entry(int index, logic [127:0] instr);
    mem.poke_entry(entry_addr(index), instr);
  endfunction

  task set_ring(logic [39:0] base, int size, int head, int tail);
    ring_base = base;
    ring_size = size;
    apb_write(REG_RING_BASE_LO, base[31:0]);
    apb_write(REG_RING_BASE_HI, {24'd0, base[39:32]});
    apb_write(REG_RING_SIZE, size);
    apb_write(REG_RING_HEAD, head);
    apb_write(REG_RING_TAIL, tail);
  endtask

  task start_job();
    apb_write(REG_CTRL, 32'h1);
  endtask

  // Waits for irq, and ends the run when it does not come. In a batch of cases a missing
  // interrupt fails only the running case, which the next reset abandons.
  bit in_batch = 0;
  bit job_lost = 0;

  task wait_irq(int timeout);
    int waited = 0;
    while (!ctl.irq && waited < timeout) begin
      @(posedge ctl.clk);
      waited++;
    end
    if (!ctl.irq) begin
      fail($sformatf("watchdog: no interrupt within %0d cycles", timeout));
      if (in_batch) job_lost = 1;
      else finish_run();
    end
  endtask

  task clear_status();
    apb_write(REG_STATUS, 32'hFFFF_FFFF);
    apb_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  endtask

  `include "bw_tb_regs.svh"
  `include "bw_tb_jobs.svh"
  `include "bw_tb_status.svh"
  `include "bw_tb_case.svh"

  task run();
    case (test_name)
      "regs":  test_regs();
      "jobs":  test_jobs();
      "status": test_status();
      "reset": test_reset();
      "case":  test_case();
      "cases": test_cases();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    finish_run();
  endtask
endclass
