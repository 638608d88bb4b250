module dma_axi_mem #(
    parameter logic [39:0] WIN_BASE = 40'h12_3450_0000,
    parameter int WIN_BEATS = 8192,
    parameter int SLV_LO = 'h3F000,
    parameter int MAX_READS = 32,
    parameter int MAX_WRITES = 8
) (
    input clk,
    input rst_n,
    input int lat_min,
    input int lat_max,
    input int stall_pct,
    input int reorder_pct,
    input bit interleave,

    input [5:0] awid,
    input [39:0] awaddr,
    input [7:0] awlen,
    input [2:0] awsize,
    input [1:0] awburst,
    input awvalid,
    output logic awready,
    input [255:0] wdata,
    input [31:0] wstrb,
    input wlast,
    input wvalid,
    output logic wready,
    output logic [5:0] bid,
    output logic [1:0] bresp,
    output logic bvalid,
    input bready,
    input [5:0] arid,
    input [39:0] araddr,
    input [7:0] arlen,
    input [2:0] arsize,
    input [1:0] arburst,
    input arvalid,
    output logic arready,
    output logic [5:0] rid,
    output logic [255:0] rdata,
    output logic [1:0] rresp,
    output logic rlast,
    output logic rvalid,
    input rready,

    output int errors,
    output int max_reads,
    output int max_writes,
    output int read_beats,
    output int write_beats
);

  logic [255:0] mem[WIN_BEATS];

  typedef struct packed {
    logic [5:0] id;
    logic [39:0] addr;
    logic [7:0] len;
    longint due;
    logic [1:0] resp;
    logic [7:0] beat;
  } burst_t;

  burst_t reads[$];
  burst_t writes[$];  // address accepted, data pending
  burst_t resps[$];  // data complete, response pending
  burst_t cur_read;
  logic reading;
  int read_beat;
  int write_beat;
  logic [1:0] write_resp;
  longint cycle;

  function automatic logic [1:0] beat_resp(input logic [39:0] addr);
    longint off = longint'(addr) - longint'(WIN_BASE);
    if (off < 0 || off >= WIN_BEATS * 32) return 2'b11;
    if (off >= SLV_LO) return 2'b10;
    return 2'b00;
  endfunction

  function automatic int beat_index(input logic [39:0] addr);
    return int'((longint'(addr) - longint'(WIN_BASE)) >> 5);
  endfunction

  function automatic logic go();
    return ($urandom_range(99) >= stall_pct);
  endfunction

  function automatic longint latency();
    return longint'($urandom_range(lat_max, lat_min));
  endfunction

  task automatic check_burst(input logic [39:0] addr, input logic [7:0] len, input logic [2:0] size,
                             input logic [1:0] kind, input string what);
    if (addr[4:0] != 0 || size != 3'd5 || kind != 2'b01 || len > 8'd15) begin
      $display("ERROR: " , "%s burst malformed: addr %h len %0d size %0d burst %0d", what, addr, len, size, kind);
      errors++;
    end
    if ((addr[11:0] + 32 * (len + 1)) > 4096) begin
      $display("ERROR: " , "%s burst at %h len %0d crosses 4 KB", what, addr, len);
      errors++;
    end
  endtask

  // Picks a due burst among the oldest burst of each ID: the oldest, or with
  // probability reorder_pct a random one.
  function automatic int pick(ref burst_t q[$]);
    int cand[$];
    logic [63:0] seen;
    seen = 0;
    for (int i = 0; i < q.size(); i++) begin
      if (!seen[q[i].id]) begin
        seen[q[i].id] = 1'b1;
        if (q[i].due <= cycle) cand.push_back(i);
      end
    end
    if (cand.size() == 0) return -1;
    if ($urandom_range(99) >= reorder_pct) return cand[0];
    return cand[$urandom_range(cand.size() - 1)];
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      arready <= 1'b0;
      rvalid <= 1'b0;
      rlast <= 1'b0;
      reads.delete();
      writes.delete();
      resps.delete();
      reading <= 1'b0;
      write_beat <= 0;
      write_resp <= 2'b00;
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;

      // READ ADDRESS
      if (arvalid && arready) begin
        burst_t b;
        check_burst(araddr, arlen, arsize, arburst, "read");
        b.id = arid;
        b.addr = araddr;
        b.len = arlen;
        b.due = cycle + latency();
        b.resp = 2'b00;
        b.beat = 8'd0;
        reads.push_back(b);
        if (reads.size() + int'(reading) > max_reads) max_reads <= reads.size() + int'(reading);
        if (reads.size() + int'(reading) > MAX_READS) begin
          $display("ERROR: " , "more than %0d reads outstanding", MAX_READS);
          errors++;
        end
      end
      arready <= go();

      // READ DATA
      // With interleave set, every beat comes from a due burst picked afresh,
      // so the beats of different IDs mix.
      if (interleave) begin
        logic next_valid;
        int i;
        next_valid = rvalid;
        if (rvalid && rready) begin
          read_beats++;
          next_valid = 1'b0;
        end
        if (!next_valid && go()) begin
          i = pick(reads);
          if (i >= 0) begin
            logic [39:0] a;
            a = reads[i].addr + 40'(32 * reads[i].beat);
            next_valid = 1'b1;
            rid <= reads[i].id;
            rresp <= beat_resp(a);
            rdata <= (beat_resp(a) == 2'b11) ? {8{32'hdead_beef}} : mem[beat_index(a)];
            rlast <= (reads[i].beat == reads[i].len);
            if (reads[i].beat == reads[i].len) reads.delete(i);
            else reads[i].beat = reads[i].beat + 8'd1;
          end
        end
        rvalid <= next_valid;
      end else begin
        logic next_reading;
        logic next_valid;
        int next_beat;
        int i;
        next_reading = reading;
        next_valid = rvalid;
        next_beat = read_beat;
        if (rvalid && rready) begin
          read_beats++;
          next_valid = 1'b0;
          if (rlast) next_reading = 1'b0;
          else next_beat = next_beat + 1;
        end
        if (!next_reading) begin
          i = pick(reads);
          if (i >= 0 && go()) begin
            cur_read = reads[i];
            reads.delete(i);
            next_reading = 1'b1;
            next_beat = 0;
          end
        end
        if (next_reading && !next_valid && go()) begin
          logic [39:0] a;
          a = cur_read.addr + 40'(32 * next_beat);
          next_valid = 1'b1;
          rid <= cur_read.id;
          rresp <= beat_resp(a);
          rdata <= (beat_resp(a) == 2'b11) ? {8{32'hdead_beef}} : mem[beat_index(a)];
          rlast <= (next_beat == int'(cur_read.len));
        end
        rvalid <= next_valid;
        reading <= next_reading;
        read_beat <= next_beat;
      end

      // WRITE ADDRESS
      if (awvalid && awready) begin
        burst_t b;
        check_burst(awaddr, awlen, awsize, awburst, "write");
        if ($test$plusargs("trace")) $display("%0d AW id %0d addr %h len %0d", cycle, awid, awaddr, awlen);
        b.id = awid;
        b.addr = awaddr;
        b.len = awlen;
        b.due = 0;
        b.resp = 2'b00;
        writes.push_back(b);
        if (writes.size() + resps.size() > max_writes) max_writes <= writes.size() + resps.size();
        if (writes.size() + resps.size() > MAX_WRITES) begin
          $display("ERROR: " , "more than %0d writes outstanding", MAX_WRITES);
          errors++;
        end
      end
      awready <= go();

      // WRITE DATA
      if (wvalid && wready) begin
        if (writes.size() == 0) begin
          $display("ERROR: " , "write data before its address");
          errors++;
        end else begin
          logic [39:0] a;
          logic [1:0] r;
          a = writes[0].addr + 40'(32 * write_beat);
          r = beat_resp(a);
          write_beats++;
          if ($test$plusargs("trace")) $display("%0d W id %0d beat %0d last %b strb %h", cycle, writes[0].id, write_beat, wlast, wstrb);
          if (r == 2'b00) begin
            for (int i = 0; i < 32; i++) if (wstrb[i]) mem[beat_index(a)][8*i+:8] = wdata[8*i+:8];
          end
          if (wlast != (write_beat == int'(writes[0].len))) begin
            $display("ERROR: wlast wrong at beat %0d of %0d, id %0d addr %h", write_beat, writes[0].len, writes[0].id, writes[0].addr);
            errors++;
          end
          if (wlast) begin
            burst_t b;
            b = writes.pop_front();
            b.resp = write_resp | r;
            b.due = cycle + latency();
            resps.push_back(b);
            write_beat <= 0;
            write_resp <= 2'b00;
          end else begin
            write_beat <= write_beat + 1;
            write_resp <= write_resp | r;
          end
        end
      end
      wready <= go();

      // WRITE RESPONSE
      if (bvalid && bready) bvalid <= 1'b0;
      if (!bvalid || bready) begin
        int i;
        i = pick(resps);
        if (i >= 0 && go()) begin
          bvalid <= 1'b1;
          bid <= resps[i].id;
          bresp <= resps[i].resp;
          resps.delete(i);
        end
      end
    end
  end

  function automatic logic quiet();
    return reads.size() == 0 && writes.size() == 0 && resps.size() == 0 && !reading && !bvalid;
  endfunction

endmodule
