class bw_tb_mem;
  localparam int SPEC_MAX_READS = 32;
  localparam int SPEC_MAX_WRITES = 8;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  typedef logic [34:0] line_t;  // 32-byte line index, address bits [39:5]

  typedef struct {
    logic [5:0]  id;
    logic [39:0] addr;
    int          len;
    int          beat;
    longint      due;
  } read_t;

  typedef struct {
    logic [5:0]   id;
    logic [39:0]  addr;
    int           len;
    int           beats;
    logic [255:0] data[16];
    logic [31:0]  strb[16];
    longint       due;
    logic [1:0]   resp;
  } write_t;

  typedef struct {
    logic [39:0] first;
    logic [39:0] last;      // exclusive
    bit          is_write;
    logic [1:0]  resp;
  } error_t;

  typedef struct {
    logic [255:0] data;
    logic [31:0]  strb;
    logic         last;
  } wbeat_t;

  // PORT VALUES
  // Master outputs are copied in before tick(), and the slave outputs are driven from the
  // fields below after it.
  logic [5:0] awid;
  logic [39:0] awaddr;
  logic [7:0] awlen;
  logic awvalid;
  logic [255:0] wdata;
  logic [31:0] wstrb;
  logic wlast;
  logic wvalid;
  logic bready;
  logic [5:0] arid;
  logic [39:0] araddr;
  logic [7:0] arlen;
  logic arvalid;
  logic rready;
  logic awready = 0;
  logic wready = 0;
  logic arready = 0;
  logic [5:0] bid = 0;
  logic [1:0] bresp = 0;
  logic bvalid = 0;
  logic [5:0] rid = 0;
  logic [255:0] rdata = 0;
  logic [1:0] rresp = 0;
  logic rlast = 0;
  logic rvalid = 0;
  read_t read_log[$];  // every accepted read burst, cleared by the tests

  // MEMORY
  logic [255:0] mem[line_t];
  logic [31:0] written[line_t];  // bytes written by the master
  error_t errors[$];

  // SETTINGS
  int rd_latency = 200;
  int wr_latency = 200;
  int max_reads = SPEC_MAX_READS;
  int max_writes = SPEC_MAX_WRITES;
  int stall_percent = 25;
  bit interleave = 0;
  int unsigned rng[6];

  // STATE
  longint cycle = 0;
  read_t reads[$];
  write_t aw_wait[$];  // address accepted, data incomplete
  write_t responses[$];  // data complete, response pending
  wbeat_t wbeats[$];
  int writes_open = 0;
  int read_sel = -1;
  int bresp_sel = -1;

  // COUNTERS
  int rd_beats = 0;
  int wr_beats = 0;
  int rd_bursts = 0;
  int wr_bursts = 0;
  int rd_open_peak = 0;
  int wr_open_peak = 0;
  int dropped_reads = 0;
  int dropped_writes = 0;
  int cut_writes = 0;
  int protocol_errors = 0;

  // RANDOM STREAMS
  function int unsigned next_random(int stream);
    int unsigned x = rng[stream];
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    rng[stream] = x;
    return x;
  endfunction

  function bit stall(int stream, int percent);
    int unsigned r = next_random(stream);
    if (percent <= 0) return 0;
    // Long stalls now and then, so the master meets full queues.
    if (r % 1000 < 3) return 1;
    return (r >> 10) % 100 < percent;
  endfunction

  function void configure(int unsigned seed, int read_latency, int write_latency, int percent,
                          int reads_limit, int writes_limit, bit mix);
    rd_latency = read_latency;
    wr_latency = write_latency;
    stall_percent = percent;
    max_reads = reads_limit;
    max_writes = writes_limit;
    interleave = mix;
    for (int i = 0; i < 6; i++) rng[i] = 32'h9E37_79B9 * (seed + 1) + 32'h7F4A_7C15 * (i + 1);
    for (int i = 0; i < 6; i++) if (rng[i] == 0) rng[i] = 1;
  endfunction

  // BACKDOOR
  function void clear();
    mem.delete();
    written.delete();
    errors.delete();
  endfunction

  function void clear_written();
    written.delete();
  endfunction

  function void poke_line(logic [39:0] addr, logic [255:0] data);
    mem[addr[39:5]] = data;
  endfunction

  function logic [255:0] peek_line(logic [39:0] addr);
    line_t key = addr[39:5];
    if (mem.exists(key)) return mem[key];
    return '0;
  endfunction

  function logic [31:0] written_mask(logic [39:0] addr);
    line_t key = addr[39:5];
    if (written.exists(key)) return written[key];
    return '0;
  endfunction

  function void poke_entry(logic [39:0] addr, logic [127:0] entry);
    logic [255:0] line = peek_line(addr);
    if (addr[4]) line[255:128] = entry;
    else line[127:0] = entry;
    poke_line(addr, line);
  endfunction

  function void add_error(logic [39:0] first, logic [39:0] last, bit is_write, logic [1:0] resp);
    error_t e;
    e.first = first;
    e.last = last;
    e.is_write = is_write;
    e.resp = resp;
    errors.push_back(e);
  endfunction

  function logic [1:0] error_at(logic [39:0] addr, bit is_write);
    foreach (errors[i]) begin
      if (errors[i].is_write == is_write && addr + 32 > errors[i].first && addr < errors[i].last)
        return errors[i].resp;
    end
    return RESP_OKAY;
  endfunction

  function int reads_open();
    return reads.size();
  endfunction

  function int writes_outstanding();
    return writes_open;
  endfunction

  function int write_data_pending();
    int n = 0;
    foreach (aw_wait[i]) if (aw_wait[i].beats > 0) n++;
    return n;
  endfunction

  function void dump_written(string path);
    int fd = $fopen(path, "w");
    logic [255:0] data;
    foreach (written[key]) begin
      if (written[key] == 0) continue;
      data = mem.exists(key) ? mem[key] : '0;
      for (int b = 0; b < 32; b++) if (!written[key][b]) data[8*b+:8] = 8'h00;
      $fdisplay(fd, "%010h %064h %08h", {key, 5'b0}, data, written[key]);
    end
    $fclose(fd);
  endfunction

  function logic [39:0] beat_addr(logic [39:0] addr, int beat);
    return {addr[39:5], 5'b0} + 40'(32 * beat);
  endfunction

  // Writes land in memory when their response is sent, and reads sample memory when each beat
  // is sent, so a read or write that the master lets overtake another reveals itself.
  function void commit_write(write_t w);
    line_t key;
    for (int b = 0; b <= w.len; b++) begin
      key = beat_addr(w.addr, b) >> 5;
      if (!mem.exists(key)) mem[key] = '0;
      if (!written.exists(key)) written[key] = '0;
      for (int i = 0; i < 32; i++) begin
        if (w.strb[b][i]) begin
          mem[key][8*i+:8] = w.data[b][8*i+:8];
          written[key][i]  = 1'b1;
        end
      end
    end
  endfunction

  // RESET OF THE FABRIC
  // A write burst cut by reset is completed by the interconnect with the beats it holds, and no
  // response of a transaction from before the reset reaches the master afterwards.
  function void fabric_reset();
    foreach (aw_wait[i]) begin
      if (aw_wait[i].beats > 0) begin
        aw_wait[i].len = aw_wait[i].beats - 1;
        if (aw_wait[i].resp == RESP_OKAY) commit_write(aw_wait[i]);
        cut_writes++;
      end
    end
    foreach (responses[i]) if (responses[i].resp == RESP_OKAY) commit_write(responses[i]);
    dropped_reads += reads.size();
    dropped_writes += aw_wait.size() + responses.size();
    reads.delete();
    aw_wait.delete();
    responses.delete();
    wbeats.delete();
    writes_open = 0;
    read_sel = -1;
    bresp_sel = -1;
  endfunction

  // READ SELECTION
  function bit first_read_of_id(int index);
    for (int j = 0; j < index; j++) if (reads[j].id == reads[index].id) return 0;
    return 1;
  endfunction

  function int pick_read();
    int candidates[$];
    for (int i = 0; i < reads.size(); i++)
    if (reads[i].due <= cycle && first_read_of_id(i)) candidates.push_back(i);
    if (candidates.size() == 0) return -1;
    return candidates[next_random(4)%candidates.size()];
  endfunction

  function bit first_response_of_id(int index);
    for (int j = 0; j < index; j++) if (responses[j].id == responses[index].id) return 0;
    return 1;
  endfunction

  function int pick_response();
    int candidates[$];
    for (int i = 0; i < responses.size(); i++)
    if (responses[i].due <= cycle && first_response_of_id(i)) candidates.push_back(i);
    if (candidates.size() == 0) return -1;
    return candidates[next_random(5)%candidates.size()];
  endfunction

  // WRITE DATA MATCHING
  function void match_write_data();
    write_t w;
    wbeat_t beat;
    while (aw_wait.size() > 0 && wbeats.size() > 0) begin
      beat = wbeats.pop_front();
      w = aw_wait[0];
      w.data[w.beats] = beat.data;
      w.strb[w.beats] = beat.strb;
      if (beat.last != (w.beats == w.len)) begin
        protocol_errors++;
        $error("axi: wlast %0d on beat %0d of a %0d-beat burst at %010h", beat.last, w.beats,
               w.len + 1, w.addr);
      end
      if (w.beats == 0 && w.addr[4:0] != 0 && (beat.strb & ((32'h1 << w.addr[4:0]) - 1)) != 0) begin
        protocol_errors++;
        $error("axi: strobes below the unaligned start %010h", w.addr);
      end
      if (error_at(beat_addr(w.addr, w.beats), 1) != RESP_OKAY && w.resp == RESP_OKAY)
        w.resp = error_at(beat_addr(w.addr, w.beats), 1);
      w.beats++;
      if (w.beats == w.len + 1) begin
        w.due = cycle + wr_latency;
        responses.push_back(w);
        void'(aw_wait.pop_front());
      end else begin
        aw_wait[0] = w;
      end
    end
  endfunction

  // CHANNELS
  logic [255:0] rdata_next;
  logic [  1:0] rresp_next;
  logic [ 39:0] raddr;
  logic [ 39:0] baddr = 0;  // address of the burst whose response is on the B channel

  function void tick(bit rst_n);
    cycle++;
    if (!rst_n) begin
      if (reads.size() > 0 || aw_wait.size() > 0 || responses.size() > 0 || wbeats.size() > 0)
        fabric_reset();
      arready = 1'b0;
      awready = 1'b0;
      wready = 1'b0;
      rvalid = 1'b0;
      bvalid = 1'b0;
      rlast = 1'b0;
      rid = '0;
      rresp = '0;
      rdata = '0;
      bid = '0;
      bresp = '0;
    end else begin
      // address and data acceptance
      if (arvalid && arready) begin
        read_t r;
        r.id   = arid;
        r.addr = araddr;
        r.len  = arlen;
        r.beat = 0;
        r.due  = cycle + rd_latency;
        reads.push_back(r);
        read_log.push_back(r);
        rd_bursts++;
        if (reads.size() > rd_open_peak) rd_open_peak = reads.size();
      end
      if (awvalid && awready) begin
        write_t w;
        w.id = awid;
        w.addr = awaddr;
        w.len = awlen;
        w.beats = 0;
        w.due = 0;
        w.resp = RESP_OKAY;
        aw_wait.push_back(w);
        writes_open++;
        wr_bursts++;
        if (writes_open > wr_open_peak) wr_open_peak = writes_open;
      end
      if (wvalid && wready) begin
        wbeat_t b;
        b.data = wdata;
        b.strb = wstrb;
        b.last = wlast;
        wbeats.push_back(b);
        wr_beats++;
      end
      match_write_data();

      // read data
      if (rvalid && rready) begin
        rd_beats++;
        reads[read_sel].beat++;
        if (reads[read_sel].beat > reads[read_sel].len) begin
          reads.delete(read_sel);
          read_sel = -1;
        end
      end
      if (!rvalid || rready) begin
        if (read_sel < 0 || interleave) read_sel = pick_read();
        if (read_sel >= 0 && !stall(3, stall_percent / 2)) begin
          raddr = beat_addr(reads[read_sel].addr, reads[read_sel].beat);
          rresp_next = error_at(raddr, 0);
          rdata_next = (rresp_next == RESP_OKAY) ? peek_line(raddr) : '0;
          rvalid = 1'b1;
          rid = reads[read_sel].id;
          rdata = rdata_next;
          rresp = rresp_next;
          rlast = (reads[read_sel].beat == reads[read_sel].len);
        end else begin
          rvalid = 1'b0;
          if (interleave) read_sel = -1;
        end
      end

      // write responses
      if (bvalid && bready) begin
        responses.delete(bresp_sel);
        bresp_sel = -1;
        writes_open--;
      end
      if (!bvalid || bready) begin
        bresp_sel = pick_response();
        if (bresp_sel >= 0 && !stall(4, stall_percent / 2)) begin
          if (responses[bresp_sel].resp == RESP_OKAY) commit_write(responses[bresp_sel]);
          bvalid = 1'b1;
          bid = responses[bresp_sel].id;
          bresp = responses[bresp_sel].resp;
          baddr = responses[bresp_sel].addr;
        end else begin
          bvalid = 1'b0;
          bresp_sel = -1;
        end
      end

      // Outstanding limits are checked against the specification, not the model's own
      // limits, which a run can raise to let the master find its own.
      if (reads.size() > SPEC_MAX_READS) begin
        protocol_errors++;
        $error("axi: %0d reads outstanding", reads.size());
      end
      if (writes_open > SPEC_MAX_WRITES) begin
        protocol_errors++;
        $error("axi: %0d writes outstanding", writes_open);
      end

      // ready for the next cycle
      arready = (reads.size() < max_reads) && !stall(0, stall_percent);
      awready = (writes_open < max_writes) && !stall(1, stall_percent);
      wready  = (wbeats.size() < 32) && !stall(2, stall_percent);
    end
  endfunction
endclass
