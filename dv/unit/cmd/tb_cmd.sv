// Command processor testbench: ring memory, unit models and a scoreboard checker.
`timescale 1ns / 1ps
module tb_cmd;

  `include "bw_defs.vh"
  `include "bw_job.vh"

  localparam NU = 5;
  localparam RING_MAX = 512;
  localparam TIMEOUT = 400000;
  localparam WATCHDOG = 200000;  // whole run, about ten times the longest seed

  // TESTBENCH ENCODING IN THE CLASS-SPECIFIC BITS
  localparam TB_FAULT = 123;  // 5 bits: fault the unit model reports
  localparam TB_DELAY = 115;  // 8 bits: retire delay in units of two cycles
  localparam TB_PATH = 112;  // 2 bits: path that a DECIDE decides

  bit clk = 0;
  bit rst_n = 1;
  initial #0.2 rst_n = 0;
  always #1 clk = ~clk;

  int seed;
  int errors = 0;
  int checks = 0;
  int passed_tests = 0;
  int failed_tests = 0;

  // DUT PORTS
  logic [BW_JOB_W-1:0] job_cfg;
  logic job_start;
  logic [39:0] ring_base;
  logic [16:0] ring_size;
  logic [15:0] ring_tail;
  logic ring_head_wr_valid;
  logic [15:0] ring_head_wr_data;
  wire busy;
  wire [15:0] head;
  wire done;
  wire fault;
  wire [4:0] fault_code;
  wire [15:0] fault_index;
  wire fetch_req_valid;
  logic fetch_req_ready;
  wire [39:0] fetch_req_addr;
  wire [4:0] fetch_req_beats;
  logic fetch_rsp_valid;
  wire fetch_rsp_ready;
  logic [255:0] fetch_rsp_data;
  logic [1:0] fetch_rsp_resp;
  logic fetch_rsp_last;
  wire [255:0] op_desc;
  wire [2:0] op_tag;
  wire op_skip;
  wire [16:0] op_seq;
  wire [NU-1:0] op_valid;
  logic [NU-1:0] op_ready;
  logic [NU-1:0] ret_valid;
  logic [3*NU-1:0] ret_tag;
  logic [5*NU-1:0] ret_fault;
  logic [NU-1:0] unit_idle;
  wire abort;
  wire frame_start;
  wire wnote_valid;
  wire [12:0] wnote_spm_base;
  wire [12:0] wnote_spm_len;
  wire [39:0] wnote_dram_base;
  wire [31:0] wnote_dram_bytes;
  logic [1:0] tile_path;
  wire perf_retired;
  wire perf_stall;
  wire [3:0] wring_full;
  wire wring_open;
  logic [3:0] wring_rel;

  bw_cmd dut (.*);

  task automatic fail(input string msg);
    errors++;
    $display("ERROR [%0t] %s", $time, msg);
  endtask

  // RANDOM KNOBS
  int ready_pct = 70;  // unit op_ready probability
  int fetch_ready_pct = 60;
  int fetch_lat_max = 40;
  int fetch_gap_pct = 30;
  int delay_max = 20;

  // ============================================================
  // RING MEMORY AND FETCH STREAM MODEL
  // ============================================================
  bit [127:0] ring_mem[RING_MAX];
  bit [1:0] beat_err[RING_MAX/2];  // response of the beat holding entries 2k, 2k+1

  typedef struct {
    int first_beat;  // ring beat index
    int beats;
    longint ready_at;
  } fetch_t;
  fetch_t fetch_q[$];
  int rsp_beat = 0;
  longint cycle = 0;
  int fetch_requests = 0;

  function automatic bit entry_readable(int e);
    int size = ring_size;
    int h = head;
    int t = ring_tail;
    return ((e - h + size) % size) < ((t - h + size) % size);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      fetch_q.delete();
      rsp_beat = 0;
      fetch_req_ready <= 0;
      fetch_rsp_valid <= 0;
    end else begin
      // requests
      if (fetch_req_valid && fetch_req_ready) begin
        fetch_t f;
        automatic longint offset = fetch_req_addr - ring_base;
        fetch_requests++;
        if (!busy) fail("fetch request while idle");
        if (offset[4:0] != 0 || offset < 0 || offset >= 16 * ring_size)
          fail($sformatf("fetch address %h outside ring", fetch_req_addr));
        if (fetch_req_beats == 0 || fetch_req_beats > 16) fail("fetch burst length");
        f.first_beat = int'(offset / 32);
        f.beats = fetch_req_beats;
        if ((offset % 512) + 32 * f.beats > 512) fail("fetch burst crosses 512 bytes");
        for (int b = 0; b < f.beats; b++) begin
          automatic int e = 2 * (f.first_beat + b);
          if (!entry_readable(e) && !entry_readable(e + 1))
            fail($sformatf("fetch beat of entries %0d,%0d past the tail", e, e + 1));
        end
        f.ready_at = cycle + 1 + $urandom_range(fetch_lat_max);
        fetch_q.push_back(f);
      end
      fetch_req_ready <= ($urandom_range(99) < fetch_ready_pct);

      // responses
      if (fetch_rsp_valid && fetch_rsp_ready) begin
        rsp_beat++;
        if (rsp_beat == fetch_q[0].beats) begin
          void'(fetch_q.pop_front());
          rsp_beat = 0;
        end
      end
      if ((!fetch_rsp_valid || fetch_rsp_ready) && fetch_q.size() > 0 &&
          fetch_q[0].ready_at <= cycle && $urandom_range(
              99
          ) >= fetch_gap_pct) begin
        automatic int beat = fetch_q[0].first_beat + rsp_beat;
        fetch_rsp_valid <= 1;
        fetch_rsp_data  <= {ring_mem[2*beat+1], ring_mem[2*beat]};
        fetch_rsp_resp  <= beat_err[beat];
        fetch_rsp_last  <= (rsp_beat == fetch_q[0].beats - 1);
      end else if (fetch_rsp_ready) begin
        fetch_rsp_valid <= 0;
        fetch_rsp_data  <= {256{1'bx}};
      end
    end
  end

  // ============================================================
  // UNIT MODELS
  // ============================================================
  typedef struct {
    bit [255:0] desc;
    bit [2:0] tag;
    bit skip;
    longint retire_at;
  } unit_op_t;
  unit_op_t unit_q[NU][$];
  longint last_retire[NU];
  int idle_wait[NU];
  bit [1:0] path_now;

  // Bit 126 is WSYNC in a CONV and a DMA load, so there the testbench fault field leaves out
  // its bit 3. A ring CONV has no fault field, because WRING, WSYNC and WCOLD fill it.
  function automatic bit is_ring_op(bit [127:0] i);
    return i[126] && (i[5:0] == BW_OPC_CONV || i[5:0] == BW_OPC_DMA_LOAD);
  endfunction
  function automatic bit [4:0] tb_fault_of(bit [127:0] i);
    if (i[126] && i[5:0] == BW_OPC_CONV) return 5'd0;
    return is_ring_op(i) ? (i[TB_FAULT+:5] & 5'b10111) : i[TB_FAULT+:5];
  endfunction
  // chunks of a ring CONV, from the MAC array section
  function automatic int ring_chunks_of(bit [127:0] i);
    int k = i[106:104], cw = int'(i[112:110]) + 1, ow = int'(i[115:113]) + 1;
    int shift = int'(i[125:122]) - 4;
    return (k * k * cw * ow + (1 << shift) - 1) >> shift;
  endfunction

  // MAC ARRAY RING MODEL
  // A ring CONV at the head of the MAC array queue reads its chunks in order, each once its slot
  // is full and has been seen empty since this model released it, and releases each after a
  // few cycles. It retires only after its last release.
  int mx_chunk;  // next chunk of the head ring CONV, -1 when none is running
  int mx_chunks;
  int mx_hold;
  bit [3:0] mx_stale;
  bit [3:0] tb_loaded;  // testbench view: the slot's ring load has retired since the release
  bit [3:0] tb_free;  // released, no ring load issued into it since
  int ring_reads;
  int ring_load_overlap;  // ring loads issued while a ring CONV was in flight
  int last_issue_fence;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int u = 0; u < NU; u++) begin
        unit_q[u].delete();
        last_retire[u] = 0;
        idle_wait[u]   = 0;
      end
      op_ready  <= 0;
      ret_valid <= 0;
      unit_idle <= '1;
      tile_path <= BW_PATH_FULL;
      wring_rel <= 0;
      mx_chunk = -1;
      mx_stale = 0;
    end else begin
      if (job_start) tile_path <= BW_PATH_FULL;
      wring_rel <= 0;
      mx_stale &= wring_full;
      if (abort) mx_chunk = -1;
      else if (unit_q[1].size() > 0 && unit_q[1][0].desc[5:0] == BW_OPC_CONV &&
               unit_q[1][0].desc[126] && !unit_q[1][0].skip) begin
        automatic bit [127:0] c = unit_q[1][0].desc[127:0];
        automatic int slot;
        if (mx_chunk < 0) begin
          mx_chunk  = 0;
          mx_chunks = ring_chunks_of(c);
          mx_hold   = $urandom_range(6);
        end
        slot = (int'(unit_q[1][0].desc[128+120+:2]) + mx_chunk) % 4;
        if (mx_chunk < mx_chunks && (wring_open || (wring_full[slot] && !mx_stale[slot]))) begin
          if (mx_hold > 0) mx_hold--;
          else begin
            if (!wring_open && !tb_loaded[slot])
              fail($sformatf("ring slot %0d reported full before its load retired", slot));
            ring_reads++;
            wring_rel[slot] <= 1;
            tb_free[slot] = 1;
            mx_stale[slot] = 1;
            tb_loaded[slot] = 0;
            mx_chunk++;
            mx_hold = $urandom_range(6);
          end
        end
        if (mx_chunk < mx_chunks && unit_q[1][0].retire_at <= cycle)
          unit_q[1][0].retire_at = cycle + 1;
      end
      for (int u = 0; u < NU; u++) begin
        ret_valid[u] <= 0;
        if (abort) begin
          if (unit_q[u].size() > 0) begin
            unit_q[u].delete();
            idle_wait[u] = $urandom_range(6);
          end
          if (idle_wait[u] > 0) idle_wait[u]--;
          unit_idle[u] <= (idle_wait[u] == 0);
          op_ready[u]  <= $urandom_range(1);
          continue;
        end
        if (op_valid[u] && op_ready[u]) begin
          unit_op_t o;
          automatic int delay = 2 * op_desc[TB_DELAY+:8] + $urandom_range(delay_max);
          o.desc = op_desc;
          o.tag = op_tag;
          o.skip = op_skip;
          o.retire_at = cycle + 1 + delay;
          if (o.retire_at <= last_retire[u]) o.retire_at = last_retire[u] + 1;
          last_retire[u] = o.retire_at;
          unit_q[u].push_back(o);
        end
        if (unit_q[u].size() > 0 && unit_q[u][0].retire_at <= cycle) begin
          automatic unit_op_t o = unit_q[u].pop_front();
          ret_valid[u] <= 1;
          ret_tag[3*u+:3] <= o.tag;
          ret_fault[5*u+:5] <= tb_fault_of(o.desc[127:0]);
          if (u == 1) mx_chunk = -1;
          if (u == 4 && o.desc[5:0] == BW_OPC_PATH_DECIDE) tile_path <= o.desc[TB_PATH+:2];
          if (u == 4 && o.desc[5:0] == BW_OPC_PATH_BEGIN) tile_path <= BW_PATH_FULL;
        end
        op_ready[u]  <= ($urandom_range(99) < ready_pct);
        unit_idle[u] <= (unit_q[u].size() == 0) && !(op_valid[u] && op_ready[u]);
      end
    end
  end

  // ============================================================
  // REFERENCE DECODE (from the interface specification)
  // ============================================================
  typedef struct {
    bit [255:0] desc;
    int unit;
    bit [16:0] seq;
    bit skip;
    int ring;
    int prog;  // program position
    int fence_before;  // program position of the last fence before it
  } exp_op_t;

  exp_op_t exp_ops[$];
  int exp_rslot[int];  // ring slot of each ring load, by operation index
  int exp_instr_count;  // instructions decoded up to the end or the fault
  bit exp_fault;
  bit [4:0] exp_code;
  int exp_index;
  int exp_end_index;
  int exp_frames;
  int exp_unit_fault;
  bit [4:0] exp_unit_code;
  int exp_unit_frames;
  bit exp_ended;
  bit [127:0] prog[$];
  int prog_ring[$];

  function automatic int unit_of(bit [5:0] opc);
    case (opc)
      BW_OPC_CONV, BW_OPC_GEMM: return 1;
      BW_OPC_NORM, BW_OPC_ACT, BW_OPC_REDUCE: return 2;
      BW_OPC_BILINEAR: return 3;
      BW_OPC_DMA_LOAD, BW_OPC_DMA_STORE: return 0;
      BW_OPC_PATH_BEGIN, BW_OPC_PATH_GATHER, BW_OPC_PATH_DECIDE, BW_OPC_PATH_EMIT: return 4;
      default: return -1;
    endcase
  endfunction

  // DMA encoding rules, from the DMA section of the interface specification
  function automatic bit dma_illegal(bit [127:0] in, bit [127:0] ext);
    bit load = in[5:0] == BW_OPC_DMA_LOAD;
    bit table_load = in[102];
    bit block = in[105];
    bit ra = in[41:29] != 0, rb = in[67:55] != 0, w = in[93:81] != 0;
    if (!in[13] || ext[71:40] == 0) return 1;
    if (in[127] || in[100:94] != 0 || in[101] || rb) return 1;
    if (load && ((!table_load && !w) || ra)) return 1;
    if (!load && (!ra || w || table_load || in[126])) return 1;
    if (table_load && (block || ext[93:86] != 0 || in[108:106] != 0 || w || ext[76:72] != 5'h1F))
      return 1;
    if (block && ext[105:94] == 0) return 1;
    return 0;
  endfunction

  function automatic bit [4:0] lowest(bit [4:0] f);
    for (int i = 0; i < 5; i++) if (f[i]) return 5'(1 << i);
    return 0;
  endfunction

  // The reference itself must have found the decode fault, at ring index index.
  task automatic expect_illegal(input string name, input int index);
    checks++;
    if (!exp_fault || exp_code != 5'b00001 || exp_index != index)
      fail($sformatf("%s: reference expects no illegal instruction at %0d", name, index));
  endtask

  // W against RA and RB of one operation, for the classes that may not overlap them
  function automatic bit rw_overlap(bit [127:0] i);
    bit [5:0] opc = i[5:0];
    int ra_b = i[28:16], ra_l = i[41:29], rb_b = i[54:42], rb_l = i[67:55];
    int w_b = i[80:68], w_l = i[93:81];
    if (!(opc inside {BW_OPC_CONV, BW_OPC_GEMM, BW_OPC_NORM, BW_OPC_ACT, BW_OPC_REDUCE,
                      BW_OPC_BILINEAR, BW_OPC_PATH_GATHER}))
      return 0;
    if (w_l == 0) return 0;
    if (ra_l != 0 && ra_b < w_b + w_l && w_b < ra_b + ra_l) return 1;
    if (rb_l != 0 && rb_b < w_b + w_l && w_b < rb_b + rb_l) return 1;
    return 0;
  endfunction

  function automatic void reference(int lag, int head_index);
    bit [127:0] slots[16];
    longint lookups = 0, commits = 0;
    int last_fence = -1;
    bit [1:0] path = BW_PATH_FULL;
    bit ring_set = 0;
    int ring_rb = 0, ring_wr = 0, chunks = 0, loads = 0;
    int first_unit_fault = -1;
    exp_ops.delete();
    exp_rslot.delete();
    exp_unit_fault = -1;
    exp_fault = 0;
    exp_frames = 0;
    exp_instr_count = 0;
    exp_ended = 0;
    for (int i = 0; i < 16; i++) slots[i] = 0;
    foreach (prog[p]) begin
      bit [127:0] in = prog[p];
      bit [5:0] opc = in[5:0];
      int ring = prog_ring[p];
      bit [1:0] err = beat_err[ring/2];
      bit illegal = 0;
      int npix = in[100:94];
      exp_instr_count++;
      if (err != 0) begin
        exp_fault = 1;
        exp_code  = (err == BW_RESP_DECERR) ? 5'b01000 : 5'b10000;
        exp_index = ring;
        break;
      end
      if (opc == BW_OPC_SET) begin
        if (in[10]) slots[in[9:6]][127:64] = in[127:64];
        else slots[in[9:6]][63:0] = in[127:64];
        continue;
      end
      if (unit_of(opc) < 0 && opc != BW_OPC_FENCE) illegal = 1;
      if (in[15:14] != 0) illegal = 1;
      if (opc != BW_OPC_FENCE) begin
        if (npix > 64) illegal = 1;
        if (in[41:29] != 0 && int'(in[28:16]) + int'(in[41:29]) > 7168) illegal = 1;
        if (in[67:55] != 0 && int'(in[54:42]) + int'(in[67:55]) > 7168) illegal = 1;
        if (in[93:81] != 0 && int'(in[80:68]) + int'(in[93:81]) > 7168) illegal = 1;
        if (opc == BW_OPC_BILINEAR && in[101] && npix > 0 && lookups + npix - 1 - lag >= commits)
          illegal = 1;
        if (opc == BW_OPC_REDUCE && in[101] && npix > 0 &&
            commits + npix - 1 >= 256 + (lookups > lag ? lookups - lag : 0))
          illegal = 1;
        if (rw_overlap(in)) illegal = 1;
        if (opc == BW_OPC_DMA_LOAD || opc == BW_OPC_DMA_STORE)
          if (dma_illegal(in, in[13] ? slots[in[12:9]] : 128'd0)) illegal = 1;
      end
      // weight ring rules of the command processor section
      begin
        bit [127:0] x = in[13] ? slots[in[12:9]] : 128'd0;
        bit r_conv = opc == BW_OPC_CONV && in[126];
        bit r_load = opc == BW_OPC_DMA_LOAD && in[126];
        int q = 2 << ring_wr;
        int lo = ring_rb + (loads % 4) * q;
        if (chunks - loads > 4 && !r_load) illegal = 1;
        if (r_conv && (in[125:122] < 4 || in[125:122] > 8 || x[121:120] != 2'(chunks % 4) ||
                       in[8:6] != 0 || (ring_set && (int'(in[54:42]) != ring_rb ||
                                                     int'(in[125:122]) != ring_wr || in[127]))))
          illegal = 1;
        if (r_load && (loads >= chunks || in[102] || int'(in[80:68]) < lo ||
                       int'(in[80:68]) + int'(in[93:81]) > lo + q))
          illegal = 1;
        if (!illegal && r_conv) begin
          ring_set = 1;
          ring_rb = in[54:42];
          ring_wr = in[125:122];
          // a cold CONV owes four more loads, the chunks no DMA load brought before it
          chunks += ring_chunks_of(in) + (in[127] ? 4 : 0);
        end
        if (!illegal && r_load) begin
          exp_rslot[exp_ops.size()] = loads % 4;
          loads++;
        end
        if (!illegal && opc == BW_OPC_FENCE) begin
          ring_set = 0;
          chunks = 0;
          loads = 0;
        end
      end
      if (illegal) begin
        exp_fault = 1;
        exp_code  = 5'b00001;
        exp_index = ring;
        break;
      end
      if (opc == BW_OPC_FENCE) begin
        last_fence = p;
        if (in[103]) begin
          lookups = 0;
          commits = 0;
          exp_frames++;
        end
        if (in[102]) begin
          exp_end_index = (ring + 1) % ring_size;
          exp_ended = 1;
          break;
        end
        continue;
      end
      begin
        exp_op_t o;
        bit [2:0] pm = in[8:6];
        o.desc = {in[13] ? slots[in[12:9]] : 128'd0, in};
        o.unit = unit_of(opc);
        o.seq  = 0;
        if (opc == BW_OPC_BILINEAR && in[101]) begin
          o.seq = 17'(lookups);
          lookups += npix;
        end
        if (opc == BW_OPC_REDUCE && in[101]) begin
          o.seq = 17'(commits);
          commits += npix;
        end
        o.skip = (pm != 0) && !(path <= 2 && pm[path]);
        if (opc == BW_OPC_PATH_DECIDE) path = in[TB_PATH+:2];
        if (opc == BW_OPC_PATH_BEGIN) path = BW_PATH_FULL;
        o.ring = ring;
        o.prog = p;
        o.fence_before = last_fence;
        exp_ops.push_back(o);
        if (tb_fault_of(in) != 0 && exp_unit_fault < 0) begin
          exp_unit_fault  = exp_ops.size() - 1;
          exp_unit_code   = lowest(tb_fault_of(in));
          exp_unit_frames = exp_frames;
        end
      end
    end
    // an operation fault comes before any later decode fault or the end
    if (exp_unit_fault >= 0) begin
      exp_fault  = 1;
      exp_code   = exp_unit_code;
      exp_index  = exp_ops[exp_unit_fault].ring;
      exp_frames = exp_unit_frames;
    end
  endfunction

  // ============================================================
  // SCOREBOARD CHECKER (recomputes conflicts from the descriptors)
  // ============================================================
  typedef struct {
    bit [255:0] desc;
    int tag;
    int order;
  } flight_t;
  flight_t flight[$];
  int issued;
  int retired_ops;
  bit retired_flag[int];  // by issue order
  int wnotes_expected[$];
  int wnote_count;
  int frame_count;
  longint frame_cycles[$];
  int retire_pulses;
  int stall_cycles;
  int max_flight;
  int overlap_seen;  // issues made while an independent op was in flight
  int open_in_flight;  // cycles with a pending fault signalled behind an op in flight

  always @(posedge clk) if (rst_n && wring_open && flight.size() != 0) open_in_flight++;

  function automatic bit spm_hit(int a_base, int a_len, int b_base, int b_len);
    if (a_len == 0 || b_len == 0) return 0;
    return (a_base < b_base + b_len) && (b_base < a_base + a_len);
  endfunction

  function automatic bit must_wait(bit [255:0] y, bit [255:0] o);
    bit [127:0] yi = y[127:0], oi = o[127:0];
    bit [127:0] yx = y[255:128], ox = o[255:128];
    bit [5:0] yc = yi[5:0], oc = oi[5:0];
    bit y_dr, y_dw, o_dr, o_dw, y_hr, y_hw, o_hr, o_hw, y_pr, y_pw, o_pr, o_pw;
    longint yb = yx[39:0], yl = yx[71:40], ob = ox[39:0], ol = ox[71:40];
    // scratchpad
    if (spm_hit(yi[28:16], yi[41:29], oi[80:68], oi[93:81])) return 1;
    if (spm_hit(yi[54:42], yi[67:55], oi[80:68], oi[93:81])) return 1;
    if (spm_hit(yi[80:68], yi[93:81], oi[28:16], oi[41:29])) return 1;
    if (spm_hit(yi[80:68], yi[93:81], oi[54:42], oi[67:55]) &&
        !(yc == BW_OPC_DMA_LOAD && yi[126] && oc == BW_OPC_CONV && oi[126]))
      return 1;
    if (spm_hit(yi[80:68], yi[93:81], oi[80:68], oi[93:81])) return 1;
    // system memory
    y_dr = (yc == BW_OPC_DMA_LOAD || yc == BW_OPC_BILINEAR) && yl != 0;
    y_dw = (yc == BW_OPC_DMA_STORE || yc == BW_OPC_PATH_EMIT) && yl != 0;
    o_dr = (oc == BW_OPC_DMA_LOAD || oc == BW_OPC_BILINEAR) && ol != 0;
    o_dw = (oc == BW_OPC_DMA_STORE || oc == BW_OPC_PATH_EMIT) && ol != 0;
    if (((y_dr && o_dw) || (y_dw && (o_dr || o_dw))) && yb < ob + ol && ob < yb + yl) return 1;
    // hyperplane table, tile path, writer
    y_hr = yc == BW_OPC_BILINEAR && yi[101];
    o_hr = oc == BW_OPC_BILINEAR && oi[101];
    y_hw = yc == BW_OPC_DMA_LOAD && yi[102];
    o_hw = oc == BW_OPC_DMA_LOAD && oi[102];
    if ((y_hr && o_hw) || (y_hw && (o_hr || o_hw))) return 1;
    y_pw = yc == BW_OPC_PATH_BEGIN || yc == BW_OPC_PATH_DECIDE;
    o_pw = oc == BW_OPC_PATH_BEGIN || oc == BW_OPC_PATH_DECIDE;
    y_pr = yc == BW_OPC_PATH_GATHER || yc == BW_OPC_PATH_EMIT || yi[8:6] != 0;
    o_pr = oc == BW_OPC_PATH_GATHER || oc == BW_OPC_PATH_EMIT || oi[8:6] != 0;
    if ((y_pr && o_pw) || (y_pw && (o_pr || o_pw))) return 1;
    if (yc == BW_OPC_PATH_EMIT && oc == BW_OPC_PATH_EMIT) return 1;
    return 0;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      automatic int n_valid = $countones(op_valid);
      if (n_valid > 1) fail($sformatf("op_valid %b not one-hot", op_valid));
      // retires free their operations first; the DUT may reuse a slot a cycle later
      for (int u = 0; u < NU; u++) begin
        if (ret_valid[u]) begin
          automatic int found = -1;
          foreach (flight[i]) if (flight[i].tag == ret_tag[3*u+:3]) found = i;
          if (found < 0) fail($sformatf("retire of tag %0d not in flight", ret_tag[3*u+:3]));
          else begin
            if (exp_rslot.exists(flight[found].order)) tb_loaded[exp_rslot[flight[found].order]] = 1;
            retired_flag[flight[found].order] = 1;
            retired_ops++;
            flight.delete(found);
          end
        end
      end
      for (int u = 0; u < NU; u++) begin
        if (op_valid[u] && op_ready[u]) begin
          flight_t f;
          exp_op_t e;
          checks++;
          if (abort) fail("issue during abort");
          if (issued >= exp_ops.size()) begin
            fail($sformatf("unexpected issue of %h", op_desc[127:0]));
          end else begin
            e = exp_ops[issued];
            if (u != e.unit)
              fail($sformatf("op %0d issued to unit %0d, expected %0d", issued, u, e.unit));
            if (op_desc !== e.desc)
              fail($sformatf("op %0d desc %h expected %h", issued, op_desc, e.desc));
            if (op_seq !== e.seq)
              fail($sformatf("op %0d seq %0d expected %0d", issued, op_seq, e.seq));
            if (op_skip !== e.skip)
              fail($sformatf("op %0d skip %0d expected %0d", issued, op_skip, e.skip));
            // the slots count as loaded again after every fence
            if (e.fence_before != last_issue_fence) begin
              tb_loaded = 4'hF;
              tb_free = 0;
              last_issue_fence = e.fence_before;
            end
            if (e.desc[5:0] == BW_OPC_CONV && e.desc[126] && e.desc[127]) begin
              tb_loaded = 0;
              tb_free = 4'hF;
            end
            if (exp_rslot.exists(issued)) begin
              automatic int q = exp_rslot[issued];
              if (!tb_free[q]) fail($sformatf("ring load %0d issued into slot %0d before its release", issued, q));
              tb_free[q] = 0;
              foreach (flight[i])
              if (flight[i].desc[5:0] == BW_OPC_CONV && flight[i].desc[126]) begin
                ring_load_overlap++;
                break;
              end
            end
            // every operation before the last fence has retired
            foreach (exp_ops[k])
            if (k < issued && exp_ops[k].prog < e.fence_before && !retired_flag.exists(k))
              fail($sformatf("op %0d issued across a fence before op %0d retired", issued, k));
          end
          foreach (flight[i]) begin
            if (flight[i].tag == op_tag) fail($sformatf("tag %0d issued twice", op_tag));
            if (must_wait(op_desc, flight[i].desc))
              fail($sformatf(
                   "op %0d issued over conflicting op %0d in flight", issued, flight[i].order));
          end
          if (flight.size() > 0) overlap_seen++;
          f.desc  = op_desc;
          f.tag   = op_tag;
          f.order = issued;
          flight.push_back(f);
          if (flight.size() > 8) fail("more than 8 operations in flight");
          if (flight.size() > max_flight) max_flight = flight.size();
          if (op_desc[93:81] != 0 ||
              ((op_desc[5:0] == BW_OPC_DMA_STORE || op_desc[5:0] == BW_OPC_PATH_EMIT) &&
               op_desc[128+40+:32] != 0))
            wnotes_expected.push_back(issued);
          issued++;
        end
      end
      if (wnote_valid) begin
        if (wnotes_expected.size() == 0) fail("unexpected write notice");
        else begin
          automatic int k = wnotes_expected.pop_front();
          automatic bit [255:0] d = exp_ops[k].desc;
          automatic
          bit
          dw = (d[5:0] == BW_OPC_DMA_STORE || d[5:0] == BW_OPC_PATH_EMIT) && d[199:168] != 0;
          if (wnote_spm_base != (d[93:81] != 0 ? d[80:68] : 13'd0) || wnote_spm_len != d[93:81] ||
              wnote_dram_base != (dw ? d[167:128] : 40'd0) ||
              wnote_dram_bytes != (dw ? d[199:168] : 32'd0))
            fail($sformatf("write notice of op %0d wrong", k));
          wnote_count++;
        end
      end
      if (frame_start) begin
        frame_count++;
        frame_cycles.push_back(cycle);
      end
      if (perf_retired) retire_pulses++;
      if (perf_stall) stall_cycles++;
    end
  end

  // ============================================================
  // SOFTWARE SIDE
  // ============================================================
  int sw_next;  // next program instruction to place in the ring

  task automatic feed_ring();
    int size = ring_size;
    int used = (ring_tail - head + size) % size;
    if (sw_next < prog.size() && used < size - 1) begin
      int t = ring_tail;
      ring_mem[t] = prog[sw_next];
      prog_ring.push_back(t);
      sw_next++;
      ring_tail <= 16'((t + 1) % size);
    end
  endtask

  function automatic bit [BW_JOB_W-1:0] make_cfg(int lag);
    bit [BW_JOB_W-1:0] c = '0;
    c[BW_JOB_VIEWS+:3] = 3;
    c[BW_JOB_MAP_W+:9] = 64;
    c[BW_JOB_MAP_H+:9] = 48;
    c[BW_JOB_CHANNELS+:9] = 64;
    c[BW_JOB_HYPS+:9] = 128;
    c[BW_JOB_LOG2R+:2] = 2;
    c[BW_JOB_LOG2T+:3] = 3;
    c[BW_JOB_SIG_K+:6] = 16;
    c[BW_JOB_SH_DEG+:2] = 3;
    c[BW_JOB_LAG+:8] = 8'(lag);
    return c;
  endfunction

  // Ring indices are assigned while feeding, so the program is laid out first
  // to let the reference see fetch errors and indices.
  task automatic layout_ring(int head_index);
    int size = ring_size;
    prog_ring.delete();
    for (int p = 0; p < prog.size(); p++) prog_ring.push_back((head_index + p) % size);
  endtask

  // Run one job: returns when busy falls. The program must fit the checker's view.
  task automatic run_job(string name, int lag, int head_index, bit trickle = 0,
                         bit expect_param_fault = 0);
    longint start_cycle;
    int issued_before;
    bit saw_done = 0, saw_fault = 0;
    bit [4:0] got_code;
    int got_index;
    int errors_before = errors;
    int requests_before = fetch_requests;
    layout_ring(head_index);
    reference(lag, head_index);
    prog_ring.delete();
    flight.delete();
    retired_flag.delete();
    wnotes_expected.delete();
    issued = 0;
    retired_ops = 0;
    wnote_count = 0;
    frame_count = 0;
    frame_cycles.delete();
    retire_pulses = 0;
    stall_cycles = 0;
    max_flight = 0;
    overlap_seen = 0;
    open_in_flight = 0;
    ring_reads = 0;
    ring_load_overlap = 0;
    tb_loaded = 4'hF;
    tb_free = 0;
    last_issue_fence = -2;
    sw_next = 0;
    job_cfg <= make_cfg(lag);

    // head and tail
    @(posedge clk);
    ring_head_wr_valid <= 1;
    ring_head_wr_data <= 16'(head_index);
    ring_tail <= 16'(head_index);
    @(posedge clk);
    ring_head_wr_valid <= 0;
    @(posedge clk);
    if (head != head_index) fail("RING_HEAD write not taken while idle");
    if (!trickle)
      while (sw_next < prog.size() && sw_next < ring_size - 1) begin
        feed_ring();
        @(posedge clk);
      end
    job_start <= 1;
    @(posedge clk);
    job_start <= 0;
    start_cycle = cycle;
    do begin
      @(posedge clk);
      if (trickle ? ($urandom_range(3) == 0) : 1) feed_ring();
      if (done) saw_done = 1;
      if (fault) begin
        saw_fault = 1;
        got_code  = fault_code;
        got_index = fault_index;
      end
      if (cycle - start_cycle > TIMEOUT) begin
        fail($sformatf("%s: timeout, busy stuck", name));
        break;
      end
    end while (busy || done || fault);
    repeat (3) @(posedge clk);

    // outcome
    checks++;
    if (expect_param_fault) begin
      if (!saw_fault || got_code != 5'b00001 || got_index != head_index)
        fail($sformatf("%s: job parameters not rejected", name));
      if (issued != 0 || fetch_requests != requests_before)
        fail($sformatf("%s: fetch or issue after a parameter fault", name));
    end else if (exp_fault) begin
      if (!saw_fault)
        fail($sformatf("%s: expected fault %b at %0d, none", name, exp_code, exp_index));
      else if (got_code != exp_code || got_index != exp_index)
        fail($sformatf(
             "%s: fault %b at %0d, expected %b at %0d",
             name,
             got_code,
             got_index,
             exp_code,
             exp_index
             ));
      if (saw_done) fail($sformatf("%s: done after a fault", name));
      if (exp_unit_fault >= 0 ? issued <= exp_unit_fault : issued != exp_ops.size())
        fail($sformatf("%s: %0d operations issued before the fault", name, issued));
      if (head != exp_index) fail($sformatf("%s: RING_HEAD %0d after fault", name, head));
      if (frame_count != exp_frames + 1)
        fail($sformatf("%s: %0d frame starts, expected %0d", name, frame_count, exp_frames + 1));
    end else begin
      if (!saw_done || saw_fault) fail($sformatf("%s: no clean done", name));
      if (issued != exp_ops.size())
        fail($sformatf("%s: %0d operations issued, expected %0d", name, issued, exp_ops.size()));
      if (retired_ops != issued)
        fail($sformatf("%s: %0d retired of %0d", name, retired_ops, issued));
      if (head != exp_end_index)
        fail($sformatf("%s: RING_HEAD %0d, expected %0d", name, head, exp_end_index));
      if (retire_pulses != exp_instr_count)
        fail(
            $sformatf(
            "%s: %0d retired-instruction events, expected %0d", name, retire_pulses, exp_instr_count
            ));
      if (frame_count != exp_frames)
        fail($sformatf("%s: %0d frame starts, expected %0d", name, frame_count, exp_frames));
    end
    if (wnotes_expected.size() != 0) fail($sformatf("%s: write notices missing", name));
    if (errors == errors_before) begin
      passed_tests++;
      $display("PASS %s (%0d ops, max %0d in flight, %0d cycles)", name, issued, max_flight,
               cycle - start_cycle);
    end else begin
      failed_tests++;
      $display("FAIL %s", name);
    end
  endtask

  // ============================================================
  // INSTRUCTION BUILDERS
  // ============================================================
  function automatic bit [127:0] op(bit [5:0] opc, int ra_b = 0, int ra_l = 0, int rb_b = 0,
                                    int rb_l = 0, int w_b = 0, int w_l = 0);
    bit [127:0] i = '0;
    i[5:0]   = opc;
    i[28:16] = 13'(ra_b);
    i[41:29] = 13'(ra_l);
    i[54:42] = 13'(rb_b);
    i[67:55] = 13'(rb_l);
    i[80:68] = 13'(w_b);
    i[93:81] = 13'(w_l);
    return i;
  endfunction

  function automatic bit [127:0] with_slot(bit [127:0] i, int s);
    i[12:9] = 4'(s);
    i[13]   = 1;
    return i;
  endfunction

  function automatic bit [127:0] with_delay(bit [127:0] i, int d);
    i[TB_DELAY+:8] = 8'(d);
    return i;
  endfunction

  function automatic bit [127:0] with_fault(bit [127:0] i, bit [4:0] f);
    i[TB_FAULT+:5] = f;
    return i;
  endfunction

  function automatic bit [127:0] with_seq(bit [127:0] i, int npix);
    i[100:94] = 7'(npix);
    i[101] = 1;
    return i;
  endfunction

  function automatic bit [127:0] set_half(int s, bit high, bit [63:0] data);
    bit [127:0] i = '0;
    i[5:0] = BW_OPC_SET;
    i[9:6] = 4'(s);
    i[10] = high;
    i[127:64] = data;
    return i;
  endfunction

  function automatic bit [127:0] fence(bit is_end, bit frame = 0);
    bit [127:0] i = '0;
    i[5:0] = BW_OPC_FENCE;
    i[102] = is_end;
    i[103] = frame;
    return i;
  endfunction

  function automatic bit [63:0] dram(longint base, int bytes);
    return {bytes[23:0], base[39:0]};
  endfunction

  // low half of a slot: base [39:0], bytes [71:40] straddles the halves
  task automatic set_dram(int s, longint base, int bytes);
    bit [127:0] x = '0;
    x[39:0]  = base[39:0];
    x[71:40] = bytes;
    prog.push_back(set_half(s, 0, x[63:0]));
    prog.push_back(set_half(s, 1, x[127:64]));
  endtask

  // ============================================================
  // RANDOM PROGRAMS
  // ============================================================
  task automatic random_program(int length, int lag, bit allow_faults, bit allow_illegal,
                                bit spread = 0);
    longint lookups = 0, commits = 0;
    int spm_bases[] = '{0, 8, 16, 40, 4096, 4100, 6144, 7100};
    int spm_lens[] = '{0, 4, 8, 16, 64};
    longint dram_bases[] = '{'h1000, 'h1080, 'h2000, 'h8000};
    int dram_lens[] = '{0, 64, 256, 512};
    bit [5:0] classes[] = '{
        BW_OPC_CONV,
        BW_OPC_GEMM,
        BW_OPC_NORM,
        BW_OPC_ACT,
        BW_OPC_REDUCE,
        BW_OPC_BILINEAR,
        BW_OPC_DMA_LOAD,
        BW_OPC_DMA_STORE,
        BW_OPC_PATH_BEGIN,
        BW_OPC_PATH_GATHER,
        BW_OPC_PATH_DECIDE,
        BW_OPC_PATH_EMIT
    };
    prog.delete();
    for (int n = 0; n < length; n++) begin
      int kind = $urandom_range(99);
      if (kind < 10) begin
        set_dram($urandom_range(15), dram_bases[$urandom_range(3)], dram_lens[$urandom_range(3)]);
      end else if (kind < 14) begin
        bit frame = $urandom_range(3) == 0;
        prog.push_back(fence(0, frame));
        if (frame) begin
          lookups = 0;
          commits = 0;
        end
      end else begin
        bit [5:0] opc = classes[$urandom_range(classes.size()-1)];
        bit [127:0] i;
        // a legal DMA operation needs a system-memory range, and the few shared ranges would
        // serialise the spread programs, which must reach 8 in flight
        if (spread && (opc == BW_OPC_DMA_LOAD || opc == BW_OPC_DMA_STORE)) opc = BW_OPC_GEMM;
        i = op(
            opc,
            spm_bases[$urandom_range(
                7
            )],
            spm_lens[$urandom_range(
                4
            )],
            spm_bases[$urandom_range(
                7
            )],
            spm_lens[$urandom_range(
                4
            )],
            spm_bases[$urandom_range(
                7
            )],
            spm_lens[$urandom_range(
                4)]
        );
        // mostly independent operations, to fill every in-flight slot
        if (spread) begin
          i = op(opc, 64 * $urandom_range(111), 4, 0, 0, 64 * $urandom_range(111), 2);
          if ($urandom_range(7) == 0) i[41:29] = 0;
        end
        // keep ranges inside the scratchpad unless an illegal one is wanted
        if (int'(i[28:16]) + int'(i[41:29]) > 7168) i[41:29] = 0;
        if (int'(i[54:42]) + int'(i[67:55]) > 7168) i[67:55] = 0;
        if (int'(i[80:68]) + int'(i[93:81]) > 7168) i[93:81] = 0;
        if ($urandom_range(1)) i = with_slot(i, $urandom_range(15));
        if ($urandom_range(4) == 0) i[8:6] = 3'($urandom_range(1, 7));
        if (opc == BW_OPC_PATH_DECIDE) i[TB_PATH+:2] = 2'($urandom_range(2));
        if ((opc == BW_OPC_DMA_LOAD || opc == BW_OPC_DMA_STORE) && !spread && $urandom_range(7) != 0) begin
          // a legal transfer: slot used, one scratchpad side, nothing else set
          i = with_slot(i, $urandom_range(15));
          i[67:55] = 0;
          i[127:94] = 0;
          if (opc == BW_OPC_DMA_LOAD) begin
            i[41:29] = 0;
            if (i[93:81] == 0) i[93:81] = 13'd4;
            if (int'(i[80:68]) + int'(i[93:81]) > 7168) i[80:68] = 0;
          end else begin
            i[93:81] = 0;
            if (i[41:29] == 0) i[41:29] = 13'd4;
            if (int'(i[28:16]) + int'(i[41:29]) > 7168) i[28:16] = 0;
          end
        end
        if (opc == BW_OPC_REDUCE && $urandom_range(1)) begin
          longint room = 256 + (lookups > lag ? lookups - lag : 0) - commits;
          int np = (room > 64) ? $urandom_range(64) : (room > 0 ? $urandom_range(int'(room)) : 0);
          i = with_seq(i, np);
          commits += np;
        end
        if (opc == BW_OPC_BILINEAR && $urandom_range(2) != 0) begin
          longint room = commits + lag - lookups;
          int np = (room > 64) ? $urandom_range(64) : (room > 0 ? $urandom_range(int'(room)) : 0);
          i = with_seq(i, np);
          lookups += np;
        end
        if (rw_overlap(i) && !(allow_illegal && $urandom_range(40) == 0)) i[93:81] = 0;
        i = with_delay(i, spread ?
                       20 + $urandom_range(60) : ($urandom_range(3) == 0 ? $urandom_range(40) : 0));
        if (allow_faults && $urandom_range(60) == 0) i = with_fault(i, 5'($urandom_range(1, 31)));
        if (allow_illegal && $urandom_range(80) == 0) begin
          case ($urandom_range(
              3
          ))
            0: i[5:0] = 6'h07;
            1: i[15:14] = 2'b01;
            2: i[93:81] = 13'd7200;
            default: i[100:94] = 7'd65;
          endcase
        end
        prog.push_back(i);
      end
    end
    prog.push_back(fence(1));
  endtask

  // WEIGHT RING PROGRAMS
  function automatic bit [127:0] ring_conv(int rb, int wring, int k, int cw, int ow, int xslot);
    bit [127:0] i = op(BW_OPC_CONV, 0, 16, rb, 4 * (2 << wring), 5000, 16);
    i[106:104] = 3'(k);
    i[112:110] = 3'(cw - 1);
    i[115:113] = 3'(ow - 1);
    i[125:122] = 4'(wring);
    i[126] = 1;
    return with_slot(i, xslot);
  endfunction
  function automatic bit [127:0] ring_cold(int rb, int wring, int k, int cw, int ow, int xslot);
    bit [127:0] i = ring_conv(rb, wring, k, cw, ow, xslot);
    i[127] = 1;
    return i;
  endfunction
  function automatic bit [127:0] ring_load(int w_base, int w_len);
    bit [127:0] i = with_slot(op(BW_OPC_DMA_LOAD, 0, 0, 0, 0, w_base, w_len), 1);
    i[126] = 1;
    return i;
  endfunction
  // dram range for the loads in slot 1, WFIRST 0 in slot 4 and WFIRST 2 in slot 5
  task automatic ring_slots();
    prog.delete();
    set_dram(1, 'h8000, 2048);
    prog.push_back(set_half(5, 1, 64'd2 << 56));
  endtask

  task automatic reset_block();
    rst_n <= 0;
    repeat (3) @(posedge clk);
    rst_n <= 1;
  endtask

  // CYCLE WATCHDOG
  // A design that stops retiring can leave a feeding loop waiting for ring room
  // forever, so the whole run has a cycle budget and ends as a failure past it.
  always @(posedge clk) begin
    if (cycle == WATCHDOG) begin
      $display("ERROR: watchdog: run exceeded %0d cycles", WATCHDOG);
      $display("cmd: %0d passed, %0d failed", passed_tests, failed_tests + 1);
      $fatal(1, "tb_cmd watchdog");
    end
  end

  // ============================================================
  // TESTS
  // ============================================================
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    job_cfg = make_cfg(64);
    job_start = 0;
    ring_base = 40'h12_3456_0000;
    ring_size = 64;
    ring_tail = 0;
    ring_head_wr_valid = 0;
    ring_head_wr_data = 0;
    foreach (beat_err[i]) beat_err[i] = 0;
    ready_pct = 40 + $urandom_range(60);
    fetch_ready_pct = 30 + $urandom_range(70);
    fetch_lat_max = 1 + $urandom_range(60);
    fetch_gap_pct = $urandom_range(50);
    delay_max = $urandom_range(30);
    $display("seed %0d: unit ready %0d%%, fetch ready %0d%%, fetch latency up to %0d", seed,
             ready_pct, fetch_ready_pct, fetch_lat_max);
    reset_block();
    repeat (2) @(posedge clk);

    // FENCE END alone
    prog.delete();
    prog.push_back(fence(1));
    run_job("fence_end", 64, 5);

    // scratchpad RAW, WAR, WAW
    prog = '{
        with_delay(op(BW_OPC_CONV, 0, 0, 0, 0, 100, 16), 60),
        op(BW_OPC_NORM, 110, 4),
        fence(1)
    };
    run_job("spm_raw", 64, 0);
    checks++;
    if (stall_cycles == 0) fail("spm_raw: no issue stall counted");
    prog = '{
        with_delay(op(BW_OPC_CONV, 100, 16), 60),
        op(BW_OPC_NORM, 0, 0, 0, 0, 115, 1),
        fence(1)
    };
    run_job("spm_war", 64, 0);
    prog = '{
        with_delay(op(BW_OPC_CONV, 0, 0, 0, 0, 100, 16), 60),
        op(BW_OPC_ACT, 0, 0, 0, 0, 90, 11),
        fence(1)
    };
    run_job("spm_waw", 64, 0);
    prog = '{
        with_delay(op(BW_OPC_CONV, 0, 0, 0, 0, 100, 16), 60),
        op(BW_OPC_NORM, 116, 4, 0, 0, 200, 4),
        fence(1)
    };
    run_job("spm_disjoint", 64, 0);
    checks++;
    if (stall_cycles != 0) fail("spm_disjoint: stall counted without a conflict");
    if (overlap_seen == 0) fail("disjoint operations were serialized");

    // system-memory RAW, WAR, WAW
    prog.delete();
    set_dram(1, 'h4000, 512);
    set_dram(2, 'h41F0, 64);
    prog.push_back(with_delay(with_slot(op(BW_OPC_DMA_STORE, 0, 8), 1), 200));
    prog.push_back(with_slot(op(BW_OPC_DMA_LOAD, 0, 0, 0, 0, 64, 8), 2));
    prog.push_back(fence(1));
    run_job("dram_raw_store_load", 64, 0);
    prog.delete();
    set_dram(1, 'h4000, 512);
    set_dram(2, 'h4100, 4);
    prog.push_back(with_delay(with_slot(op(BW_OPC_BILINEAR, 0, 8), 1), 80));
    prog.push_back(with_slot(op(BW_OPC_DMA_STORE, 64, 8), 2));
    prog.push_back(fence(1));
    run_job("dram_war", 64, 0);
    prog.delete();
    set_dram(1, 'h4000, 512);
    set_dram(2, 'h41FF, 1);
    prog.push_back(with_delay(with_slot(op(BW_OPC_DMA_STORE, 0, 8), 1), 80));
    prog.push_back(with_slot(op(BW_OPC_PATH_EMIT, 64, 8), 2));
    prog.push_back(fence(1));
    run_job("dram_waw", 64, 0);
    prog.delete();
    set_dram(1, 'h4000, 512);
    set_dram(2, 'h4200, 512);
    prog.push_back(with_delay(with_slot(op(BW_OPC_DMA_STORE, 0, 8), 1), 80));
    prog.push_back(with_slot(op(BW_OPC_DMA_LOAD, 0, 0, 0, 0, 64, 8), 2));
    prog.push_back(fence(1));
    run_job("dram_adjacent", 64, 0);
    if (overlap_seen == 0) fail("adjacent system-memory ranges were serialized");

    // predicates
    prog = '{
        op(BW_OPC_PATH_BEGIN),
        with_delay(op(BW_OPC_PATH_DECIDE, 6144, 1), 30),
        op(BW_OPC_NORM, 0, 4, 0, 0, 8, 4),
        op(BW_OPC_NORM, 0, 4, 0, 0, 16, 4),
        op(BW_OPC_NORM, 0, 4, 0, 0, 24, 4),
        fence(1)
    };
    prog[1][TB_PATH+:2] = BW_PATH_L1;
    prog[2][8:6] = 3'b001;
    prog[3][8:6] = 3'b010;
    prog[4][8:6] = 3'b110;
    run_job("predicate_skip", 64, 0);

    // SET snapshot
    prog.delete();
    prog.push_back(set_half(3, 0, 64'h1111_2222_3333_4444));
    prog.push_back(set_half(3, 1, 64'h5555_6666_7777_8888));
    prog.push_back(with_slot(op(BW_OPC_GEMM, 0, 4), 3));
    prog.push_back(set_half(3, 0, 64'h9999_AAAA_BBBB_CCCC));
    prog.push_back(with_slot(op(BW_OPC_GEMM, 0, 4), 3));
    prog.push_back(op(BW_OPC_GEMM, 0, 4));
    prog.push_back(fence(1));
    run_job("set_snapshot", 64, 0);

    // lag rule: the last legal and the first illegal batch
    prog = '{
        with_seq(op(BW_OPC_BILINEAR), 64),
        with_seq(op(BW_OPC_REDUCE), 10),
        with_seq(op(BW_OPC_BILINEAR), 10),
        fence(1)
    };
    run_job("lag_legal", 64, 0);
    prog = '{
        with_seq(op(BW_OPC_BILINEAR), 64),
        with_seq(op(BW_OPC_REDUCE), 10),
        with_seq(op(BW_OPC_BILINEAR), 11),
        fence(1)
    };
    run_job("lag_illegal", 64, 0);
    prog = '{with_seq(op(BW_OPC_BILINEAR), 9), fence(1)};
    run_job("lag_batch_longer", 8, 0);
    prog = '{
        with_seq(op(BW_OPC_BILINEAR), 8),
        with_seq(op(BW_OPC_REDUCE), 8),
        fence(0, 1),
        with_seq(op(BW_OPC_BILINEAR), 8),
        fence(1)
    };
    run_job("lag_frame", 8, 0);

    // commit rule: four batches of 64 fill the queue before any lookup
    prog.delete();
    for (int j = 0; j < 4; j++) prog.push_back(with_seq(op(BW_OPC_REDUCE), 64));
    prog.push_back(fence(1));
    run_job("commit_queue_full", 64, 0);
    prog.delete();
    for (int j = 0; j < 4; j++) prog.push_back(with_seq(op(BW_OPC_REDUCE), 64));
    prog.push_back(with_seq(op(BW_OPC_REDUCE), 1));
    prog.push_back(fence(1));
    run_job("commit_queue_over", 64, 0);
    expect_illegal("commit_queue_over", 4);
    // lookups 0 to 71 free commits 0 to 63 at a lag of 8, so commits up to 319 fit
    prog = '{
        with_seq(op(BW_OPC_BILINEAR), 8),
        with_seq(op(BW_OPC_REDUCE), 64),
        with_seq(op(BW_OPC_BILINEAR), 64),
        with_seq(op(BW_OPC_REDUCE), 64),
        with_seq(op(BW_OPC_REDUCE), 64),
        with_seq(op(BW_OPC_REDUCE), 64),
        with_seq(op(BW_OPC_REDUCE), 64),
        fence(1)
    };
    run_job("commit_room_freed", 8, 0);
    prog.insert(7, with_seq(op(BW_OPC_REDUCE), 1));
    run_job("commit_room_freed_over", 8, 0);
    expect_illegal("commit_room_freed_over", 7);
    // skipped REDUCEs take their numbers, and a frame restarts them
    prog.delete();
    for (int j = 0; j < 4; j++) begin
      prog.push_back(with_seq(op(BW_OPC_REDUCE), 64));
      prog[j][8:6] = 3'b010;
    end
    prog.push_back(fence(0, 1));
    for (int j = 0; j < 4; j++) prog.push_back(with_seq(op(BW_OPC_REDUCE), 64));
    prog.push_back(fence(1));
    run_job("commit_frame", 64, 0);
    prog.insert(4, with_seq(op(BW_OPC_REDUCE), 1));
    prog[4][8:6] = 3'b100;
    run_job("commit_skipped_over", 64, 0);
    expect_illegal("commit_skipped_over", 4);

    // A younger fault is signalled to the depth cache while the REDUCE ahead of it still waits.
    prog = '{with_delay(with_seq(op(BW_OPC_REDUCE), 64), 120), op(6'h07), fence(1)};
    run_job("fault_behind_reduce", 64, 0);
    expect_illegal("fault_behind_reduce", 1);
    checks++;
    if (open_in_flight == 0) fail("fault_behind_reduce: no pending fault while the REDUCE ran");

    // read and write overlap: one shared word, adjacent ranges and the classes exempt
    begin
      bit [5:0] classes[] = '{BW_OPC_CONV, BW_OPC_GEMM, BW_OPC_NORM, BW_OPC_ACT, BW_OPC_REDUCE,
                              BW_OPC_BILINEAR, BW_OPC_PATH_GATHER};
      prog.delete();
      foreach (classes[c]) begin
        prog.push_back(op(classes[c], 100, 16, 200, 8, 116, 4));
        prog.push_back(op(classes[c], 100, 16, 200, 8, 196, 4));
        prog.push_back(op(classes[c], 100, 16, 0, 0, 104, 0));
      end
      prog.push_back(op(BW_OPC_PATH_EMIT, 100, 16, 0, 0, 110, 4));
      prog.push_back(fence(1));
      run_job("overlap_adjacent", 64, 0);
      foreach (classes[c]) begin
        prog = '{op(BW_OPC_GEMM), op(classes[c], 100, 16, 0, 0, 115, 4), fence(1)};
        run_job($sformatf("overlap_ra_%0d", classes[c]), 64, 0);
        expect_illegal("overlap_ra", 1);
        prog = '{op(BW_OPC_GEMM), op(classes[c], 0, 0, 200, 8, 196, 5), fence(1)};
        run_job($sformatf("overlap_rb_%0d", classes[c]), 64, 0);
        expect_illegal("overlap_rb", 1);
      end
    end
    // weight ring: two ring CONVs of eight 32-word chunks each, loads streamed behind them
    ring_slots();
    prog.push_back(ring_conv(1024, 4, 1, 2, 4, 4));
    for (int j = 0; j < 4; j++) prog.push_back(ring_load(1024 + 32 * j, 32));
    prog.push_back(ring_conv(1024, 4, 1, 2, 4, 4));
    for (int j = 4; j < 12; j++) prog.push_back(ring_load(1024 + 32 * (j % 4), 32));
    prog.push_back(fence(1));
    run_job("ring_stream", 64, 0);
    checks++;
    if (ring_reads != 16 || ring_load_overlap == 0)
      fail($sformatf("ring_stream: %0d chunk reads, %0d ring loads beside a ring CONV",
                     ring_reads, ring_load_overlap));
    // two 64-word chunks, then a CONV that starts in slot 2, half-slot loads and four loads
    // that no CONV reads
    ring_slots();
    prog.push_back(ring_conv(2048, 5, 1, 2, 2, 4));
    for (int j = 0; j < 2; j++) prog.push_back(ring_load(2048 + 64 * j, 64));
    prog.push_back(ring_conv(2048, 5, 2, 1, 4, 5));
    for (int j = 2; j < 10; j++) prog.push_back(ring_load(2048 + 64 * (j % 4) + 32, 32));
    prog.push_back(fence(0, 1));
    prog.push_back(ring_conv(2048, 5, 1, 1, 2, 4));
    prog.push_back(fence(1));
    run_job("ring_wfirst", 64, 0);
    // cold starts: every chunk comes by a ring load, the first four with the slots empty, and a
    // second cold segment after a FENCE
    ring_slots();
    prog.push_back(ring_cold(1024, 4, 1, 2, 4, 4));
    for (int j = 0; j < 8; j++) prog.push_back(ring_load(1024 + 32 * (j % 4), 32));
    prog.push_back(ring_conv(1024, 4, 1, 2, 4, 4));
    for (int j = 8; j < 16; j++) prog.push_back(ring_load(1024 + 32 * (j % 4), 32));
    prog.push_back(fence(0, 0));
    prog.push_back(ring_cold(1024, 4, 1, 2, 2, 4));
    for (int j = 0; j < 4; j++) prog.push_back(ring_load(1024 + 32 * (j % 4), 32));
    prog.push_back(fence(1));
    run_job("ring_cold", 64, 0);
    checks++;
    if (ring_reads != 20 || ring_load_overlap == 0)
      fail($sformatf("ring_cold: %0d chunk reads, %0d ring loads beside a ring CONV",
                     ring_reads, ring_load_overlap));
    // loads may run four chunks past a cold CONV, one more is illegal
    ring_slots();
    prog.push_back(ring_cold(1024, 4, 1, 2, 2, 4));
    for (int j = 0; j < 9; j++) prog.push_back(ring_load(1024 + 32 * (j % 4), 32));
    prog.push_back(fence(1));
    run_job("ring_cold_ahead_illegal", 64, 0);
    ring_slots();
    prog.push_back(ring_cold(1024, 4, 1, 2, 4, 4));
    for (int j = 0; j < 7; j++) prog.push_back(ring_load(1024 + 32 * (j % 4), 32));
    prog.push_back(fence(1));
    run_job("ring_cold_owed_illegal", 64, 0);
    ring_slots();
    prog.push_back(ring_conv(1024, 4, 1, 2, 4, 4));
    for (int j = 0; j < 4; j++) prog.push_back(ring_load(1024 + 32 * j, 32));
    prog.push_back(ring_cold(1024, 4, 1, 2, 4, 4));
    prog.push_back(fence(1));
    run_job("ring_cold_late_illegal", 64, 0);
    ring_slots();
    prog.push_back(ring_load(1024, 32));
    prog.push_back(fence(1));
    run_job("ring_load_first_illegal", 64, 0);
    // the CONV still waits for chunks 6 and 7 when the NORM is found illegal
    ring_slots();
    prog.push_back(ring_conv(1024, 4, 1, 2, 4, 4));
    for (int j = 0; j < 2; j++) prog.push_back(ring_load(1024 + 32 * j, 32));
    prog.push_back(op(BW_OPC_NORM, 0, 4, 0, 0, 8, 4));
    prog.push_back(fence(1));
    run_job("ring_owed_illegal", 64, 0);
    ring_slots();
    prog.push_back(ring_conv(1024, 4, 1, 2, 4, 4));
    prog.push_back(fence(1));
    run_job("ring_fence_owed_illegal", 64, 0);
    ring_slots();
    prog.push_back(ring_conv(1024, 4, 1, 2, 4, 4));
    prog.push_back(ring_load(1024 + 32, 32));
    prog.push_back(fence(1));
    run_job("ring_slot_illegal", 64, 0);
    ring_slots();
    prog.push_back(ring_conv(1024, 4, 1, 2, 4, 5));
    prog.push_back(fence(1));
    run_job("ring_wfirst_illegal", 64, 0);
    ring_slots();
    prog.push_back(ring_conv(1024, 4, 1, 1, 4, 4));
    prog.push_back(ring_conv(1056, 4, 1, 1, 4, 4));
    prog.push_back(fence(1));
    run_job("ring_base_illegal", 64, 0);

    // Two FRAME fences in a row pulse frame_start on consecutive cycles, and the
    // second frame starts empty, so a full first batch after it is legal.
    prog = '{
        with_seq(op(BW_OPC_BILINEAR), 8),
        fence(0, 1),
        fence(0, 1),
        with_seq(op(BW_OPC_BILINEAR), 8),
        with_seq(op(BW_OPC_REDUCE), 8),
        fence(1)
    };
    run_job("frame_twice", 8, 0);
    checks++;
    if (frame_cycles.size() != 2 || frame_cycles[1] != frame_cycles[0] + 1)
      fail($sformatf("frame_twice: %0d frame starts, not on consecutive cycles", frame_cycles.size()));

    // fault precedence, both retire orders
    prog = '{
        with_fault(with_delay(op(BW_OPC_CONV, 0, 4), 100), 5'b00110),
        with_fault(op(BW_OPC_BILINEAR, 0, 0, 0, 0, 64, 4), 5'b01000),
        op(BW_OPC_NORM),
        fence(1)
    };
    run_job("fault_older_late", 64, 0);
    prog = '{
        with_fault(op(BW_OPC_CONV, 0, 4), 5'b00110),
        with_fault(with_delay(op(BW_OPC_BILINEAR, 0, 0, 0, 0, 64, 4), 100), 5'b01000),
        op(BW_OPC_NORM),
        fence(1)
    };
    run_job("fault_older_early", 64, 0);
    prog = '{
        with_delay(op(BW_OPC_CONV, 0, 4), 100),
        op(BW_OPC_NORM, 7000, 200),
        op(BW_OPC_GEMM),
        fence(1)
    };
    run_job("illegal_range", 64, 0);

    // restart after a fault without reset
    prog = '{op(BW_OPC_CONV), op(BW_OPC_GEMM, 16, 16), fence(1)};
    run_job("restart_after_fault", 64, 3);

    // fetch errors: reached and not reached
    prog = '{op(BW_OPC_CONV), op(BW_OPC_GEMM), fence(1), op(BW_OPC_NORM)};
    beat_err[3/2] = BW_RESP_SLVERR;  // entry 3 shares its beat with entry 2, the END
    run_job("fetch_error_reached", 64, 0);
    beat_err[1] = 0;
    prog = '{
        op(BW_OPC_CONV),
        op(BW_OPC_GEMM),
        op(BW_OPC_ACT),
        fence(1),
        op(BW_OPC_NORM),
        op(BW_OPC_NORM)
    };
    beat_err[4/2] = BW_RESP_DECERR;  // entries 4 and 5, after the END
    run_job("fetch_error_not_reached", 64, 0);
    beat_err[2] = 0;

    // job parameters out of range
    prog = '{op(BW_OPC_CONV), fence(1)};
    job_cfg = make_cfg(64);
    run_job("params_bad_lag", 0, 7, 0, 1);

    // trickled tail, partial beats and ring wrap
    ring_size = 32;
    random_program(120, 16, 0, 0);
    run_job("ring_wrap_trickle", 16, 29, 1);
    ring_size = 64;

    // reset in mid-job, then a job started in the first cycle after reset
    prog.delete();
    for (int i = 0; i < 20; i++) prog.push_back(with_delay(op(BW_OPC_CONV, 0, 4, 0, 0, 8, 4), 20));
    prog.push_back(fence(1));
    layout_ring(0);
    sw_next = 0;
    ring_tail <= 0;
    ring_head_wr_valid <= 1;
    ring_head_wr_data <= 0;
    @(posedge clk);
    ring_head_wr_valid <= 0;
    @(posedge clk);
    while (sw_next < prog.size()) begin
      feed_ring();
      @(posedge clk);
    end
    reference(64, 0);
    flight.delete();
    retired_flag.delete();
    issued = 0;
    job_start <= 1;
    @(posedge clk);
    job_start <= 0;
    repeat (150) @(posedge clk);
    rst_n <= 0;
    repeat (2) @(posedge clk);
    checks++;
    if (busy || op_valid != 0 || fetch_req_valid || fetch_rsp_ready)
      fail("outputs active in reset");
    rst_n   <= 1;
    job_cfg <= make_cfg(64);
    prog = '{op(BW_OPC_GEMM), fence(1)};
    ring_mem[0] = prog[0];
    ring_mem[1] = prog[1];
    ring_tail <= 2;
    job_start <= 1;
    @(posedge clk);
    job_start <= 0;
    begin
      automatic int wait_cycles = 0;
      flight.delete();
      wnotes_expected.delete();
      issued = 0;
      exp_ops.delete();
      exp_ops.push_back('{desc: {128'd0, prog[0]}, unit: 1, seq: 0, skip: 0, ring: 0, prog: 0,
                        fence_before: -1});
      while (!done && wait_cycles < 5000) begin
        @(posedge clk);
        wait_cycles++;
      end
      checks++;
      if (!done || issued != 1) begin
        fail("job started right after reset did not complete");
        failed_tests++;
        $display("FAIL reset_mid_job");
      end else begin
        passed_tests++;
        $display("PASS reset_mid_job");
      end
    end
    repeat (3) @(posedge clk);

    // random programs
    for (int r = 0; r < 12; r++) begin
      automatic int lag = 1 + $urandom_range(127);
      ring_size = 17'(32 * (1 + $urandom_range(3)));
      random_program(40 + $urandom_range(120), lag, r % 3 == 1, r % 3 == 2);
      run_job($sformatf("random_%0d", r), lag, $urandom_range(ring_size - 1), r % 4 == 3);
    end

    // independent operations up to the slot limit
    begin
      automatic int most = 0;
      ready_pct = 90;
      for (int r = 0; r < 4; r++) begin
        random_program(80, 64, 0, 0, 1);
        run_job($sformatf("spread_%0d", r), 64, $urandom_range(ring_size - 1));
        if (max_flight > most) most = max_flight;
      end
      checks++;
      if (most != 8) fail($sformatf("at most %0d operations in flight, never 8", most));
    end

    $display("tb_cmd: %0d checks, %0d errors, %0d cycles", checks, errors, cycle);
    $display("cmd: %0d passed, %0d failed", passed_tests, failed_tests);
    if (errors != 0 || failed_tests != 0) $fatal(1, "tb_cmd failed");
    $finish;
  end

endmodule
