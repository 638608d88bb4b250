// Every ring beat read must hold an entry between the head at START and the tail, and no
// read may leave the ring.
function void check_ring_reads(int head, int tail, string what);
  logic [39:0] addr;
  int entry;
  int first_valid;
  bit useful;
  foreach (mem.read_log[i]) begin
    for (int b = 0; b < mem.read_log[i].len + 1; b++) begin
      addr = {mem.read_log[i].addr[39:5], 5'b0} + 40'(32 * b);
      checks++;
      if (addr < ring_base || addr >= ring_base + 40'(16 * ring_size)) begin
        fail($sformatf("%s: read of %010h outside the ring", what, addr));
        continue;
      end
      entry  = int'((addr - ring_base) >> 4);
      useful = 0;
      for (int k = 0; k < 2; k++) begin
        first_valid = (entry + k - head + ring_size) % ring_size;
        if (first_valid < (tail - head + ring_size) % ring_size) useful = 1;
      end
      if (!useful)
        fail($sformatf(
             "%s: read of ring entries %0d and %0d, at or past the tail %0d",
             what,
             entry,
             entry + 1,
             tail
             ));
    end
  end
endfunction

// JOB END
// Waits for the interrupt and checks that the block is idle with nothing left on AXI.
task finish_job(string what);
  wait_irq(case_cycles > job_timeout ? case_cycles : job_timeout);
  checks++;
  if (mem.reads_open() != 0 || mem.writes_outstanding() != 0)
    fail($sformatf(
         "%s: job ended with %0d reads and %0d writes outstanding",
         what,
         mem.reads_open(),
         mem.writes_outstanding()
         ));
  apb_expect(REG_STATUS, 32'h0, STATUS_BUSY, {what, ": BUSY after the interrupt"});
endtask

task expect_done(string what, int head_after);
  apb_expect(REG_STATUS, STATUS_DONE, 32'h1F3, {what, ": STATUS"});
  apb_expect(REG_IRQ_STATUS, 32'h1, 32'h3, {what, ": IRQ_STATUS"});
  apb_expect(REG_RING_HEAD, head_after, 32'hFFFF, {what, ": RING_HEAD"});
endtask

task expect_fault(string what, int code, int index);
  apb_expect(REG_STATUS, 32'h1 << (STATUS_FAULT_LSB + code), 32'h1F3, {what, ": STATUS"});
  apb_expect(REG_IRQ_STATUS, 32'h2, 32'h3, {what, ": IRQ_STATUS"});
  apb_expect(REG_FAULT_INDEX, index, 32'hFFFF, {what, ": FAULT_INDEX"});
endtask

task new_ring(logic [39:0] base, int size);
  mem.clear();
  mem.read_log.delete();
  ring_base = base;
  ring_size = size;
endtask

// DIRECTED JOBS
task job_fence_end();
  int beats_before;
  logic [31:0] data;
  new_ring(40'h12_3456_7A00, 32);
  put_entry(0, fence(0));
  put_entry(1, fence(0, 1));
  put_entry(2, fence(1));
  apb_write(REG_IRQ_ENABLE, 32'h3);
  set_ring(ring_base, ring_size, 0, 3);
  beats_before = mem.rd_beats;
  start_job();
  finish_job("fence end");
  expect_done("fence end", 3);
  check(ctl.irq === 1'b1, "fence end: irq with done enabled");
  check_ring_reads(0, 3, "fence end");
  apb_expect(REG_PERF_RD_BEATS, mem.rd_beats - beats_before, '1, "fence end: read beat counter");
  apb_expect(REG_PERF_WR_BEATS, 0, '1, "fence end: write beat counter");
  apb_read(REG_PERF_BUSY, data);
  check(data > 0 && data < 32'(cycle), $sformatf("fence end: busy cycle counter %0d", data));

  // interrupt enable and W1C with strobes
  apb_write(REG_IRQ_ENABLE, 32'h2);
  repeat (2) @(posedge ctl.clk);
  check(ctl.irq === 1'b0, "irq with done disabled");
  apb_write(REG_IRQ_ENABLE, 32'h1);
  repeat (2) @(posedge ctl.clk);
  check(ctl.irq === 1'b1, "irq with done enabled again");
  apb_write(REG_IRQ_STATUS, 32'h1, 4'h0);
  apb_write(REG_IRQ_STATUS, 32'h2);
  repeat (2) @(posedge ctl.clk);
  apb_expect(REG_IRQ_STATUS, 32'h1, 32'h3, "IRQ_STATUS after writes that clear nothing");
  check(ctl.irq === 1'b1, "irq after writes that clear nothing");
  apb_write(REG_IRQ_STATUS, 32'h1);
  repeat (2) @(posedge ctl.clk);
  apb_expect(REG_IRQ_STATUS, 32'h0, 32'h3, "IRQ_STATUS after W1C");
  check(ctl.irq === 1'b0, "irq after W1C");
  apb_write(REG_STATUS, 32'h0);
  apb_write(REG_STATUS, 32'h2, 4'h0);
  apb_expect(REG_STATUS, STATUS_DONE, 32'h1F3, "STATUS after writes that clear nothing");
  apb_write(REG_STATUS, 32'h2);
  apb_expect(REG_STATUS, 32'h0, 32'h1F3, "STATUS after W1C");
  apb_write(REG_IRQ_ENABLE, 32'h3);
endtask

task job_wrap();
  new_ring(40'h80_0000_0E00, 32);
  put_entry(30, fence(0));
  put_entry(31, fence(0));
  put_entry(0, fence(0));
  put_entry(1, fence(1));
  set_ring(ring_base, ring_size, 30, 2);
  start_job();
  finish_job("ring wrap");
  expect_done("ring wrap", 2);
  check_ring_reads(30, 2, "ring wrap");
  clear_status();
endtask

// An empty ring makes the job wait. Meanwhile START, a RING_HEAD write and a job-register write
// must not disturb it, and entries appended by moving the tail are run.
task job_append_and_busy_writes();
  logic [31:0] busy_before;
  logic [31:0] busy_after;
  new_ring(40'h00_0004_0000, 64);
  set_ring(ring_base, ring_size, 5, 5);
  start_job();
  repeat (400) @(posedge ctl.clk);
  apb_expect(REG_STATUS, STATUS_BUSY, 32'h1F3, "waiting job: STATUS");
  check(ctl.irq === 1'b0, "waiting job: irq");
  check(mem.read_log.size() == 0, "waiting job read the ring");

  apb_write(REG_VIEWS, 32'h7);
  apb_expect(REG_VIEWS, 32'h7, 32'h7, "VIEWS written while busy");
  apb_write(REG_RING_HEAD, 32'd20);
  apb_expect(REG_RING_HEAD, 32'd5, 32'hFFFF, "RING_HEAD written while busy");
  apb_read(REG_PERF_BUSY, busy_before);
  start_job();
  apb_read(REG_PERF_BUSY, busy_after);
  check(busy_after > busy_before, $sformatf(
        "START while busy restarted the counters (%0d then %0d)", busy_before, busy_after));

  put_entry(5, fence(0));
  put_entry(6, fence(1));
  apb_write(REG_RING_TAIL, 32'd7);
  finish_job("appended entries");
  expect_done("appended entries", 7);
  check_ring_reads(5, 7, "appended entries");
  clear_status();

  // the VIEWS write takes effect at the next START
  mem.read_log.delete();
  put_entry(7, fence(1));
  apb_write(REG_RING_TAIL, 32'd8);
  start_job();
  finish_job("job after VIEWS = 7");
  expect_fault("job after VIEWS = 7", BW_FAULT_ILLEGAL, 7);
  check(mem.read_log.size() == 0, "a job with illegal parameters fetched");
  apb_write(REG_VIEWS, 32'd2);
  clear_status();
endtask

task job_bad_parameter(logic [11:0] offset, logic [31:0] value, logic [31:0] good);
  string what = $sformatf("register %03h = %0h at START", offset, value);
  new_ring(40'h00_0100_0000, 32);
  put_entry(9, fence(1));
  set_ring(ring_base, ring_size, 9, 10);
  apb_write(offset, value);
  start_job();
  finish_job(what);
  expect_fault(what, BW_FAULT_ILLEGAL, 9);
  check(mem.read_log.size() == 0, {what, ": fetched the ring"});
  apb_write(offset, good);
  clear_status();
endtask

task job_illegal_opcode();
  logic [127:0] reserved = fence(0);
  reserved[BW_I_RSVD] = 1'b1;

  // unknown opcode, then a restart without reset
  new_ring(40'h00_0200_0000, 32);
  put_entry(0, fence(0));
  put_entry(1, {122'd0, OPC_ILLEGAL});
  put_entry(2, fence(1));
  put_entry(3, fence(1));
  set_ring(ring_base, ring_size, 0, 4);
  start_job();
  finish_job("opcode 07");
  expect_fault("opcode 07", BW_FAULT_ILLEGAL, 1);
  check(ctl.irq === 1'b1, "opcode 07: irq with fault enabled");
  clear_status();
  repeat (2) @(posedge ctl.clk);
  check(ctl.irq === 1'b0, "irq after clearing the fault");
  apb_write(REG_RING_HEAD, 32'd3);
  start_job();
  finish_job("restart after a fault");
  expect_done("restart after a fault", 4);
  clear_status();

  // opcode 3F and a set reserved bit
  new_ring(40'h00_0200_1000, 32);
  put_entry(0, {122'd0, 6'h3F});
  put_entry(1, fence(1));
  set_ring(ring_base, ring_size, 0, 2);
  start_job();
  finish_job("opcode 3F");
  expect_fault("opcode 3F", BW_FAULT_ILLEGAL, 0);
  clear_status();
  new_ring(40'h00_0200_2000, 32);
  put_entry(0, fence(0));
  put_entry(1, fence(0));
  put_entry(2, reserved);
  put_entry(3, fence(1));
  set_ring(ring_base, ring_size, 0, 4);
  start_job();
  finish_job("reserved bit 14");
  expect_fault("reserved bit 14", BW_FAULT_ILLEGAL, 2);
  clear_status();
endtask

task job_fetch_error(logic [1:0] resp, int code);
  string what = (resp == 2'b11) ? "fetch DECERR" : "fetch SLVERR";
  logic [31:0] status_bit = 32'h1 << (STATUS_FAULT_LSB + code);

  // the failing beat holds entries 2 and 3, and entry 2 is decoded
  new_ring(40'h00_0300_0000, 32);
  for (int i = 0; i < 4; i++) put_entry(i, fence(0));
  put_entry(4, fence(1));
  mem.add_error(entry_addr(2), entry_addr(4), 0, resp);
  set_ring(ring_base, ring_size, 0, 5);
  start_job();
  finish_job({what, " reached"});
  expect_fault({what, " reached"}, code, 2);

  // W1C of a fault bit honours the strobes (bit 8 sits in byte 1)
  apb_write(REG_STATUS, status_bit, 4'h0);
  apb_expect(REG_STATUS, status_bit, 32'h1F3, {what, ": STATUS after a write with no strobe"});
  apb_write(REG_STATUS, status_bit, code == 4 ? 4'h1 : 4'h2);
  apb_expect(REG_STATUS, status_bit, 32'h1F3, {what, ": STATUS after a write to the other byte"});
  clear_status();
  apb_expect(REG_STATUS, 0, 32'h1F3, {what, ": STATUS after clearing"});

  // the job ends before the failing beat's entries are decoded
  new_ring(40'h00_0300_1000, 32);
  put_entry(0, fence(0));
  put_entry(1, fence(1));
  put_entry(2, fence(0));
  put_entry(3, fence(0));
  mem.add_error(entry_addr(2), entry_addr(4), 0, resp);
  set_ring(ring_base, ring_size, 0, 4);
  start_job();
  finish_job({what, " after END"});
  expect_done({what, " after END"}, 2);
  clear_status();

  // the failing entries lie at and past the tail
  new_ring(40'h00_0300_2000, 32);
  put_entry(0, fence(0));
  put_entry(1, fence(1));
  mem.add_error(entry_addr(2), entry_addr(32), 0, resp);
  set_ring(ring_base, ring_size, 0, 2);
  start_job();
  finish_job({what, " past the tail"});
  expect_done({what, " past the tail"}, 2);
  check_ring_reads(0, 2, {what, " past the tail"});
  clear_status();
endtask

task test_jobs();
  reset_release(4, 1);
  apb_write(REG_IRQ_ENABLE, 32'h3);
  job_fence_end();
  job_wrap();
  job_append_and_busy_writes();
  job_illegal_opcode();
  job_fetch_error(2'b11, BW_FAULT_DECERR);
  job_fetch_error(2'b10, BW_FAULT_SLVERR);
  job_bad_parameter(REG_VIEWS, 1, 2);
  job_bad_parameter(REG_VIEWS, 5, 2);
  job_bad_parameter(REG_MAP_SIZE, 32'h0020_0000, 32'h0020_0020);
  job_bad_parameter(REG_MAP_SIZE, 32'h0101_0020, 32'h0020_0020);
  job_bad_parameter(REG_CHANNELS, 48, 32);
  job_bad_parameter(REG_CHANNELS, 288, 32);
  job_bad_parameter(REG_HYPS, 24, 16);
  job_bad_parameter(REG_HYPS, 0, 16);
  job_bad_parameter(REG_WINDOW, 0, 1);
  job_bad_parameter(REG_TILE, 1, 2);
  job_bad_parameter(REG_TILE, 6, 2);
  job_bad_parameter(REG_SIG_K, 7, 16);
  job_bad_parameter(REG_SIG_K, 33, 16);
  job_bad_parameter(REG_LAG, 0, 64);
  job_bad_parameter(REG_LAG, 129, 64);
endtask

// RESET IN MID-JOB
// Fetch-only traffic first: a long ring at high read latency keeps reads outstanding when the
// reset arrives. A case with writes follows when one is given.
task test_reset();
  int waited = 0;
  int dropped;
  int bursts;
  reset_release(4, 1);
  apb_write(REG_IRQ_ENABLE, 32'h3);
  new_ring(40'h00_0500_0000, 128);
  for (int i = 0; i < 63; i++) put_entry(i, fence(0));
  put_entry(63, fence(1));
  set_ring(ring_base, ring_size, 0, 64);
  start_job();
  while (mem.reads_open() == 0 && waited < 2000) begin
    @(posedge ctl.clk);
    waited++;
  end
  check(mem.reads_open() > 0, "reset test: no read outstanding to cut");
  repeat (tb_random() % 20) @(posedge ctl.clk);
  dropped = mem.dropped_reads;
  reset_assert();
  reset_release(3 + tb_random() % 10, 1);
  check(mem.dropped_reads > dropped, "reset test: the reset cut no read");
  apb_expect(REG_RING_HEAD, 0, 32'hFFFF, "RING_HEAD after reset");
  apb_expect(REG_RING_TAIL, 0, 32'hFFFF, "RING_TAIL after reset");
  apb_expect(REG_IRQ_ENABLE, 0, 32'h3, "IRQ_ENABLE after reset");
  apb_expect(REG_IRQ_STATUS, 0, 32'h3, "IRQ_STATUS after reset");
  bursts = mem.rd_bursts + mem.wr_bursts;
  repeat (200) @(posedge ctl.clk);
  check(mem.rd_bursts + mem.wr_bursts == bursts, "AXI traffic after reset without a job");

  apb_write(REG_IRQ_ENABLE, 32'h3);
  new_ring(40'h00_0500_4000, 32);
  put_entry(0, fence(0));
  put_entry(1, fence(1));
  set_ring(ring_base, ring_size, 0, 2);
  start_job();
  finish_job("job after reset");
  expect_done("job after reset", 2);
  clear_status();

  if (case_dir != "") reset_during_case(case_dir);
endtask
