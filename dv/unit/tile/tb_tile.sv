// Testbench of the tile scheduler with scratchpad, Gaussian-unit and writer models.
module tb_tile;

  `include "bw_job.vh"

  localparam SPM_WORDS = 7168;
  localparam RD_LAT = 4;
  localparam MAX_BEATS = 256;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  integer passed = 0;
  integer failed = 0;
  integer ready_pct = 100;

  task automatic fail(input string what);
    begin
      failed = failed + 1;
      if (failed <= 20) $display("FAIL %s", what);
    end
  endtask

  // DUT
  reg  [2585:0] job_cfg;
  reg           job_start = 1'b0;
  reg           abort = 1'b0;
  wire          idle;
  reg           op_valid = 1'b0;
  wire          op_ready;
  reg  [ 255:0] op_desc;
  reg  [   2:0] op_tag;
  reg           op_skip;
  wire          ret_valid;
  wire [   2:0] ret_tag;
  wire [   4:0] ret_fault;
  wire          spm_req_valid;
  reg           spm_req_ready;
  wire          spm_req_write;
  wire [  12:0] spm_req_addr;
  wire [ 511:0] spm_req_wdata;
  wire [  63:0] spm_req_wstrb;
  wire          spm_rsp_valid;
  wire [ 511:0] spm_rsp_data;
  wire [   1:0] path;
  wire          gin_valid;
  reg           gin_ready;
  wire [  79:0] gin_item;
  reg           gout_valid;
  wire          gout_ready;
  reg  [1087:0] gout_rec;
  reg  [1535:0] gout_sh;
  reg  [  16:0] gout_pix;
  reg           gout_fault;
  wire          wr_in_valid;
  reg           wr_in_ready;
  wire [   1:0] wr_in_kind;
  wire [1087:0] wr_in_rec;
  wire [  16:0] wr_in_pix;
  wire [  31:0] wr_in_aux;
  reg           wr_flush_done;
  reg  [   1:0] wr_flush_resp;
  wire          perf_l0;
  wire          perf_l1;
  wire          perf_full;

  bw_tile dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_cfg      (job_cfg),
      .job_start    (job_start),
      .abort        (abort),
      .idle         (idle),
      .op_valid     (op_valid),
      .op_ready     (op_ready),
      .op_desc      (op_desc),
      .op_tag       (op_tag),
      .op_skip      (op_skip),
      .ret_valid    (ret_valid),
      .ret_tag      (ret_tag),
      .ret_fault    (ret_fault),
      .spm_req_valid(spm_req_valid),
      .spm_req_ready(spm_req_ready),
      .spm_req_write(spm_req_write),
      .spm_req_addr (spm_req_addr),
      .spm_req_wdata(spm_req_wdata),
      .spm_req_wstrb(spm_req_wstrb),
      .spm_rsp_valid(spm_rsp_valid),
      .spm_rsp_data (spm_rsp_data),
      .path         (path),
      .gin_valid    (gin_valid),
      .gin_ready    (gin_ready),
      .gin_item     (gin_item),
      .gout_valid   (gout_valid),
      .gout_ready   (gout_ready),
      .gout_rec     (gout_rec),
      .gout_sh      (gout_sh),
      .gout_pix     (gout_pix),
      .gout_fault   (gout_fault),
      .wr_in_valid  (wr_in_valid),
      .wr_in_ready  (wr_in_ready),
      .wr_in_kind   (wr_in_kind),
      .wr_in_rec    (wr_in_rec),
      .wr_in_pix    (wr_in_pix),
      .wr_in_aux    (wr_in_aux),
      .wr_flush_done(wr_flush_done),
      .wr_flush_resp(wr_flush_resp),
      .perf_l0      (perf_l0),
      .perf_l1      (perf_l1),
      .perf_full    (perf_full)
  );

  // SCRATCHPAD MODEL
  reg [511:0] spm[0:SPM_WORDS-1];
  reg [RD_LAT-1:0] rd_valid_pipe = '0;
  reg [511:0] rd_data_pipe[0:RD_LAT-1];
  integer k;

  always @(posedge clk) begin
    spm_req_ready <= ($urandom_range(99) < ready_pct);
    rd_valid_pipe <= rst_n ? {rd_valid_pipe[RD_LAT-2:0], 1'b0} : {RD_LAT{1'b0}};
    for (k = RD_LAT - 1; k > 0; k = k - 1) rd_data_pipe[k] <= rd_data_pipe[k-1];
    if (rst_n && spm_req_valid && spm_req_ready) begin
      if (spm_req_write) begin
        if (spm_req_wstrb != {64{1'b1}}) fail("partial write strobe");
        spm[spm_req_addr] <= spm_req_wdata;
      end else begin
        rd_valid_pipe[0] <= 1'b1;
        rd_data_pipe[0]  <= spm[spm_req_addr];
      end
    end
  end

  assign spm_rsp_valid = rd_valid_pipe[RD_LAT-1];
  assign spm_rsp_data  = rd_data_pipe[RD_LAT-1];

  // GAUSSIAN UNIT MODEL
  // A result is the work item itself unless the stream gives a record for
  // the item's pixel slot.
  reg [79:0] gq[$];
  reg [1087:0] table_rec[int];
  reg [1535:0] table_sh[int];
  bit table_fault[int];
  int gout_delay = 0;

  always @(posedge clk) begin
    gin_ready <= ($urandom_range(99) < ready_pct);
    if (abort) gq.delete();
    else if (gin_valid && gin_ready) gq.push_back(gin_item);
    if (gout_valid && gout_ready) begin
      void'(gq.pop_front());
      gout_delay = $urandom_range(3);
    end else if (gout_delay > 0) begin
      gout_delay = gout_delay - 1;
    end
  end

  int queued;

  // always_comb runs once at time zero, so the outputs are known before the
  // first item arrives.
  always_comb begin
    queued = gq.size();
    gout_valid = (queued != 0) && (gout_delay == 0);
    gout_rec   = '0;
    gout_sh    = '0;
    gout_pix   = '0;
    gout_fault = 1'b0;
    if (gq.size() > 0) begin
      gout_rec[79:0] = gq[0];
      if (table_rec.exists(int'(gq[0][79:63]))) gout_rec = table_rec[int'(gq[0][79:63])];
      if (table_sh.exists(int'(gq[0][79:63]))) gout_sh = table_sh[int'(gq[0][79:63])];
      gout_pix = gq[0][79:63];
      gout_fault = (gq[0][49:18] == 32'h7F80_0000);
      if (table_fault.exists(int'(gq[0][79:63]))) gout_fault = table_fault[int'(gq[0][79:63])];
    end
  end

  // WRITER MODEL
  reg [1:0] beat_kind[0:MAX_BEATS-1];
  reg [16:0] beat_pix[0:MAX_BEATS-1];
  reg [31:0] beat_aux[0:MAX_BEATS-1];
  reg [1087:0] beat_rec[0:MAX_BEATS-1];
  integer beats_expected = 0;
  bit ignore_beats = 1'b0;
  integer beats_seen = 0;
  integer flush_wait = -1;
  reg [1:0] flush_resp_next = 2'b00;

  always @(posedge clk) begin
    wr_in_ready   <= ($urandom_range(99) < ready_pct);
    wr_flush_done <= 1'b0;
    if (flush_wait > 0) flush_wait = flush_wait - 1;
    else if (flush_wait == 0) begin
      wr_flush_done <= 1'b1;
      wr_flush_resp <= flush_resp_next;
      flush_wait = -1;
    end
    if (wr_in_valid && wr_in_ready && ignore_beats) begin
      beats_seen = beats_seen;
    end else if (wr_in_valid && wr_in_ready) begin
      if (beats_seen >= beats_expected) begin
        fail($sformatf("unexpected writer beat kind %0d", wr_in_kind));
      end else if (wr_in_kind !== beat_kind[beats_seen] || wr_in_pix !== beat_pix[beats_seen] ||
                   wr_in_aux !== beat_aux[beats_seen] ||
                   (wr_in_kind == 2'd0 && wr_in_rec !== beat_rec[beats_seen])) begin
        fail($sformatf(
             "writer beat %0d: kind %0d pix %h aux %h rec %h, want %0d %h %h %h",
             beats_seen,
             wr_in_kind,
             wr_in_pix,
             wr_in_aux,
             wr_in_rec[95:0],
             beat_kind[beats_seen],
             beat_pix[beats_seen],
             beat_aux[beats_seen],
             beat_rec[beats_seen][95:0]
             ));
      end else begin
        passed = passed + 1;
      end
      if (wr_in_kind == 2'd3) flush_wait = $urandom_range(20);
      beats_seen = beats_seen + 1;
    end
  end

  // OPERATION STREAM
  string path_name;
  integer fd;
  integer code;
  string kind;
  reg [2585:0] cfg_word;
  reg [511:0] word;
  reg [255:0] desc;
  integer addr;
  integer skip;
  integer resp;
  integer want_fault;
  integer want_path;
  integer ops = 0;
  reg pending = 0;
  integer seed;
  integer wait_cycles;
  bit show_cycles;

  task automatic finish_op;
    begin
      if (pending) begin
        wait_cycles = 0;
        while (!ret_valid && wait_cycles < 200000) begin
          @(posedge clk);
          wait_cycles = wait_cycles + 1;
        end
        if (show_cycles && op_desc[5:0] == 6'h13)
          $display("emit %0d: path %0d, %0d cycles, %0d writer items, %0d channels", ops, want_path, wait_cycles,
                   beats_expected, 32 * job_cfg[BW_JOB_CHANNELS+5+:4]);
        if (!ret_valid) begin
          // a hung operation ends the run, so a hang costs one watchdog period
          fail($sformatf("op %0d never retired", ops));
          $display("tb_tile: %0d passed, %0d failed", passed, failed);
          $finish;
        end
        if (ret_fault !== want_fault[4:0])
          fail($sformatf("op %0d fault %h, want %h", ops, ret_fault, want_fault));
        else if (ret_tag !== op_tag) fail($sformatf("op %0d tag", ops));
        else passed = passed + 1;
        @(posedge clk);
        if (beats_seen != beats_expected)
          fail($sformatf("op %0d writer beats %0d, want %0d", ops, beats_seen, beats_expected));
        if (want_path >= 0) begin
          if (path !== want_path[1:0])
            fail($sformatf("op %0d path %0d, want %0d", ops, path, want_path));
          else passed = passed + 1;
        end
        pending = 0;
        ops = ops + 1;
      end
    end
  endtask

  task automatic issue(input [255:0] d, input integer s);
    begin
      @(negedge clk);
      op_desc  = d;
      op_skip  = s[0];
      op_tag   = ops[2:0];
      op_valid = 1'b1;
      @(posedge clk);
      while (!op_ready) @(posedge clk);
      @(negedge clk);
      op_valid = 1'b0;
    end
  endtask

  initial begin
    if (!$value$plusargs("vectors=%s", path_name)) $fatal(1, "no +vectors");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 100;
    show_cycles = $test$plusargs("cycles");
    fd = $fopen(path_name, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path_name);
    job_cfg = '0;
    op_desc = '0;
    op_tag = 3'd0;
    op_skip = 1'b0;
    wr_flush_resp = 2'b00;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    forever begin
      code = $fscanf(fd, "%s", kind);
      if (code != 1 || kind == "E") break;
      if (kind == "J") begin
        finish_op();
        code = $fscanf(fd, "%h", cfg_word);
        job_cfg = cfg_word;
        table_rec.delete();
        table_sh.delete();
        table_fault.delete();
        @(negedge clk);
        job_start = 1'b1;
        @(negedge clk);
        job_start = 1'b0;
      end else if (kind == "G") begin
        finish_op();
        begin : read_record
          integer slot;
          reg [1087:0] rec_line;
          reg [1535:0] sh_line;
          integer degenerate;
          code = $fscanf(fd, "%h %h %h %d", slot, rec_line, sh_line, degenerate);
          table_rec[slot] = rec_line;
          table_sh[slot] = sh_line;
          table_fault[slot] = (degenerate != 0);
        end
      end else if (kind == "M") begin
        finish_op();
        code = $fscanf(fd, "%h %h", addr, word);
        spm[addr] = word;
      end else if (kind == "O") begin
        finish_op();
        code = $fscanf(fd, "%h %d %d %h %d", desc, skip, resp, want_fault, want_path);
        beats_expected = 0;
        beats_seen = 0;
        flush_resp_next = resp[1:0];
        begin : read_beats
          integer c;
          string next_kind;
          integer kind_value;
          reg [16:0] pix_value;
          reg [31:0] aux_value;
          reg [1087:0] rec_value;
          forever begin
            c = $fgetc(fd);
            while (c == " " || c == "\n") c = $fgetc(fd);
            if (c != "R") begin
              code = $ungetc(c, fd);
              disable read_beats;
            end
            code = $fscanf(fd, "%d %h %h %h", kind_value, pix_value, aux_value, rec_value);
            beat_kind[beats_expected] = kind_value[1:0];
            beat_pix[beats_expected] = pix_value;
            beat_aux[beats_expected] = aux_value;
            beat_rec[beats_expected] = rec_value;
            beats_expected = beats_expected + 1;
          end
        end
        issue(desc, skip);
        pending = 1;
      end else if (kind == "X") begin
        finish_op();
        code = $fscanf(fd, "%h", desc);
        ignore_beats = 1'b1;
        issue(desc, 0);
        repeat ($urandom_range(60, 5)) @(posedge clk);
        @(negedge clk);
        abort = 1'b1;
        wait_cycles = 0;
        while (!idle && wait_cycles < 2000) begin
          @(posedge clk);
          if (ret_valid) fail("retire during abort");
          wait_cycles = wait_cycles + 1;
        end
        @(negedge clk);
        abort = 1'b0;
        if (!idle) fail("not idle after abort");
        else passed = passed + 1;
        flush_wait = -1;
        ignore_beats = 1'b0;
        beats_seen = 0;
        beats_expected = 0;
        ops = ops + 1;
      end else if (kind == "W") begin
        finish_op();
        code = $fscanf(fd, "%h %h", addr, word);
        if (spm[addr] !== word)
          fail($sformatf("op %0d word %h: %h, want %h", ops - 1, addr, spm[addr], word));
        else passed = passed + 1;
      end
    end
    finish_op();
    repeat (20) @(posedge clk);
    if (!idle) fail("not idle at the end");
    $display("tb_tile: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
