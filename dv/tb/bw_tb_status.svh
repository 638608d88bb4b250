// STATUS AROUND START AND THE JOB END
localparam logic [31:0] STATUS_MASK = 32'h1F3;
localparam int JOB_FENCE = 0;
localparam int JOB_SETS_FENCE = 1;
localparam int JOB_SETS_ILLEGAL = 2;
localparam int STATUS_READ_LIMIT = 20000;

typedef struct {
  string       name;
  int          next;        // entry after the job
  logic [31:0] end_bit;     // STATUS bit set at the end
  logic [31:0] irq_bit;
  int          fault_index;
  int          head_after;
} status_job_t;

function logic [127:0] set_half(int slot, bit high, logic [63:0] data);
  logic [127:0] instr = '0;
  instr[5:0] = BW_OPC_SET;
  instr[BW_I_SET_SLOT+:4] = 4'(slot);
  instr[BW_I_SET_HALF] = high;
  instr[127:64] = data;
  return instr;
endfunction

function status_job_t put_status_job(int kind, int first);
  status_job_t job;
  job.fault_index = -1;
  if (kind == JOB_FENCE) begin
    put_entry(first, fence(1));
    job.name = "FENCE END";
    job.next = first + 1;
  end else begin
    put_entry(first, set_half(3, 0, {tb_random(), tb_random()}));
    put_entry(first + 1, set_half(3, 1, {tb_random(), tb_random()}));
    put_entry(first + 2, set_half(11, 0, {tb_random(), tb_random()}));
    if (kind == JOB_SETS_FENCE) begin
      put_entry(first + 3, fence(1));
      job.name = "three SETs, FENCE END";
      job.next = first + 4;
    end else begin
      put_entry(first + 3, {122'd0, OPC_ILLEGAL});
      put_entry(first + 4, fence(1));
      job.name = "three SETs, unknown opcode";
      job.next = first + 5;
      job.fault_index = first + 3;
    end
  end
  if (job.fault_index < 0) begin
    job.end_bit = STATUS_DONE;
    job.irq_bit = 32'h1;
    job.head_after = job.next;
  end else begin
    job.end_bit = 32'h1 << (STATUS_FAULT_LSB + BW_FAULT_ILLEGAL);
    job.irq_bit = 32'h2;
    job.head_after = job.fault_index;
  end
  return job;
endfunction

// One job in a fresh ring with STATUS and IRQ_STATUS clear
task prepare_status_job(int kind, logic [31:0] enable, output status_job_t job);
  new_ring(40'h00_0600_0000, 32);
  job = put_status_job(kind, 0);
  set_ring(ring_base, ring_size, 0, job.next);
  clear_status();
  apb_write(REG_IRQ_ENABLE, enable);
endtask

// Reads STATUS back to back from the falling edge at which the START write returned, the
// first read after first_idle idle cycles, until the job's end bit shows. Then FAULT_INDEX
// and IRQ_STATUS follow back to back. Sticky bits set before START are passed in status_before.
task watch_status(string what, status_job_t job, int first_idle, logic [31:0] status_before,
                  logic [31:0] irq_before, logic [31:0] index_before, logic [31:0] enable);
  logic [31:0] status;
  logic [31:0] index;
  logic [31:0] irq_status;
  logic [31:0] busy_value = STATUS_BUSY | status_before;
  logic [31:0] end_value = status_before | job.end_bit;
  logic [31:0] irq_value = irq_before | job.irq_bit;
  logic [31:0] index_value = job.fault_index < 0 ? index_before : job.fault_index;
  bit irq_expected = |(irq_value & enable & 32'h3);
  bit irq_at_end;
  int reads = 0;

  // STATUS until the end
  do begin
    apb_read(REG_STATUS, status, reads == 0 ? first_idle : 0);
    reads++;
    checks++;
    if (reads == 1 && (status & STATUS_MASK) !== busy_value)
      fail($sformatf("%s: STATUS read %08h with %0d idle cycles after START, expected %08h",
                     what, status, first_idle, busy_value));
    else if ((status & STATUS_MASK) !== busy_value && (status & STATUS_MASK) !== end_value)
      fail($sformatf("%s: STATUS read %08h in back-to-back read %0d, expected %08h or %08h",
                     what, status, reads, busy_value, end_value));
  end while ((status & job.end_bit) == 0 && reads < STATUS_READ_LIMIT);
  irq_at_end = ctl.irq;
  check((status & job.end_bit) != 0,
        $sformatf("%s: no end in %0d back-to-back STATUS reads", what, reads));

  // registers right after the end
  apb_read(REG_FAULT_INDEX, index, 0);
  check_value(index, index_value, 32'hFFFF, {what, ": FAULT_INDEX read right after the end"});
  check(ctl.irq === irq_expected, $sformatf(
        "%s: irq %b after the FAULT_INDEX read, expected %b", what, ctl.irq, irq_expected));
  apb_read(REG_IRQ_STATUS, irq_status, 0);
  check_value(irq_status, irq_value, 32'h3, {what, ": IRQ_STATUS read right after the end"});
  check(ctl.irq === |(irq_status & enable & 32'h3), $sformatf(
        "%s: irq %b with IRQ_STATUS %0h and IRQ_ENABLE %0h", what, ctl.irq, irq_status, enable));
  check(irq_at_end === irq_expected, $sformatf(
        "%s: irq %b after the STATUS read that showed the end, expected %b",
        what, irq_at_end, irq_expected));
endtask

// The same values some cycles later, and the ring head
task check_status_settled(string what, status_job_t job, logic [31:0] status_before,
                          logic [31:0] irq_before, logic [31:0] index_before);
  cycles(20);
  apb_expect(REG_STATUS, status_before | job.end_bit, STATUS_MASK, {what, ": STATUS settled"});
  apb_expect(REG_IRQ_STATUS, irq_before | job.irq_bit, 32'h3, {what, ": IRQ_STATUS settled"});
  apb_expect(REG_FAULT_INDEX, job.fault_index < 0 ? index_before : job.fault_index, 32'hFFFF,
             {what, ": FAULT_INDEX settled"});
  apb_expect(REG_RING_HEAD, job.head_after, 32'hFFFF, {what, ": RING_HEAD"});
endtask

task status_job(int kind, logic [31:0] enable, int first_idle);
  status_job_t job;
  logic [31:0] index_before;
  string what;
  prepare_status_job(kind, enable, job);
  what = $sformatf("%s, IRQ_ENABLE %0h", job.name, enable);
  apb_read(REG_FAULT_INDEX, index_before);
  start_job();
  watch_status(what, job, first_idle, 0, 0, index_before, enable);
  check_status_settled(what, job, 0, 0, index_before);
endtask

// A second job whose START follows the end of the first. With use_irq the START setup phase
// is driven in the first cycle with irq high, otherwise right after the reads that saw the end.
task status_restart(bit use_irq);
  status_job_t first;
  status_job_t second;
  logic [31:0] index_before;
  int waited = 0;
  string what = use_irq ? "START on the irq edge" : "START after the end was read";
  new_ring(40'h00_0600_4000, 32);
  first = put_status_job(JOB_FENCE, 0);
  second = put_status_job(JOB_SETS_ILLEGAL, first.next);
  set_ring(ring_base, ring_size, 0, second.next);
  clear_status();
  apb_write(REG_IRQ_ENABLE, 32'h1);
  apb_read(REG_FAULT_INDEX, index_before);
  start_job();
  if (use_irq) begin
    while (!ctl.irq && waited < job_timeout) begin
      @(negedge ctl.clk);
      waited++;
    end
    check(ctl.irq === 1'b1, $sformatf("%s: no interrupt within %0d cycles", what, waited));
  end else begin
    watch_status({what, ", first job"}, first, 0, 0, 0, index_before, 32'h1);
  end
  apb_write(REG_CTRL, 32'h1, 4'hF, 0);
  watch_status({what, ", second job"}, second, 0, STATUS_DONE, 32'h1, index_before, 32'h1);
  check_status_settled({what, ", second job"}, second, STATUS_DONE, 32'h1, index_before);
endtask

// The busy-cycle count two cycles after a START followed at once by a second START must equal
// the count after a START followed by another write, or the second START restarted the job.
task status_start_while_busy();
  status_job_t job;
  logic [31:0] index_before;
  logic [31:0] one_start_count;
  logic [31:0] count;
  logic [31:0] retired[2];
  string what;
  for (int twice = 0; twice < 2; twice++) begin
    what = twice ? "START twice" : "START and an IRQ_ENABLE write";
    prepare_status_job(JOB_FENCE, 32'h3, job);
    apb_read(REG_FAULT_INDEX, index_before);
    start_job();
    if (twice) apb_write(REG_CTRL, 32'h1, 4'hF, 0);
    else apb_write(REG_IRQ_ENABLE, 32'h3, 4'hF, 0);
    apb_read(REG_PERF_BUSY, count, 0);
    if (twice)
      check(count == one_start_count, $sformatf(
            "START at the first busy cycle: busy count %0d, %0d with one START", count,
            one_start_count));
    else one_start_count = count;
    check(count > 0, $sformatf("%s: busy count %0d", what, count));
    watch_status(what, job, 0, 0, 0, index_before, 32'h3);
    check_status_settled(what, job, 0, 0, index_before);
    apb_read(REG_PERF_RETIRED, retired[twice]);
  end
  check(retired[1] == retired[0], $sformatf(
        "START at the first busy cycle: %0d instructions retired, %0d with one START", retired[1],
        retired[0]));
endtask

// Ring of a FENCE with END and then a job that faults, the second run only by a second START
task prepare_start_pair(output status_job_t first, output status_job_t second);
  new_ring(40'h00_0600_8000, 32);
  first = put_status_job(JOB_FENCE, 0);
  second = put_status_job(JOB_SETS_ILLEGAL, first.next);
  set_ring(ring_base, ring_size, 0, second.next);
  clear_status();
  apb_write(REG_IRQ_ENABLE, 32'h1);
endtask

task read_until_idle(string what, output logic [31:0] status);
  int reads = 0;
  do begin
    apb_read(REG_STATUS, status);
    reads++;
  end while (status[0] !== 1'b0 && reads < STATUS_READ_LIMIT);
  check(status[0] === 1'b0, $sformatf("%s: still busy after %0d STATUS reads", what, reads));
endtask

// The monitor notes the rise at the next rising edge, so we read it a quarter period later
task wait_irq_edge(string what, longint start_edge, output longint rise_edge);
  int waited = 0;
  while (!ctl.irq && waited < job_timeout) begin
    @(negedge ctl.clk);
    waited++;
  end
  @(posedge ctl.clk);
  #(half_period / 2);
  rise_edge = irq_rise_edge;
  check(ctl.irq === 1'b1 && rise_edge >= start_edge, $sformatf(
        "%s: no interrupt within %0d cycles of START", what, waited));
endtask

// A second START is written so that its access phase ends from two cycles before to two cycles
// after the edge at which irq rises, aimed from a first job without backpressure. BUSY and
// IRQ_STATUS change at one edge, so the START must be ignored when its access phase ends
// before the irq edge and taken when it ends after it. At the irq edge itself either is allowed,
// because irq may follow IRQ_STATUS by a register.
task status_start_sweep();
  status_job_t first;
  status_job_t second;
  logic [31:0] status;
  logic [31:0] head;
  logic [31:0] index_before;
  longint start_edge;
  longint end_edge;
  longint access_edge;
  int end_offset;
  int offset;
  int stall_percent = mem.stall_percent;
  bit taken;
  bit any_taken = 0;
  bit hit_before = 0;
  bit hit_after = 0;
  string what;

  mem.stall_percent = 0;
  prepare_start_pair(first, second);
  apb_read(REG_FAULT_INDEX, index_before);
  start_job();
  start_edge = cycle;
  wait_irq_edge("START sweep, aiming job", start_edge, end_edge);
  end_offset = int'(end_edge - start_edge);
  check_status_settled("START sweep, aiming job", first, 0, 0, index_before);

  for (int delta = -2; delta <= 2; delta++) begin
    prepare_start_pair(first, second);
    start_job();
    start_edge = cycle;
    apb_write(REG_CTRL, 32'h1, 4'hF, end_offset + delta - 2);
    access_edge = cycle;
    wait_irq_edge("START sweep", start_edge, end_edge);
    offset = int'(access_edge - end_edge);
    what = $sformatf("second START ending %0d cycles from the irq edge", offset);

    // final state, once any second job has ended
    read_until_idle(what, status);
    cycles(1000);
    read_until_idle(what, status);
    apb_read(REG_RING_HEAD, head);
    taken = (status & STATUS_MASK) == (STATUS_DONE | second.end_bit);
    if (taken) begin
      apb_expect(REG_IRQ_STATUS, 32'h3, 32'h3, {what, ": IRQ_STATUS"});
      apb_expect(REG_FAULT_INDEX, second.fault_index, 32'hFFFF, {what, ": FAULT_INDEX"});
      check_value(head, second.head_after, 32'hFFFF, {what, ": RING_HEAD"});
    end else begin
      check_value(status, STATUS_DONE, STATUS_MASK, {what, ": STATUS"});
      apb_expect(REG_IRQ_STATUS, 32'h1, 32'h3, {what, ": IRQ_STATUS"});
      check_value(head, first.head_after, 32'hFFFF, {what, ": RING_HEAD"});
    end
    check(!(offset < 0 && taken), {what, ": taken while busy"});
    check(!(offset > 0 && !taken), {what, ": ignored after the end"});
    check(!(any_taken && !taken), {what, ": ignored, but taken at an earlier offset"});
    $display("[%0d] %s: %s", cycle, what, taken ? "taken" : "ignored");
    any_taken |= taken;
    if (offset == -1) hit_before = 1;
    if (offset == 1) hit_after = 1;
  end
  check(hit_before && hit_after, $sformatf(
        "START sweep did not reach one cycle on each side of the irq edge (%0d cycles aimed)",
        end_offset));
  mem.stall_percent = stall_percent;
endtask

task test_status();
  reset_release(4, 1);

  // read after START with 0 to 3 idle cycles
  for (int idle = 0; idle < 4; idle++) status_job(JOB_FENCE, 32'h3, idle);

  // back-to-back reads to the end, each enable
  // The reads are repeated with the first one a cycle later, because a STATUS value that is
  // wrong for one cycle is seen only when a read samples in that cycle.
  for (int kind = JOB_FENCE; kind <= JOB_SETS_ILLEGAL; kind++) begin
    for (int phase = 0; phase < 2; phase++) begin
      status_job(kind, 32'h3, phase);
      status_job(kind, 32'h1, phase);
      status_job(kind, 32'h2, phase);
    end
  end

  // START at the edges of a job
  status_restart(1);
  status_restart(0);
  status_start_while_busy();
  status_start_sweep();
  clear_status();
endtask
