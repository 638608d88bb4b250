// Register block testbench: APB tasks against a register model written from the map.
`timescale 1ns / 1ps
module tb_reg;

  `include "bw_defs.vh"
  `include "bw_job.vh"

  localparam MX_DIM = 16;
  localparam GGU_PIPES = 8;

  bit clk = 0;
  bit rst_n = 1;
  initial #0.2 rst_n = 0;
  always #1 clk = ~clk;

  int seed;
  int errors = 0;
  int passed_tests = 0;
  int failed_tests = 0;

  // DUT PORTS
  logic apb_psel = 0;
  logic apb_penable = 0;
  logic apb_pwrite = 0;
  logic [11:0] apb_paddr = 0;
  logic [31:0] apb_pwdata = 0;
  logic [3:0] apb_pstrb = 0;
  logic [2:0] apb_pprot = 0;
  wire [31:0] apb_prdata;
  wire apb_pready;
  wire apb_pslverr;
  wire irq;
  wire [BW_JOB_W-1:0] job_cfg;
  wire job_start;
  wire [39:0] ring_base;
  wire [16:0] ring_size;
  wire [15:0] ring_tail;
  wire ring_head_wr_valid;
  wire [15:0] ring_head_wr_data;
  logic cmd_busy = 0;
  logic [15:0] cmd_head = 16'h0123;
  logic cmd_done = 0;
  logic cmd_fault = 0;
  logic [4:0] cmd_fault_code = 0;
  logic [15:0] cmd_fault_index = 0;
  logic [2*BW_PERF_N-1:0] perf_inc = 0;

  bw_reg #(
      .MX_DIM(MX_DIM),
      .GGU_PIPES(GGU_PIPES)
  ) dut (
      .*
  );

  task automatic fail(input string msg);
    errors++;
    $display("ERROR [%0t] %s", $time, msg);
  endtask

  // ============================================================
  // REGISTER MODEL
  // ============================================================
  typedef enum {
    RO,
    RW,
    WO,
    W1C,
    JOB
  } access_t;
  typedef struct {
    access_t access;
    bit [31:0] mask;  // implemented bits
    bit [31:0] reset;
  } reg_t;

  reg_t map[int];  // by byte offset
  bit [31:0] perf_model[BW_PERF_N];
  bit [31:0] value[int];
  int job_order[$];  // job register offsets in shadow order

  function automatic void add(int offset, access_t a, bit [31:0] mask, bit [31:0] reset);
    map[offset] = '{access : a, mask: mask, reset: reset};
  endfunction

  function automatic void build_map();
    add('h000, RO, '1, 32'h42573347);
    add('h004, RO, '1, 32'h00010000);
    add('h008, RO, '1, {8'd0, 8'(GGU_PIPES), 8'(MX_DIM), 5'd0, 3'b111});
    add('h010, WO, 0, 0);
    add('h014, W1C, 32'h1F2, 0);
    add('h018, RO, 32'hFFFF, 0);
    add('h01C, RW, 3, 0);
    add('h020, W1C, 3, 0);
    add('h030, RW, 32'hFFFFFE00, 0);
    add('h034, RW, 32'hFF, 0);
    add('h038, RW, 32'h1FFFF, 32'h100);
    add('h03C, RO, 32'hFFFF, 0);  // reads the command processor head
    add('h040, RW, 32'hFFFF, 0);
    for (int i = 0; i < 14; i++) add('h080 + 4 * i, RO, '1, 0);
    add('h100, JOB, 7, 2);
    add('h104, JOB, 32'h01FF01FF, 32'h00200020);
    add('h108, JOB, 32'h1FF, 32);
    add('h10C, JOB, 32'h1FF, 16);
    add('h110, JOB, 3, 1);
    add('h114, JOB, 7, 2);
    add('h118, JOB, 32'h3F, 16);
    add('h11C, JOB, 3, 0);
    add('h120, JOB, 32'hFF, 64);
    add('h124, JOB, 32'h3F, 2);
    for (int i = 0; i < 4; i++) add('h130 + 4 * i, JOB, '1, 0);
    add('h140, JOB, '1, 32'h3E4CCCCD);
    add('h144, JOB, '1, 32'h3DCCCCCD);
    add('h148, JOB, '1, 32'h40000000);
    add('h14C, JOB, '1, 32'h3F800000);
    add('h150, JOB, '1, 32'h3F800000);
    add('h154, JOB, '1, 32'h35800000);
    add('h158, JOB, '1, 32'h33800000);
    for (int i = 0; i < 3; i++) begin
      add('h160 + 8 * i, JOB, 32'hFFFFFFC0, 0);
      add('h164 + 8 * i, JOB, 32'hFF, 0);
    end
    for (int i = 0; i < 16; i++) add('h180 + 4 * i, JOB, '1, 0);
    for (int v = 0; v < 4; v++)
    for (int k = 0; k < 12; k++) add('h200 + 'h40 * v + 4 * k, JOB, '1, 0);
  endfunction

  function automatic void reset_model();
    foreach (map[a]) value[a] = map[a].reset;
  endfunction

  function automatic bit [31:0] strobe_mask(bit [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // Expected shadow bank from the model, field by field.
  function automatic bit [BW_JOB_W-1:0] expected_cfg();
    bit [BW_JOB_W-1:0] c = '0;
    c[BW_JOB_VIEWS+:3] = value['h100][2:0];
    c[BW_JOB_MAP_W+:9] = value['h104][8:0];
    c[BW_JOB_MAP_H+:9] = value['h104][24:16];
    c[BW_JOB_CHANNELS+:9] = value['h108][8:0];
    c[BW_JOB_HYPS+:9] = value['h10C][8:0];
    c[BW_JOB_LOG2R+:2] = value['h110][1:0];
    c[BW_JOB_LOG2T+:3] = value['h114][2:0];
    c[BW_JOB_SIG_K+:6] = value['h118][5:0];
    c[BW_JOB_SH_DEG+:2] = value['h11C][1:0];
    c[BW_JOB_LAG+:8] = value['h120][7:0];
    c[BW_JOB_HAM_THRESH+:6] = value['h124][5:0];
    c[BW_JOB_INVD_BASE+:32] = value['h130];
    c[BW_JOB_INVD_STEP+:32] = value['h134];
    c[BW_JOB_INVD_SCALE+:32] = value['h138];
    c[BW_JOB_INVD_OFFSET+:32] = value['h13C];
    c[BW_JOB_TAU_F+:32] = value['h140];
    c[BW_JOB_TAU_D+:32] = value['h144];
    c[BW_JOB_BETA_X+:32] = value['h148];
    c[BW_JOB_BETA_F+:32] = value['h14C];
    c[BW_JOB_BETA_D+:32] = value['h150];
    c[BW_JOB_EPSILON+:32] = value['h154];
    c[BW_JOB_QUAT_THRESH+:32] = value['h158];
    c[BW_JOB_REC_BASE+:40] = {value['h164][7:0], value['h160]};
    c[BW_JOB_TILE_TAB_BASE+:40] = {value['h16C][7:0], value['h168]};
    c[BW_JOB_PIX_TAB_BASE+:40] = {value['h174][7:0], value['h170]};
    c[BW_JOB_REF_INV_FX+:32] = value['h180];
    c[BW_JOB_REF_INV_FY+:32] = value['h184];
    c[BW_JOB_REF_CX+:32] = value['h188];
    c[BW_JOB_REF_CY+:32] = value['h18C];
    for (int i = 0; i < 9; i++) c[BW_JOB_REF_ROT+32*i+:32] = value['h190+4*i];
    for (int i = 0; i < 3; i++) c[BW_JOB_REF_TRANS+32*i+:32] = value['h1B4+4*i];
    for (int v = 0; v < 4; v++) begin
      for (int k = 0; k < 9; k++) c[BW_JOB_HOMO_M+288*v+32*k+:32] = value['h200+'h40*v+4*k];
      for (int k = 0; k < 3; k++) c[BW_JOB_HOMO_B+96*v+32*k+:32] = value['h224+'h40*v+4*k];
    end
    return c;
  endfunction

  // ============================================================
  // APB TASKS
  // ============================================================
  // Inputs change at the falling edge, so the slave samples them cleanly. A chained
  // access starts in the cycle after the previous access phase, with no idle cycle.
  task automatic apb_access(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
                            output bit [31:0] rdata, output bit err, input bit chain = 0);
    if (!chain) @(negedge clk);
    apb_psel = 1;
    apb_penable = 0;
    apb_pwrite = write;
    apb_paddr = addr;
    apb_pwdata = wdata;
    apb_pstrb = write ? strb : 4'd0;
    apb_pprot = 3'($urandom_range(7));
    @(negedge clk);
    apb_penable = 1;
    do @(posedge clk); while (!apb_pready);
    rdata = apb_prdata;
    err   = apb_pslverr;
    @(negedge clk);
    apb_psel = 0;
    apb_penable = 0;
    apb_pwdata = $urandom;
    apb_paddr = $urandom;
  endtask

  task automatic apb_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF, bit chain = 0);
    bit [31:0] r;
    bit err;
    bit mapped = map.exists(addr);
    apb_access(1, addr, data, strb, r, err, chain);
    if (err != !mapped) fail($sformatf("write %h: pslverr %0d", addr, err));
    if (mapped) begin
      bit [31:0] m = map[addr].mask & strobe_mask(strb);
      case (map[addr].access)
        RW, JOB: value[addr] = (value[addr] & ~m) | (data & m);
        W1C: value[addr] = value[addr] & ~(data & m);
        default: ;
      endcase
    end
  endtask

  task automatic apb_read(bit [11:0] addr, output bit [31:0] data, input bit chain = 0);
    bit err;
    apb_access(0, addr, 0, 0, data, err, chain);
    if (err) fail($sformatf("read %h: pslverr", addr));
  endtask

  task automatic apb_check(bit [11:0] addr, bit chain = 0);
    bit [31:0] r;
    bit err;
    bit [31:0] expected;
    apb_access(0, addr, 0, 0, r, err, chain);
    if (!map.exists(addr)) begin
      if (!err) fail($sformatf("read %h: no pslverr on an unmapped address", addr));
      return;
    end
    if (err) fail($sformatf("read %h: pslverr", addr));
    expected = (map[addr].access == WO) ? 32'd0 : value[addr];
    if (addr == 'h03C) expected = {16'd0, cmd_head};
    if (addr == 'h014) expected = value[addr] | {31'd0, setup_busy};
    if (addr >= 'h080 && addr < 'h080 + 4 * BW_PERF_N) expected = setup_perf[(addr-'h080)/4];
    if (r !== expected) fail($sformatf("read %h: %h, expected %h", addr, r, expected));
  endtask

  task automatic check_all();
    foreach (map[a]) apb_check(12'(a));
  endtask

  // ============================================================
  // COMMAND PROCESSOR SIDE
  // ============================================================
  int start_pulses = 0;
  int head_pulses = 0;
  bit [15:0] head_data;
  bit [BW_JOB_W-1:0] cfg_at_start;

  // BUSY model: set by an accepted START write, cleared in the edge that sets
  // DONE or a fault bit. A read returns the state of its setup edge.
  bit busy_model = 0;
  int job_ends = 0;
  bit start_expected = 0;
  bit head_expected = 0;
  bit setup_busy;
  int setup_ends;
  bit [31:0] setup_perf[BW_PERF_N];

  wire apb_write_access = apb_psel && apb_penable && apb_pwrite && apb_pready;
  wire start_write = apb_write_access && apb_paddr == 'h010 && apb_pstrb[0] && apb_pwdata[0];
  wire head_write = apb_write_access && apb_paddr == 'h03C;

  // Command processor: leaves idle on job_start and returns in the edge that
  // raises done or fault (in the pulse tasks).
  always @(posedge clk) begin
    if (!rst_n) cmd_busy <= 0;
    else if (job_start) cmd_busy <= 1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_model = 0;
      start_expected = 0;
      head_expected = 0;
      foreach (perf_model[i]) perf_model[i] = 0;
    end else begin
      if (apb_psel && !apb_penable) begin
        setup_busy = busy_model;
        setup_ends = job_ends;
        setup_perf = perf_model;
      end

      if (job_start !== start_expected)
        fail($sformatf("job_start %b, expected %b", job_start, start_expected));
      if (ring_head_wr_valid !== head_expected)
        fail($sformatf("ring_head_wr_valid %b, expected %b", ring_head_wr_valid, head_expected));
      if (job_start) begin
        start_pulses++;
        cfg_at_start = job_cfg;
      end
      if (ring_head_wr_valid) begin
        head_pulses++;
        head_data = ring_head_wr_data;
      end

      if (busy_model) begin
        for (int i = 0; i < BW_PERF_N; i++) begin
          automatic longint sum = perf_model[i] + (i == 0 ? 1 : perf_inc[2*i+:2]);
          perf_model[i] = sum > 32'hFFFFFFFF ? 32'hFFFFFFFF : 32'(sum);
        end
      end

      start_expected = start_write && !busy_model;
      head_expected  = head_write && !busy_model;
      if (start_expected) begin
        busy_model = 1;
        foreach (perf_model[i]) perf_model[i] = 0;
      end else if (cmd_done || cmd_fault) begin
        busy_model = 0;
      end
      if (cmd_done || cmd_fault) job_ends++;
      if (irq !== |(value['h020][1:0] & value['h01C][1:0]) && !cmd_done && !cmd_fault && !$past(
              cmd_done
          ) && !$past(
              cmd_fault
          ))
        fail("irq does not follow IRQ_STATUS and IRQ_ENABLE");
    end
  end

  task automatic pulse_done();
    cmd_done <= 1;
    cmd_busy <= 0;
    @(posedge clk);
    cmd_done <= 0;
    value['h014][1] = 1;
    value['h020][0] = 1;
  endtask

  task automatic pulse_fault(bit [4:0] code, bit [15:0] index);
    cmd_fault <= 1;
    cmd_busy <= 0;
    cmd_fault_code <= code;
    cmd_fault_index <= index;
    @(posedge clk);
    cmd_fault <= 0;
    cmd_fault_code <= $urandom;
    cmd_fault_index <= $urandom;
    value['h014] |= {23'd0, code, 4'd0};
    value['h018] = {16'd0, index};
    value['h020][1] = 1;
  endtask

  task automatic finish_test(string name, int errors_before);
    if (errors == errors_before) begin
      passed_tests++;
      $display("PASS %s", name);
    end else begin
      failed_tests++;
      $display("FAIL %s", name);
    end
  endtask

  int unmapped[] = '{
      'h00C,
      'h024,
      'h02C,
      'h044,
      'h07C,
      'h0B8,
      'h0FC,
      'h128,
      'h12C,
      'h15C,
      'h178,
      'h1C0,
      'h1FC,
      'h230,
      'h23C,
      'h2FC,
      'h300,
      'h7F0,
      'hFFC
  };

  // ============================================================
  // TESTS
  // ============================================================
  initial begin
    int e;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    build_map();
    reset_model();

    // pready low in reset, first access in the first cycle after reset
    repeat (3) @(posedge clk);
    e = errors;
    if (apb_pready !== 0) fail("pready high in reset");
    if (job_start || ring_head_wr_valid || irq) fail("outputs active in reset");
    rst_n <= 1;
    apb_check('h000);
    check_all();
    if (job_cfg !== '0) fail("job_cfg not zero after reset");
    if (ring_size !== 17'h100 || ring_base !== 0 || ring_tail !== 0)
      fail("ring outputs after reset");
    finish_test("reset_values", e);

    // read-write registers with random data and strobes
    e = errors;
    for (int n = 0; n < 300; n++) begin
      int keys[$];
      int a;
      foreach (map[k]) if (map[k].access inside {RW, JOB}) keys.push_back(k);
      a = keys[$urandom_range(keys.size()-1)];
      apb_write(12'(a), $urandom, n < 100 ? 4'hF : 4'($urandom));
      if (n % 10 == 0) apb_check(12'($urandom_range(1) ? a : keys[$urandom_range(keys.size()-1)]));
    end
    check_all();
    if (ring_base !== {value['h034][7:0], value['h030][31:9], 9'd0}) fail("ring_base output");
    if (ring_size !== value['h038][16:0] || ring_tail !== value['h040][15:0]) fail("ring outputs");
    finish_test("read_write_strobes", e);

    // unmapped addresses and writes to read-only registers
    e = errors;
    foreach (unmapped[i]) begin
      apb_write(12'(unmapped[i]), $urandom);
      apb_check(12'(unmapped[i]));
    end
    apb_write('h000, 32'hFFFFFFFF);
    apb_write('h008, 32'hFFFFFFFF);
    apb_write('h018, 32'hFFFFFFFF);
    apb_write('h03C + 0, 32'h0, 4'h0);  // no strobes: the merge writes the current head
    check_all();
    finish_test("pslverr_and_read_only", e);

    // shadow bank at START, and writes during a job
    e = errors;
    apb_write('h010, 32'h1, 4'h1);
    repeat (2) @(posedge clk);
    if (start_pulses != 1) fail("START while idle gave no job_start");
    if (cfg_at_start !== expected_cfg()) fail("shadow bank differs from the registers");
    if (job_cfg !== expected_cfg()) fail("job_cfg differs after START");
    head_pulses = 0;
    begin
      automatic bit [BW_JOB_W-1:0] held = job_cfg;
      for (int n = 0; n < 60; n++) apb_write(12'('h100 + 4 * $urandom_range(9)), $urandom);
      for (int n = 0; n < 60; n++) apb_write(12'('h180 + 4 * $urandom_range(15)), $urandom);
      apb_write('h010, 32'h1);
      apb_write('h03C, 32'h55);
      repeat (2) @(posedge clk);
      if (job_cfg !== held) fail("job_cfg changed by writes during a job");
      if (start_pulses != 1) fail("START while busy was not ignored");
      if (head_pulses != 0) fail("RING_HEAD write while busy was not ignored");
      apb_check('h014);
      check_all();
    end
    pulse_done();
    apb_write('h010, 32'h0, 4'h1);  // START bit clear: nothing
    apb_write('h010, 32'h1, 4'h2);  // START without its byte strobe: nothing
    repeat (2) @(posedge clk);
    if (start_pulses != 1) fail("START without bit 0 and strobe 0 started a job");
    apb_write('h010, 32'h1);
    repeat (2) @(posedge clk);
    if (start_pulses != 2 || job_cfg !== expected_cfg()) fail("second START did not shadow");
    pulse_done();
    finish_test("shadow_bank", e);

    // RING_HEAD writes while idle, with strobes
    e = errors;
    cmd_head <= 16'hA5C3;
    head_pulses = 0;
    @(posedge clk);
    apb_write('h03C, 32'h0000_1234, 4'h1);
    repeat (2) @(posedge clk);
    if (head_pulses != 1 || head_data != 16'hA534)
      fail($sformatf("RING_HEAD write gave %h", head_data));
    apb_write('h03C, 32'h0000_7788, 4'h3);
    repeat (2) @(posedge clk);
    if (head_pulses != 2 || head_data != 16'h7788) fail("RING_HEAD full write");
    finish_test("ring_head_write", e);

    // status, interrupt and W1C
    e = errors;
    apb_write('h01C, 32'h3);
    pulse_done();
    apb_check('h014);
    apb_check('h020);
    if (!irq) fail("no irq after done");
    pulse_fault(5'b00100, 16'h0321);
    pulse_fault(5'b01000, 16'h0456);
    check_all();
    apb_write('h014, 32'h0000_0040, 4'h1);  // clear fault bit 2 only
    apb_check('h014);
    apb_write('h020, 32'h1);
    apb_check('h020);
    if (!irq) fail("irq dropped while the fault is pending");
    apb_write('h01C, 32'h1);
    @(posedge clk);
    if (irq) fail("irq with the fault source disabled");
    apb_write('h020, 32'h2, 4'h1);
    apb_write('h014, 32'hFFFF_FFFF);
    check_all();
    if (irq) fail("irq after clearing");
    // a W1C write in the same cycle as a new event keeps the event
    fork
      apb_write('h020, 32'h3);
      begin
        repeat (2) @(negedge clk);
        cmd_done = 1;
        @(negedge clk);
        cmd_done = 0;
      end
    join
    value['h014][1] = 1;
    value['h020][0] = 1;
    check_all();
    apb_write('h020, 32'h3);
    apb_write('h014, 32'h2);
    finish_test("status_irq_w1c", e);

    // performance counters: counted while busy, cleared at START
    e = errors;
    apb_write('h010, 32'h1);
    for (int n = 0; n < 500; n++) begin
      perf_inc <= {$urandom, $urandom};
      @(posedge clk);
    end
    check_all();  // counting while read
    pulse_done();
    perf_inc <= 0;
    repeat (2) @(posedge clk);
    check_all();
    perf_inc <= '1;
    repeat (20) @(posedge clk);
    check_all();  // idle: no counting
    perf_inc <= 0;
    apb_write('h010, 32'h1);
    repeat (2) @(posedge clk);
    check_all();
    pulse_done();
    finish_test("perf_counters", e);

    // BUSY seen by a read right after the START write
    e = errors;
    apb_write('h014, 32'hFFFF_FFFF);
    apb_write('h020, 32'h3);
    for (int gap = 0; gap < 4; gap++) begin
      bit [31:0] r;
      apb_write('h010, 32'h1);
      repeat (gap) @(negedge clk);
      apb_read('h014, r, 1);
      if (r !== 32'h1) fail($sformatf("STATUS %h read %0d idle cycles after START", r, gap));
      pulse_done();
      apb_write('h014, 32'h2);
      apb_write('h020, 32'h1);
    end
    finish_test("busy_from_start", e);

    // STATUS, IRQ_STATUS, FAULT_INDEX and the busy counter read back to back
    // across the end of a job, at every phase of the read
    e = errors;
    for (int n = 0; n < 32; n++) begin
      automatic bit fault_end = n[0];
      automatic int delay = n / 2;
      automatic bit [15:0] old_index = value['h018][15:0];
      automatic bit [15:0] new_index = 16'($urandom);
      automatic bit [4:0] code = 5'b1 << $urandom_range(4);
      automatic bit [11:0] order[4] = '{'h014, 'h020, 'h018, 'h080};
      automatic int ends_before;
      apb_write('h010, 32'h1);
      ends_before = job_ends;
      fork
        for (int k = 0; k < 24; k++) begin
          automatic bit [11:0] a = order[k%4];
          automatic bit [31:0] r;
          automatic bit [31:0] expected;
          automatic bit ended;
          apb_read(a, r, 1);
          ended = setup_ends != ends_before;
          case (a)
            'h014:   expected = !ended ? 32'h1 : fault_end ? {23'd0, code, 4'd0} : 32'h2;
            'h020:   expected = !ended ? 32'h0 : fault_end ? 32'h2 : 32'h1;
            'h018:   expected = {16'd0, ended && fault_end ? new_index : old_index};
            default: expected = setup_perf[0];
          endcase
          if (r[0] == 1'b0 && r[8:1] == 8'd0 && a == 'h014)
            fail($sformatf("STATUS read with neither BUSY nor DONE nor a fault bit (job %0d)", n));
          if (r !== expected)
            fail($sformatf("job %0d: read %h gave %h, expected %h", n, a, r, expected));
        end
        begin
          repeat (4 + delay) @(negedge clk);
          if (fault_end) pulse_fault(code, new_index);
          else pulse_done();
        end
      join
      apb_write('h014, 32'hFFFF_FFFF);
      apb_write('h020, 32'h3);
    end
    finish_test("status_at_job_end", e);

    // START and RING_HEAD writes in every cycle of a job, up to and past its end
    e = errors;
    for (int delay = 0; delay < 6; delay++) begin
      automatic int pulses_before = start_pulses;
      apb_write('h010, 32'h1);
      fork
        for (int k = 0; k < 8; k++) begin
          if (k % 2 == 0) apb_write('h010, 32'h1, 4'hF, 1);
          else apb_write('h03C, 32'h0, 4'hF, 1);
        end
        begin
          repeat (4 + delay) @(negedge clk);
          pulse_done();
        end
      join
      repeat (2) @(posedge clk);
      if (start_pulses - pulses_before < 2) fail("no START taken after the job ended");
      if (busy_model) pulse_done();
      apb_write('h014, 32'h2);
      apb_write('h020, 32'h1);
    end
    finish_test("start_while_busy", e);

    // reset in the middle of an access, then an access right after reset
    e = errors;
    apb_write('h01C, 32'h3);
    apb_write('h120, 32'h11);
    @(negedge clk);
    apb_psel   = 1;
    apb_pwrite = 1;
    apb_paddr  = 'h040;
    apb_pwdata = 32'hBEEF;
    apb_pstrb  = 4'hF;
    @(negedge clk);
    apb_penable = 1;
    rst_n = 0;
    @(posedge clk);
    if (apb_pready !== 0) fail("pready high in reset");
    @(negedge clk);
    apb_psel = 0;
    apb_penable = 0;
    @(posedge clk);
    rst_n <= 1;
    reset_model();
    apb_write('h040, 32'h77);
    check_all();
    finish_test("reset_mid_access", e);

    $display("tb_reg: %0d errors", errors);
    $display("reg: %0d passed, %0d failed", passed_tests, failed_tests);
    if (errors != 0 || failed_tests != 0) $fatal(1, "tb_reg failed");
    $finish;
  end

endmodule
