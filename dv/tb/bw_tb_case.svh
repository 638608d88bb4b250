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
string case_meta[string];

function bit is_blank(string line);
  for (int i = 0; i < line.len(); i++) begin
    if (line[i] == "#") return 1;
    if (line[i] != " " && line[i] != "\t" && line[i] != "\n" && line[i] != "\r") return 0;
  end
  return 1;
endfunction

function string strip(string text);
  int first = 0;
  int last = text.len() - 1;
  while (first <= last && (text[first] == " " || text[first] == "\t")) first++;
  while (last >= first && (text[last] == " " || text[last] == "\t" || text[last] == "\n" ||
                           text[last] == "\r"))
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
task start_case(bit scribble);
  apb_write(REG_IRQ_ENABLE, 32'h3);
  foreach (case_regs[i]) apb_write(case_regs[i].offset, case_regs[i].value);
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
    apb_read(addr[11:0], data);
    check_value(data, value, mask, $sformatf("register %03h after the job", addr[11:0]));
  end
endtask

task test_case();
  bit ok;
  int scribble = 0;
  void'($value$plusargs("scribble=%d", scribble));
  if (case_dir == "") begin
    fail("no +case= directory given");
    return;
  end
  reset_release(4, 1);
  load_case(case_dir, ok);
  if (!ok) return;
  start_case(scribble != 0);
  finish_job(case_dir);
  compare_case(case_dir);
  if (dump_path != "") mem.dump_written(dump_path);
endtask

// A reset while a write burst is cut and reads are outstanding, then the whole case again.
task reset_during_case(string dir);
  bit ok;
  int saved_stall = mem.stall_percent;
  int waited = 0;
  bit cut = 0;
  int dropped_reads;
  int dropped_writes;

  load_case(dir, ok);
  if (!ok) return;
  mem.stall_percent = 60;
  start_case(0);
  while (!ctl.irq && waited < job_timeout) begin
    @(posedge ctl.clk);
    waited++;
    if (mem.write_data_pending() > 0 && mem.reads_open() > 0) begin
      cut = 1;
      break;
    end
  end
  checks++;
  if (!cut) begin
    fail($sformatf("reset test: %s ended with no write burst cut", dir));
    return;
  end
  dropped_reads  = mem.dropped_reads;
  dropped_writes = mem.dropped_writes;
  reset_assert();
  reset_release(3 + tb_random() % 10, 1);
  check(
      mem.cut_writes > 0 && mem.dropped_writes > dropped_writes &&
            mem.dropped_reads > dropped_reads,
      "reset test: the fabric saw nothing to drop");
  mem.stall_percent = saved_stall;

  load_case(dir, ok);
  start_case(0);
  finish_job({dir, " after reset"});
  compare_case(dir);
endtask
