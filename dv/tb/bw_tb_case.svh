// CASE FILES
typedef struct {
  string       name;
  logic [39:0] first;
  logic [39:0] last;
} region_t;

typedef struct {
  logic [11:0] offset;
  logic [31:0] value;
} reg_write_t;

region_t regions[$];
reg_write_t case_regs[$];
bit after_fault = 0;
string case_meta[string];

// The simulator reads the escape "\r" as the letter r, which cut a trailing r from every key
// and value, so the carriage return is given as its byte value.
localparam byte CARRIAGE_RETURN = 8'h0D;

function bit is_blank(string line);
  for (int i = 0; i < line.len(); i++) begin
    if (line[i] == "#") return 1;
    if (line[i] != " " && line[i] != "\t" && line[i] != "\n" && line[i] != CARRIAGE_RETURN) return 0;
  end
  return 1;
endfunction

function string strip(string text);
  int first = 0;
  int last = text.len() - 1;
  while (first <= last && (text[first] == " " || text[first] == "\t")) first++;
  while (last >= first && (text[last] == " " || text[last] == "\t" || text[last] == "\n" ||
                           text[last] == CARRIAGE_RETURN))
  last--;
  return (first > last) ? "" : text.substr(first, last);
endfunction

function bit is_hex_pair(string text);
  int fields = 0;
  bit in_field = 0;
  for (int i = 0; i < text.len(); i++) begin
    if (text[i] == " " || text[i] == "\t") begin
      in_field = 0;
    end else if ((text[i] >= "0" && text[i] <= "9") || (text[i] >= "a" && text[i] <= "f") ||
                 (text[i] >= "A" && text[i] <= "F")) begin
      if (!in_field) fields++;
      in_field = 1;
    end else begin
      return 0;
    end
  end
  return fields == 2;
endfunction

// Returns the lines of a file that hold data, or fails when a required file is missing.
task read_lines(string path, bit required, output string lines[$], output bit found);
  int fd;
  string line;
  lines.delete();
  fd = $fopen(path, "r");
  found = (fd != 0);
  if (!found) begin
    if (required) fail($sformatf("case file %s is missing", path));
    return;
  end
  while ($fgets(line, fd) > 0) if (!is_blank(line)) lines.push_back(line);
  $fclose(fd);
endtask

task load_case(string dir, output bit ok);
  string lines[$];
  bit found;
  logic [39:0] addr;
  logic [39:0] last;
  logic [255:0] data;
  logic [31:0] value;
  string dir_text;
  string resp_text;
  string key;
  string text;
  int eq;

  ok = 1;
  mem.clear();
  regions.delete();
  case_regs.delete();
  case_meta.delete();
  case_cycles = 0;

  read_lines({dir, "/mem.hex"}, 1, lines, found);
  ok &= found;
  foreach (lines[i]) begin
    if ($sscanf(lines[i], "%h %h", addr, data) != 2 || addr[4:0] != 0) begin
      fail($sformatf("%s/mem.hex: bad line '%s'", dir, strip(lines[i])));
      ok = 0;
    end else begin
      mem.poke_line(addr, data);
    end
  end

  read_lines({dir, "/regs.txt"}, 1, lines, found);
  ok &= found;
  foreach (lines[i]) begin
    reg_write_t w;
    if ($sscanf(lines[i], "%h %h", addr, value) != 2) begin
      fail($sformatf("%s/regs.txt: bad line '%s'", dir, strip(lines[i])));
      ok = 0;
    end else begin
      w.offset = addr[11:0];
      w.value  = value;
      case_regs.push_back(w);
    end
  end

  read_lines({dir, "/errors.txt"}, 0, lines, found);
  foreach (lines[i]) begin
    if ($sscanf(
            lines[i], "%h %h %s %s", addr, last, dir_text, resp_text
        ) != 4 || !(dir_text inside {"R", "W"}) || !(resp_text inside {"SLVERR", "DECERR"})) begin
      fail($sformatf("%s/errors.txt: bad line '%s'", dir, strip(lines[i])));
      ok = 0;
    end else begin
      mem.add_error(addr, last, dir_text == "W", resp_text == "DECERR" ? 2'b11 : 2'b10);
    end
  end

  // Any key whose value is a pair of hex numbers names an address region [first, last).
  read_lines({dir, "/meta.txt"}, 0, lines, found);
  foreach (lines[i]) begin
    text = strip(lines[i]);
    eq   = -1;
    for (int c = 0; c < text.len(); c++) begin
      if (text[c] == "=") begin
        eq = c;
        break;
      end
    end
    if (eq <= 0) continue;
    key = strip(text.substr(0, eq - 1));
    text = (eq + 1 < text.len()) ? strip(text.substr(eq + 1, text.len() - 1)) : "";
    case_meta[key] = text;
    if (key == "cycles") void'($sscanf(text, "%d", case_cycles));
    if (is_hex_pair(text) && $sscanf(text, "%h %h", addr, last) == 2) begin
      region_t r;
      r.name  = key;
      r.first = addr;
      r.last  = last;
      regions.push_back(r);
    end
  end
endtask

function string region_of(logic [39:0] addr);
  string names = "";
  foreach (regions[i]) begin
    if (addr >= regions[i].first && addr < regions[i].last)
      names = (names == "") ? regions[i].name : {names, ", ", regions[i].name};
  end
  return (names == "") ? "no named region" : names;
endfunction

// PROGRAM AND START
longint start_cycle;
int start_rd_beats;
int start_wr_beats;

task start_case(bit scribble);
  apb_write(REG_IRQ_ENABLE, 32'h3);
  foreach (case_regs[i]) apb_write(case_regs[i].offset, case_regs[i].value);
  start_rd_beats = mem.rd_beats;
  start_wr_beats = mem.wr_beats;
  start_cycle = cycle;
  start_job();

  // Job registers rewritten while the job runs must not reach it.
  if (scribble) begin
    foreach (case_regs[i]) begin
      if (case_regs[i].offset >= 12'h100) apb_write(case_regs[i].offset, ~case_regs[i].value);
    end
  end
endtask

// COMPARE
task compare_case(string dir);
  string lines[$];
  bit found;
  logic [39:0] addr;
  logic [255:0] want;
  logic [255:0] got;
  logic [31:0] mask;
  logic [31:0] value;
  logic [31:0] data;
  logic [39:0] first;
  int bytes = 0;
  int mismatches = 0;
  int line_first;
  int line_count;
  int lines_shown = 0;
  int stray = 0;
  int fd;
  bit listed[logic [34:0]];

  read_lines({dir, "/expect.hex"}, 1, lines, found);
  foreach (lines[i]) begin
    if ($sscanf(lines[i], "%h %h %h", addr, want, mask) != 3) begin
      fail($sformatf("%s/expect.hex: bad line '%s'", dir, strip(lines[i])));
      continue;
    end
    listed[addr[39:5]] = 1;
    got = mem.peek_line(addr);
    line_first = -1;
    line_count = 0;
    for (int b = 0; b < 32; b++) begin
      if (!mask[b]) continue;
      bytes++;
      if (got[8*b+:8] !== want[8*b+:8]) begin
        if (line_first < 0) line_first = b;
        line_count++;
      end
    end
    if (line_count > 0) begin
      first = addr + 40'(line_first);
      if (mismatches == 0) begin
        fail($sformatf(
             "first mismatch at %010h (%s): read %02h, expected %02h",
             first,
             region_of(
                 first
             ),
             got[8*line_first+:8],
             want[8*line_first+:8]
             ));
        if (mismatch_path != "") begin
          fd = $fopen(mismatch_path, "w");
          $fdisplay(fd, "%010h", first);
          $fclose(fd);
        end
      end
      if (lines_shown < 16) begin
        $display("  line %010h: %0d bytes differ from %010h (%s)", addr, line_count, first,
                 region_of(first));
        lines_shown++;
      end
      mismatches += line_count;
    end
  end
  checks++;
  if (mismatches > 0) fail($sformatf("%0d of %0d expected bytes differ", mismatches, bytes));
  $display("case %s: %0d expected bytes, %0d differ", dir, bytes, mismatches);

  // A completed job writes only chunks that expect.hex lists, because it lists every chunk
  // the model writes and its neighbours.
  if (case_meta.exists("outcome") && case_meta["outcome"] == "done") begin
    foreach (mem.written[key]) begin
      if (mem.written[key] == 0 || listed.exists(key)) continue;
      if (stray < 8)
        fail($sformatf(
             "write outside the expected chunks at %010h (%s)", {key, 5'b0}, region_of({key, 5'b0})
             ));
      stray++;
    end
    checks++;
    if (stray > 0) fail($sformatf("%0d chunks written outside the expected ones", stray));
  end

  read_lines({dir, "/expect_regs.txt"}, 1, lines, found);
  foreach (lines[i]) begin
    if ($sscanf(lines[i], "%h %h %h", addr, value, mask) != 3) begin
      fail($sformatf("%s/expect_regs.txt: bad line '%s'", dir, strip(lines[i])));
      continue;
    end
    // FAULT_INDEX keeps the last fault's index through a clean job
    if (after_fault && addr[11:0] == REG_FAULT_INDEX && case_meta.exists("outcome") &&
        case_meta["outcome"] == "done")
      continue;
    apb_read(addr[11:0], data);
    check_value(data, value, mask, $sformatf("register %03h after the job", addr[11:0]));
  end
endtask

// The beat counters must equal the beats seen on the ports. The busy counter is bounded by
// the cycles from the START write to the interrupt, because neither edge is visible exactly.
task check_port_counters(string what, string dir = "");
  logic [31:0] data;
  logic [31:0] busy;
  longint span = cycle - start_cycle;
  apb_expect(REG_PERF_RD_BEATS, mem.rd_beats - start_rd_beats, '1, {what, ": read beat counter"});
  apb_expect(REG_PERF_WR_BEATS, mem.wr_beats - start_wr_beats, '1, {what, ": write beat counter"});
  apb_read(REG_PERF_BUSY, busy);
  check(longint'(busy) <= span && span - longint'(busy) <= 48,
        $sformatf("%s: busy counter %0d for %0d cycles from START to the check", what, busy, span));
  apb_read(REG_PERF_MX_ACTIVE, data);
  check(data <= busy, $sformatf("%s: MAC-active counter %0d above busy %0d", what, data, busy));
  apb_read(REG_PERF_STALLS, data);
  check(data <= busy, $sformatf("%s: stall counter %0d above busy %0d", what, data, busy));
  if (dir != "") check_perf_file(what, dir);
  check_counters_hold(what);
endtask

// The counters count only while BUSY, so each must read the same again a while after the job.
localparam int COUNTER_HOLD_CYCLES = 64;

task check_counters_hold(string what);
  logic [31:0] held[BW_PERF_N];
  logic [31:0] data;
  for (int i = 0; i < BW_PERF_N; i++) apb_read(REG_PERF_BUSY + 12'(4 * i), held[i]);
  cycles(COUNTER_HOLD_CYCLES);
  for (int i = 0; i < BW_PERF_N; i++) begin
    apb_read(REG_PERF_BUSY + 12'(4 * i), data);
    check(data === held[i], $sformatf("%s: counter %03h went from %0d to %0d while idle", what,
                                        REG_PERF_BUSY + 12'(4 * i), held[i], data));
  end
endtask

// Counts that depend on the array size, and lower bounds of the stall counter set by waits
// that no timing can avoid. A wait may end up to four cycles short of the memory latency,
// because its first and last cycle are not seen on the ports.
task check_perf_file(string what, string dir);
  string lines[$];
  bit found;
  logic [31:0] addr;
  logic [31:0] data;
  string kind;
  int first;
  int second;
  int third;
  longint bound;
  int dim = int'(build_value[15:8]);
  read_lines({dir, "/expect_perf.txt"}, 0, lines, found);
  foreach (lines[i]) begin
    // Each kind is read with its own format, because Verilator's $sscanf returns -1 rather
    // than the count of items read when the line ends before the format does.
    if ($sscanf(lines[i], "%h %s", addr, kind) != 2) begin
      fail($sformatf("%s/expect_perf.txt: bad line '%s'", dir, strip(lines[i])));
      continue;
    end
    if (kind == "dim") begin
      if ($sscanf(lines[i], "%h %s %d %h", addr, kind, first, third) != 4) begin
        fail($sformatf("%s/expect_perf.txt: bad line '%s'", dir, strip(lines[i])));
        continue;
      end
      if (first != dim) continue;
      apb_expect(addr[11:0], third, '1, $sformatf("%s: counter %03h at MX_DIM %0d", what,
                                                 addr[11:0], dim));
    end else if (kind == "eq") begin
      if ($sscanf(lines[i], "%h %s %h", addr, kind, third) != 3) begin
        fail($sformatf("%s/expect_perf.txt: bad line '%s'", dir, strip(lines[i])));
        continue;
      end
      apb_expect(addr[11:0], third, '1, $sformatf("%s: counter %03h", what, addr[11:0]));
    end else if (kind == "min") begin
      if ($sscanf(lines[i], "%h %s %d %d %d", addr, kind, first, second, third) != 5) begin
        fail($sformatf("%s/expect_perf.txt: bad line '%s'", dir, strip(lines[i])));
        continue;
      end
      bound = longint'(first) * mem.rd_latency + longint'(second) * mem.wr_latency - 4 * third;
      apb_read(addr[11:0], data);
      check(longint'(data) >= bound, $sformatf(
            "%s: counter %03h is %0d, below the %0d cycles of %0d unavoidable waits",
            what, addr[11:0], data, bound, third));
    end else begin
      fail($sformatf("%s/expect_perf.txt: unknown kind '%s'", dir, kind));
    end
  end
endtask

// Job registers the first case wrote go back to their reset values, so the next case starts
// from the state its expected results assume.
task restore_job_registers(string dir);
  string lines[$];
  bit found;
  logic [39:0] addr;
  logic [31:0] value;
  read_lines({dir, "/job_resets.txt"}, 1, lines, found);
  foreach (lines[i]) begin
    if ($sscanf(lines[i], "%h %h", addr, value) != 2)
      fail($sformatf("%s/job_resets.txt: bad line '%s'", dir, strip(lines[i])));
    else apb_write(addr[11:0], value);
  end
endtask

task test_case();
  int scribble = 0;
  string after_dir = "";
  void'($value$plusargs("scribble=%d", scribble));
  void'($value$plusargs("after=%s", after_dir));
  if (case_dir == "") begin
    fail("no +case= directory given");
    return;
  end
  reset_release(4, 1);
  run_one_case(scribble != 0, after_dir);
endtask

// BATCH OF CASES
// Each line of the +list file names a case folder, the stem of its output files and the
// folder of the job that follows a fault (or -). A reset separates the cases, and each
// case writes STEM.result, so a case that never ran has no result.
task test_cases();
  string list_path;
  string lines[$];
  bit found;
  string dir;
  string stem;
  string after_dir;
  int failures_before;
  int protocol_before;
  int fd;
  if (!$value$plusargs("list=%s", list_path)) begin
    fail("no +list= file given");
    return;
  end
  read_lines(list_path, 1, lines, found);
  in_batch = 1;
  foreach (lines[i]) begin
    if ($sscanf(lines[i], "%s %s %s", dir, stem, after_dir) != 3) begin
      fail($sformatf("%s: bad line '%s'", list_path, strip(lines[i])));
      continue;
    end
    if (i > 0) reset_assert();
    $display("[%0d] case %s begins", cycle, dir);
    $fflush();
    reset_release(4, 1);
    case_dir = dir;
    dump_path = {stem, ".dump"};
    mismatch_path = {stem, ".mismatch"};
    failures_before = failures + apb.failures;
    protocol_before = mem.protocol_errors;
    job_lost = 0;
    after_fault = 0;
    // The folder goes through a variable because gcc 12 destroys the untaken string of a ?:
    // passed straight to a task that waits, which aborts the Verilator build in free().
    if (after_dir == "-") after_dir = "";
    run_one_case(0, after_dir);
    check(mem.protocol_errors == protocol_before,
          $sformatf("%0d AXI protocol errors", mem.protocol_errors - protocol_before));
    fd = $fopen({stem, ".result"}, "w");
    $fdisplay(fd, "%s", (failures + apb.failures == failures_before) ? "pass" : "fail");
    $fclose(fd);
    $display("[%0d] case %s ends, %0d failed checks", cycle, dir,
             failures + apb.failures - failures_before);
    $fflush();
  end
  in_batch = 0;
endtask

// MEASUREMENTS
// With +perf=1 every counter is printed after the job. With +perf=records the write rate is
// also taken from the counters between the first record address and the end of the job.
localparam string COUNTER_NAMES[14] = '{
    "busy_cycles",
    "retired",
    "mx_active",
    "smp_slices",
    "gaussians",
    "dc_lookups",
    "dc_hits",
    "axi_read_beats",
    "axi_write_beats",
    "stalls",
    "tiles_l0",
    "tiles_l1",
    "tiles_full",
    "records"
};
logic [31:0] phase_busy;
logic [31:0] phase_beats;
bit phase_seen;

task print_counters();
  logic [31:0] data;
  foreach (COUNTER_NAMES[i]) begin
    apb_read(REG_PERF_BUSY + 12'(4 * i), data);
    $display("perf %s %0d", COUNTER_NAMES[i], data);
  end
endtask

task watch_record_phase();
  phase_seen = 0;
  while (!ctl.irq && !record_address_seen()) @(posedge ctl.clk);
  if (ctl.irq) return;
  apb_read(REG_PERF_BUSY, phase_busy);
  apb_read(REG_PERF_WR_BEATS, phase_beats);
  phase_seen = 1;
endtask

task print_record_rate();
  logic [31:0] busy;
  logic [31:0] beats;
  check(phase_seen, "record rate: no record write seen before the interrupt");
  if (!phase_seen) return;
  apb_read(REG_PERF_BUSY, busy);
  apb_read(REG_PERF_WR_BEATS, beats);
  $display("perf record_bytes %0d", 32 * (beats - phase_beats));
  $display("perf record_cycles %0d", busy - phase_busy);
endtask

task run_one_case(bit scribble, string after_dir);
  bit ok;
  string perf = "";
  string previous_dir;
  void'($value$plusargs("perf=%s", perf));
  load_case(case_dir, ok);
  if (!ok) return;
  start_case(scribble);
  if (perf == "records") begin
    fork
      watch_record_phase();
    join_none
  end
  finish_job(case_dir);
  if (job_lost) return;
  check_port_counters(case_dir, case_dir);
  if (perf != "") print_counters();
  if (perf == "records") print_record_rate();
  compare_case(case_dir);
  if (dump_path != "") mem.dump_written(dump_path);

  // A faulted job leaves its fault bit set until software clears it, and the next job must
  // then pass without a reset. A follow-up job can name one of its own in its after key.
  previous_dir = case_dir;
  while (after_dir != "") begin
    check(ctl.irq === 1'b1, "interrupt not held after the job");
    cycles(20);
    compare_status(previous_dir);
    clear_status();
    restore_job_registers(previous_dir);
    after_fault = 1;
    load_case(after_dir, ok);
    if (!ok) return;
    $display("[%0d] follow-up job %s begins", cycle, after_dir);
    start_case(0);
    finish_job({after_dir, " after the job before"});
    if (job_lost) return;
    check_port_counters(after_dir, after_dir);
    compare_case(after_dir);
    previous_dir = after_dir;
    if (case_meta.exists("after")) after_dir = {after_dir, "/", case_meta["after"]};
    else after_dir = "";
  end
endtask

// STATUS, FAULT_INDEX and IRQ_STATUS again, to show the bits are sticky.
task compare_status(string dir);
  string lines[$];
  bit found;
  logic [39:0] addr;
  logic [31:0] value;
  logic [31:0] mask;
  logic [31:0] data;
  read_lines({dir, "/expect_regs.txt"}, 1, lines, found);
  foreach (lines[i]) begin
    if ($sscanf(lines[i], "%h %h %h", addr, value, mask) != 3) continue;
    if (!(addr[11:0] inside {REG_STATUS, REG_FAULT_INDEX, REG_IRQ_STATUS})) continue;
    apb_read(addr[11:0], data);
    check_value(data, value, mask, $sformatf("register %03h 20 cycles after the check", addr[11:0]));
  end
endtask

// RESET POINTS
function bit in_region(logic [39:0] addr, string name);
  foreach (regions[i]) begin
    if (regions[i].name == name && addr >= regions[i].first && addr < regions[i].last) return 1;
  end
  return 0;
endfunction

function bit load_open();
  foreach (mem.reads[i]) if (!in_region(mem.reads[i].addr, "ring")) return 1;
  return 0;
endfunction

function bit record_burst_cut();
  foreach (mem.aw_wait[i]) begin
    if (mem.aw_wait[i].beats > 0 && in_region(mem.aw_wait[i].addr, "records")) return 1;
  end
  return 0;
endfunction

function bit record_address_seen();
  foreach (mem.aw_wait[i]) if (in_region(mem.aw_wait[i].addr, "records")) return 1;
  foreach (mem.responses[i]) if (in_region(mem.responses[i].addr, "records")) return 1;
  return 0;
endfunction

// writes: a write burst cut with reads outstanding; load: a read outside the ring open;
// records: a record burst cut; gaussians: a few cycles after the first record address, while
// the rest of the batch is still in the Gaussian pipelines.
function bit reset_point(string point);
  case (point)
    "load": return load_open();
    "records": return record_burst_cut();
    "gaussians": return record_address_seen();
    default: return mem.write_data_pending() > 0 && mem.reads_open() > 0;
  endcase
endfunction

// A reset at the chosen point of the case, then the whole case again.
task reset_during_case(string dir);
  bit ok;
  int saved_stall = mem.stall_percent;
  int waited = 0;
  bit reached = 0;
  int dropped_reads;
  int dropped_writes;
  string point = "writes";
  void'($value$plusargs("reset_at=%s", point));

  load_case(dir, ok);
  if (!ok) return;
  mem.stall_percent = 60;
  start_case(0);
  while (!ctl.irq && waited < job_timeout) begin
    @(posedge ctl.clk);
    waited++;
    if (reset_point(point)) begin
      reached = 1;
      break;
    end
  end
  checks++;
  if (!reached) begin
    fail($sformatf("reset test: %s ended before the reset point %s", dir, point));
    return;
  end
  if (point == "gaussians") cycles(tb_random() % 16);
  dropped_reads  = mem.dropped_reads;
  dropped_writes = mem.dropped_writes;
  reset_assert();
  reset_release(3 + tb_random() % 10, 1);
  case (point)
    "load": check(mem.dropped_reads > dropped_reads, "reset test: the reset cut no load");
    "records": check(mem.cut_writes > 0 && mem.dropped_writes > dropped_writes,
                     "reset test: the reset cut no record burst");
    "gaussians": check(ctl.irq === 1'b0, "reset test: irq after reset");
    default:
    check(mem.cut_writes > 0 && mem.dropped_writes > dropped_writes &&
              mem.dropped_reads > dropped_reads, "reset test: the fabric saw nothing to drop");
  endcase
  mem.stall_percent = saved_stall;

  load_case(dir, ok);
  start_case(0);
  finish_job({dir, " after reset"});
  check_port_counters({dir, " after reset"});
  compare_case(dir);
endtask
