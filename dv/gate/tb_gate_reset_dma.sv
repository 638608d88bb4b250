// Reset of the synthesized DMA engine, started from unknown register contents.
`timescale 1ns / 1ps
module tb_gate_reset_dma;

  localparam real HALF_PERIOD = 1.302;
  localparam integer RESET_CYCLES = 4;
  localparam integer RUN_CYCLES = 8;

  reg clk = 1'b0;
  reg rst_n = 1'b1;

  // IDLE INPUTS
  reg abort = 1'b0;
  reg op_valid = 1'b0;
  reg [255:0] op_desc = 256'd0;
  reg [2:0] op_tag = 3'd0;
  reg op_skip = 1'b0;
  reg axi_awready = 1'b0;
  reg axi_wready = 1'b0;
  reg [5:0] axi_bid = 6'd0;
  reg [1:0] axi_bresp = 2'b00;
  reg axi_bvalid = 1'b0;
  reg axi_arready = 1'b0;
  reg [5:0] axi_rid = 6'd0;
  reg [255:0] axi_rdata = 256'd0;
  reg [1:0] axi_rresp = 2'b00;
  reg axi_rlast = 1'b0;
  reg axi_rvalid = 1'b0;
  reg fetch_req_valid = 1'b0;
  reg [39:0] fetch_req_addr = 40'd0;
  reg [4:0] fetch_req_beats = 5'd0;
  reg fetch_rsp_ready = 1'b0;
  reg fill_req_valid = 1'b0;
  reg [39:0] fill_req_addr = 40'd0;
  reg [12:0] fill_req_spm = 13'd0;
  reg wr_aw_valid = 1'b0;
  reg [39:0] wr_aw_addr = 40'd0;
  reg [3:0] wr_aw_len = 4'd0;
  reg wr_w_valid = 1'b0;
  reg [255:0] wr_w_data = 256'd0;
  reg [31:0] wr_w_strb = 32'd0;
  reg wr_w_last = 1'b0;
  reg spm_req_ready = 1'b0;
  reg spm_rsp_valid = 1'b0;
  reg [511:0] spm_rsp_data = 512'd0;

  wire idle;
  wire op_ready;
  wire ret_valid;
  wire [2:0] ret_tag;
  wire [4:0] ret_fault;
  wire [5:0] axi_awid;
  wire [39:0] axi_awaddr;
  wire [7:0] axi_awlen;
  wire [2:0] axi_awsize;
  wire [1:0] axi_awburst;
  wire [3:0] axi_awcache;
  wire [2:0] axi_awprot;
  wire axi_awvalid;
  wire [255:0] axi_wdata;
  wire [31:0] axi_wstrb;
  wire axi_wlast;
  wire axi_wvalid;
  wire axi_bready;
  wire [5:0] axi_arid;
  wire [39:0] axi_araddr;
  wire [7:0] axi_arlen;
  wire [2:0] axi_arsize;
  wire [1:0] axi_arburst;
  wire [3:0] axi_arcache;
  wire [2:0] axi_arprot;
  wire axi_arvalid;
  wire axi_rready;
  wire fetch_req_ready;
  wire fetch_rsp_valid;
  wire [255:0] fetch_rsp_data;
  wire [1:0] fetch_rsp_resp;
  wire fetch_rsp_last;
  wire fill_req_ready;
  wire fill_done_valid;
  wire [1:0] fill_done_resp;
  wire wr_aw_ready;
  wire wr_w_ready;
  wire wr_b_valid;
  wire [1:0] wr_b_resp;
  wire hyp_wr_valid;
  wire [8:0] hyp_wr_addr;
  wire [255:0] hyp_wr_data;
  wire spm_req_valid;
  wire spm_req_write;
  wire [12:0] spm_req_addr;
  wire [511:0] spm_req_wdata;
  wire [63:0] spm_req_wstrb;
  wire perf_rd_beat;
  wire perf_wr_beat;

  bw_dma u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .abort          (abort),
      .idle           (idle),
      .op_valid       (op_valid),
      .op_ready       (op_ready),
      .op_desc        (op_desc),
      .op_tag         (op_tag),
      .op_skip        (op_skip),
      .ret_valid      (ret_valid),
      .ret_tag        (ret_tag),
      .ret_fault      (ret_fault),
      .axi_awid       (axi_awid),
      .axi_awaddr     (axi_awaddr),
      .axi_awlen      (axi_awlen),
      .axi_awsize     (axi_awsize),
      .axi_awburst    (axi_awburst),
      .axi_awcache    (axi_awcache),
      .axi_awprot     (axi_awprot),
      .axi_awvalid    (axi_awvalid),
      .axi_awready    (axi_awready),
      .axi_wdata      (axi_wdata),
      .axi_wstrb      (axi_wstrb),
      .axi_wlast      (axi_wlast),
      .axi_wvalid     (axi_wvalid),
      .axi_wready     (axi_wready),
      .axi_bid        (axi_bid),
      .axi_bresp      (axi_bresp),
      .axi_bvalid     (axi_bvalid),
      .axi_bready     (axi_bready),
      .axi_arid       (axi_arid),
      .axi_araddr     (axi_araddr),
      .axi_arlen      (axi_arlen),
      .axi_arsize     (axi_arsize),
      .axi_arburst    (axi_arburst),
      .axi_arcache    (axi_arcache),
      .axi_arprot     (axi_arprot),
      .axi_arvalid    (axi_arvalid),
      .axi_arready    (axi_arready),
      .axi_rid        (axi_rid),
      .axi_rdata      (axi_rdata),
      .axi_rresp      (axi_rresp),
      .axi_rlast      (axi_rlast),
      .axi_rvalid     (axi_rvalid),
      .axi_rready     (axi_rready),
      .fetch_req_valid(fetch_req_valid),
      .fetch_req_ready(fetch_req_ready),
      .fetch_req_addr (fetch_req_addr),
      .fetch_req_beats(fetch_req_beats),
      .fetch_rsp_valid(fetch_rsp_valid),
      .fetch_rsp_ready(fetch_rsp_ready),
      .fetch_rsp_data (fetch_rsp_data),
      .fetch_rsp_resp (fetch_rsp_resp),
      .fetch_rsp_last (fetch_rsp_last),
      .fill_req_valid (fill_req_valid),
      .fill_req_ready (fill_req_ready),
      .fill_req_addr  (fill_req_addr),
      .fill_req_spm   (fill_req_spm),
      .fill_done_valid(fill_done_valid),
      .fill_done_resp (fill_done_resp),
      .wr_aw_valid    (wr_aw_valid),
      .wr_aw_ready    (wr_aw_ready),
      .wr_aw_addr     (wr_aw_addr),
      .wr_aw_len      (wr_aw_len),
      .wr_w_valid     (wr_w_valid),
      .wr_w_ready     (wr_w_ready),
      .wr_w_data      (wr_w_data),
      .wr_w_strb      (wr_w_strb),
      .wr_w_last      (wr_w_last),
      .wr_b_valid     (wr_b_valid),
      .wr_b_resp      (wr_b_resp),
      .hyp_wr_valid   (hyp_wr_valid),
      .hyp_wr_addr    (hyp_wr_addr),
      .hyp_wr_data    (hyp_wr_data),
      .spm_req_valid  (spm_req_valid),
      .spm_req_ready  (spm_req_ready),
      .spm_req_write  (spm_req_write),
      .spm_req_addr   (spm_req_addr),
      .spm_req_wdata  (spm_req_wdata),
      .spm_req_wstrb  (spm_req_wstrb),
      .spm_rsp_valid  (spm_rsp_valid),
      .spm_rsp_data   (spm_rsp_data),
      .perf_rd_beat   (perf_rd_beat),
      .perf_wr_beat   (perf_wr_beat)
  );

  // Data outputs come from unreset registers and stay unknown until written.
  wire [18:0] control = {
    idle,
    op_ready,
    ret_valid,
    axi_awvalid,
    axi_wvalid,
    axi_bready,
    axi_arvalid,
    axi_rready,
    fetch_req_ready,
    fetch_rsp_valid,
    fill_req_ready,
    fill_done_valid,
    wr_aw_ready,
    wr_w_ready,
    wr_b_valid,
    hyp_wr_valid,
    spm_req_valid,
    perf_rd_beat,
    perf_wr_beat
  };
  wire [15:0] handshakes = {
    op_ready,
    ret_valid,
    axi_awvalid,
    axi_wvalid,
    axi_bready,
    axi_arvalid,
    axi_rready,
    fetch_req_ready,
    fetch_rsp_valid,
    fill_req_ready,
    fill_done_valid,
    wr_aw_ready,
    wr_w_ready,
    wr_b_valid,
    hyp_wr_valid,
    spm_req_valid
  };

  integer errors = 0;

  task automatic check_known(input [8*24-1:0] when);
    begin
      if (^control === 1'bx) begin
        $error("control output unknown %0s: %b (idle first, perf_wr_beat last)", when, control);
        errors = errors + 1;
      end
    end
  endtask

  always #(HALF_PERIOD) clk = ~clk;

  initial begin
    // Registers must start unknown, or the test shows nothing.
    #0.1;
    if (^control !== 1'bx) begin
      $error("control outputs known before reset, so the netlist did not start from X");
      errors = errors + 1;
    end

    // RESET
    rst_n = 1'b0;
    #0.5;
    check_known("in reset");
    if (handshakes !== 16'd0) begin
      $error("a valid or ready is high in reset: %b (op_ready first)", handshakes);
      errors = errors + 1;
    end
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // AFTER RELEASE
    repeat (RUN_CYCLES) begin
      @(negedge clk);
      check_known("after reset");
    end

    if (errors == 0) $display("gate reset dma: 1 passed, 0 failed");
    else $display("gate reset dma: 0 passed, 1 failed (%0d errors)", errors);
    $finish;
  end

endmodule
