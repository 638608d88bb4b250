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
      .axi_rready(axi_rready)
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
