`timescale 1ns / 1ps

module bw_tb #(
    parameter int MX_DIM = 32,
    parameter int GGU_PIPES = 32
);
  import bw_tb_pkg::*;

  localparam realtime HALF_PERIOD = 1.302ns;

  // CLOCK AND SIGNALS
  logic clk;

  logic [5:0] axi_awid;
  logic [39:0] axi_awaddr;
  logic [7:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic [3:0] axi_awcache;
  logic [2:0] axi_awprot;
  logic axi_awvalid;
  logic axi_awready;
  logic [255:0] axi_wdata;
  logic [31:0] axi_wstrb;
  logic axi_wlast;
  logic axi_wvalid;
  logic axi_wready;
  logic [5:0] axi_bid;
  logic [1:0] axi_bresp;
  logic axi_bvalid;
  logic axi_bready;
  logic [5:0] axi_arid;
  logic [39:0] axi_araddr;
  logic [7:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic [3:0] axi_arcache;
  logic [2:0] axi_arprot;
  logic axi_arvalid;
  logic axi_arready;
  logic [5:0] axi_rid;
  logic [255:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;
  logic axi_rvalid;
  logic axi_rready;
  logic [39:0] rd_beat_addr;
  logic [39:0] wr_resp_addr;

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  bw_tb_apb_if apb_bus (.clk(clk));
  bw_tb_ctl_if ctl (.clk(clk));

  // DESIGN
  bw_top #(
      .MX_DIM(MX_DIM),
      .GGU_PIPES(GGU_PIPES)
  ) u_dut (
      .clk(clk),
      .rst_n(ctl.rst_n),
      .apb_psel(apb_bus.psel),
      .apb_penable(apb_bus.penable),
      .apb_pwrite(apb_bus.pwrite),
      .apb_paddr(apb_bus.paddr),
      .apb_pwdata(apb_bus.pwdata),
      .apb_pstrb(apb_bus.pstrb),
      .apb_pprot(apb_bus.pprot),
      .apb_prdata(apb_bus.prdata),
      .apb_pready(apb_bus.pready),
      .apb_pslverr(apb_bus.pslverr),
      .axi_awid(axi_awid),
      .axi_awaddr(axi_awaddr),
      .axi_awlen(axi_awlen),
      .axi_awsize(axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awcache(axi_awcache),
      .axi_awprot(axi_awprot),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_wdata(axi_wdata),
      .axi_wstrb(axi_wstrb),
      .axi_wlast(axi_wlast),
      .axi_wvalid(axi_wvalid),
      .axi_wready(axi_wready),
      .axi_bid(axi_bid),
      .axi_bresp(axi_bresp),
      .axi_bvalid(axi_bvalid),
      .axi_bready(axi_bready),
      .axi_arid(axi_arid),
      .axi_araddr(axi_araddr),
      .axi_arlen(axi_arlen),
      .axi_arsize(axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_arcache(axi_arcache),
      .axi_arprot(axi_arprot),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .axi_rid(axi_rid),
      .axi_rdata(axi_rdata),
      .axi_rresp(axi_rresp),
      .axi_rlast(axi_rlast),
      .axi_rvalid(axi_rvalid),
      .axi_rready(axi_rready),
      .irq(ctl.irq)
  );

  // MEMORY
  bw_tb_axi_mem u_mem (
      .clk(clk),
      .rst_n(ctl.rst_n),
      .axi_awid(axi_awid),
      .axi_awaddr(axi_awaddr),
      .axi_awlen(axi_awlen),
      .axi_awsize(axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awcache(axi_awcache),
      .axi_awprot(axi_awprot),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_wdata(axi_wdata),
      .axi_wstrb(axi_wstrb),
      .axi_wlast(axi_wlast),
      .axi_wvalid(axi_wvalid),
      .axi_wready(axi_wready),
      .axi_bid(axi_bid),
      .axi_bresp(axi_bresp),
      .axi_bvalid(axi_bvalid),
      .axi_bready(axi_bready),
      .axi_arid(axi_arid),
      .axi_araddr(axi_araddr),
      .axi_arlen(axi_arlen),
      .axi_arsize(axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_arcache(axi_arcache),
      .axi_arprot(axi_arprot),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .axi_rid(axi_rid),
      .axi_rdata(axi_rdata),
      .axi_rresp(axi_rresp),
      .axi_rlast(axi_rlast),
      .axi_rvalid(axi_rvalid),
      .axi_rready(axi_rready),
      .rd_beat_addr(rd_beat_addr),
      .wr_resp_addr(wr_resp_addr)
  );

  bw_tb_env env;
  longint max_cycles;

  // MONITORS
  // The interrupt is a level from sticky status bits, so it can only fall after an APB write
  // (W1C of IRQ_STATUS or a cleared enable) or a reset.
  logic irq_last = 1'b0;
  longint heartbeat = 0;  // cycles between progress lines, none when zero
  int apb_write_age = 100;

  always @(posedge clk) begin
    if (env != null) begin
      env.cycle++;
      if (heartbeat > 0 && env.cycle % heartbeat == 0) begin
        $display("[%0d] still running", env.cycle);
        $fflush();
      end
      if (env.cycle > max_cycles && !env.finished) begin
        env.fail($sformatf("watchdog: run exceeded %0d cycles", max_cycles));
        env.finish_run();
      end

      if (apb_bus.psel && apb_bus.pwrite) apb_write_age <= 0;
      else if (apb_write_age < 100) apb_write_age <= apb_write_age + 1;
      if (!ctl.rst_n) begin
        irq_last <= 1'b0;
      end else begin
        if ($isunknown(ctl.irq)) env.fail("irq is unknown");
        if (!ctl.irq && irq_last && apb_write_age > 2) env.fail("irq fell without an APB write");
        if (ctl.irq && !irq_last) env.irq_rise_edge = env.cycle - 1;
        irq_last <= ctl.irq;
      end

      if (!ctl.rst_n) begin
        if (apb_bus.pready !== 1'b0 || axi_rready !== 1'b0 || axi_bready !== 1'b0 ||
            axi_arvalid !== 1'b0 || axi_awvalid !== 1'b0 || axi_wvalid !== 1'b0 ||
            ctl.irq !== 1'b0)
          env.fail($sformatf(
                   "in reset: pready %b rready %b bready %b arvalid %b awvalid %b wvalid %b irq %b",
                   apb_bus.pready,
                   axi_rready,
                   axi_bready,
                   axi_arvalid,
                   axi_awvalid,
                   axi_wvalid,
                   ctl.irq
                   ));
      end else if ($isunknown(
              {apb_bus.pready, axi_rready, axi_bready, axi_arvalid, axi_awvalid, axi_wvalid}
          )) begin
        env.fail("a handshake output of the block is unknown");
      end
    end
  end

  // COVER POINTS
  // The bins are counted from the coverage data file by the coverage report, because
  // get_coverage() returns zero in this simulator.
  localparam int KIND_FETCH = 0;
  localparam int KIND_LOAD = 1;
  localparam int KIND_STORE = 2;
  localparam int KIND_RECORD = 3;

  int cov_kind;
  int cov_resp;
  int cov_code;
  int cov_counter;
  int cov_latency;
  int cov_stall;
  bit cov_reads_open;
  bit cov_load_open;
  bit cov_write_cut;
  bit cov_record_cut;
  bit cov_busy;

  covergroup cg_axi_response;
    cp_kind: coverpoint cov_kind {
      bins fetch = {KIND_FETCH};
      bins load = {KIND_LOAD};
      bins store = {KIND_STORE};
      bins record = {KIND_RECORD};
    }
    cp_resp: coverpoint cov_resp {
      bins okay = {0};
      bins slverr = {2};
      bins decerr = {3};
    }
    x_kind_resp: cross cp_kind, cp_resp;
  endgroup

  covergroup cg_fault;
    cp_code: coverpoint cov_code {
      bins illegal = {0};
      bins range = {1};
      bins quaternion = {2};
      bins decerr = {3};
      bins slverr = {4};
    }
    cp_latency: coverpoint cov_latency {
      bins short_60 = {60};
      bins long_400 = {400};
    }
    x_code_latency: cross cp_code, cp_latency;
  endgroup

  covergroup cg_job;
    cp_latency: coverpoint cov_latency {
      bins short_60 = {60};
      bins mid_200 = {200};
      bins long_400 = {400};
    }
    cp_stall: coverpoint cov_stall {
      bins none = {0};
      bins light = {[1 : 20]};
      bins moderate = {[21 : 40]};
      bins heavy = {[41 : 100]};
    }
    x_latency_stall: cross cp_latency, cp_stall;
  endgroup

  covergroup cg_reset;
    cp_busy: coverpoint cov_busy {bins busy = {1};}
    cp_reads_open: coverpoint cov_reads_open {bins open = {1};}
    cp_load_open: coverpoint cov_load_open {bins open = {1};}
    cp_write_cut: coverpoint cov_write_cut {bins cut = {1};}
    cp_record_cut: coverpoint cov_record_cut {bins cut = {1};}
  endgroup

  covergroup cg_counter;
    cp_nonzero: coverpoint cov_counter {
      bins busy_cycles = {0};
      bins retired = {1};
      bins mx_active = {2};
      bins smp_slices = {3};
      bins gaussians = {4};
      bins dc_lookups = {5};
      bins dc_hits = {6};
      bins axi_read_beats = {7};
      bins axi_write_beats = {8};
      bins stalls = {9};
      bins tiles_l0 = {10};
      bins tiles_l1 = {11};
      bins tiles_full = {12};
      bins records = {13};
    }
  endgroup

  cg_axi_response axi_response_cov = new;
  cg_fault fault_cov = new;
  cg_job job_cov = new;
  cg_reset reset_cov = new;
  cg_counter counter_cov = new;

  wire apb_read_done = apb_bus.psel && apb_bus.penable && apb_bus.pready && !apb_bus.pwrite &&
      !apb_bus.pslverr;
  wire apb_write_done = apb_bus.psel && apb_bus.penable && apb_bus.pready && apb_bus.pwrite;
  logic job_started = 1'b0;
  logic [39:0] ring_first = 40'd0;
  logic [39:0] ring_end;
  logic [16:0] ring_entries = 17'h100;

  // Ring reads are told apart by the ring registers as last written, 16 bytes an entry
  always @(posedge clk) begin
    if (!ctl.rst_n) begin
      ring_first <= 40'd0;
      ring_entries <= 17'h100;
    end else if (apb_write_done) begin
      if (apb_bus.paddr == REG_RING_BASE_LO) ring_first[31:9] <= apb_bus.pwdata[31:9];
      if (apb_bus.paddr == REG_RING_BASE_HI) ring_first[39:32] <= apb_bus.pwdata[7:0];
      if (apb_bus.paddr == REG_RING_SIZE) ring_entries <= apb_bus.pwdata[16:0];
    end
  end
  assign ring_end = ring_first + {19'd0, ring_entries, 4'd0};

  always @(posedge clk) begin
    if (env != null && ctl.rst_n) begin
      cov_latency = u_mem.m.rd_latency;
      if (axi_rvalid && axi_rready) begin
        cov_kind = (rd_beat_addr >= ring_first && rd_beat_addr < ring_end) ? KIND_FETCH : KIND_LOAD;
        cov_resp = int'(axi_rresp);
        axi_response_cov.sample();
      end
      if (axi_bvalid && axi_bready) begin
        cov_kind = env.in_region(wr_resp_addr, "records") ? KIND_RECORD : KIND_STORE;
        cov_resp = int'(axi_bresp);
        axi_response_cov.sample();
      end

      // A fault is counted when software reads it, by its lowest set STATUS bit
      if (apb_read_done && apb_bus.paddr == REG_STATUS &&
          apb_bus.prdata[STATUS_FAULT_LSB+:5] != 5'd0) begin
        for (int code = 4; code >= 0; code--)
        if (apb_bus.prdata[STATUS_FAULT_LSB+code]) cov_code = code;
        fault_cov.sample();
      end
      if (apb_read_done && apb_bus.paddr >= REG_PERF_BUSY && apb_bus.paddr < REG_PERF_BUSY + 12'd56 &&
          apb_bus.paddr[1:0] == 2'b00 && apb_bus.prdata != 32'd0) begin
        cov_counter = int'((apb_bus.paddr - REG_PERF_BUSY) >> 2);
        counter_cov.sample();
      end

      if (apb_write_done && apb_bus.paddr == REG_CTRL && apb_bus.pwdata[0]) begin
        cov_stall = u_mem.m.stall_percent;
        job_cov.sample();
        job_started <= 1'b1;
      end
      if (ctl.irq) job_started <= 1'b0;
    end
    if (!ctl.rst_n) job_started <= 1'b0;
  end

  // A reset is counted by the traffic it cuts
  always @(negedge ctl.rst_n) begin
    if (env != null && env.cycle > 0) begin
      cov_busy = job_started;
      cov_reads_open = u_mem.m.reads_open() > 0;
      cov_load_open = env.load_open();
      cov_write_cut = u_mem.m.write_data_pending() > 0;
      cov_record_cut = env.record_burst_cut();
      reset_cov.sample();
    end
  end

  // MAIN
  initial begin
    bw_tb_apb apb;
    int unsigned seed;
    int rd_latency;
    int wr_latency;
    int stall_percent;
    int max_reads;
    int max_writes;
    int interleave;

    // A falling edge at time zero, so asynchronous resets act before the first clock edge
    // whatever the random initial state.
    ctl.rst_n = 1'b1;
    #(HALF_PERIOD / 4);
    ctl.rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    apb = new(apb_bus, HALF_PERIOD * 0.8, seed);
    apb.idle();
    env = new(ctl, apb, u_mem.m, HALF_PERIOD, seed);
    env.build_value = BUILD_OPTIONS | {8'd0, 8'(GGU_PIPES), 8'(MX_DIM), 8'd0};

    void'($value$plusargs("test=%s", env.test_name));
    void'($value$plusargs("case=%s", env.case_dir));
    void'($value$plusargs("dump=%s", env.dump_path));
    void'($value$plusargs("mismatch=%s", env.mismatch_path));
    void'($value$plusargs("job_timeout=%d", env.job_timeout));
    void'($value$plusargs("scribble=%d", env.scribble));
    if (!$value$plusargs("latency=%d", rd_latency)) rd_latency = 200;
    wr_latency = rd_latency;
    void'($value$plusargs("rd_latency=%d", rd_latency));
    void'($value$plusargs("wr_latency=%d", wr_latency));
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = (seed == 0) ? 0 : 25;
    if (!$value$plusargs("max_reads=%d", max_reads)) max_reads = 32;
    if (!$value$plusargs("max_writes=%d", max_writes)) max_writes = 8;
    if (!$value$plusargs("interleave=%d", interleave)) interleave = 0;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 64'd20_000_000;
    void'($value$plusargs("heartbeat=%d", heartbeat));
    if (rd_latency < 60 || rd_latency > 400 || wr_latency < 60 || wr_latency > 400)
      $display("note: memory latency %0d/%0d is outside 60 to 400", rd_latency, wr_latency);
    u_mem.m.configure(seed, rd_latency, wr_latency, stall_percent, max_reads, max_writes,
                      interleave != 0);
    $display("bw_tb %s: seed %0d latency %0d/%0d stall %0d%% limits %0d/%0d interleave %0d",
             env.test_name, seed, rd_latency, wr_latency, stall_percent, max_reads, max_writes,
             interleave);

    repeat (4) @(posedge clk);
    env.run();
  end

endmodule
