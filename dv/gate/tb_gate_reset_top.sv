// Reset of the stitched layout build, started from unknown register contents.
`timescale 1ns / 1ps
module tb_gate_reset_top;

  localparam real HALF_PERIOD = 1.302;
  localparam integer RESET_CYCLES = 4;
  localparam integer RUN_CYCLES = 16;

  reg clk = 1'b0;
  reg rst_n = 1'b1;

  // IDLE INPUTS
  reg apb_psel = 1'b0;
  reg apb_penable = 1'b0;
  reg apb_pwrite = 1'b0;
  reg [11:0] apb_paddr = 12'd0;
  reg [31:0] apb_pwdata = 32'd0;
  reg [3:0] apb_pstrb = 4'd0;
  reg [2:0] apb_pprot = 3'd0;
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

  wire [31:0] apb_prdata;
  wire apb_pready;
  wire apb_pslverr;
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
  wire irq;

  bw_top #(
      .MX_DIM(8),
      .GGU_PIPES(8)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_prdata (apb_prdata),
      .apb_pready (apb_pready),
      .apb_pslverr(apb_pslverr),
      .axi_awid   (axi_awid),
      .axi_awaddr (axi_awaddr),
      .axi_awlen  (axi_awlen),
      .axi_awsize (axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awcache(axi_awcache),
      .axi_awprot (axi_awprot),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_wdata  (axi_wdata),
      .axi_wstrb  (axi_wstrb),
      .axi_wlast  (axi_wlast),
      .axi_wvalid (axi_wvalid),
      .axi_wready (axi_wready),
      .axi_bid    (axi_bid),
      .axi_bresp  (axi_bresp),
      .axi_bvalid (axi_bvalid),
      .axi_bready (axi_bready),
      .axi_arid   (axi_arid),
      .axi_araddr (axi_araddr),
      .axi_arlen  (axi_arlen),
      .axi_arsize (axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_arcache(axi_arcache),
      .axi_arprot (axi_arprot),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .axi_rid    (axi_rid),
      .axi_rdata  (axi_rdata),
      .axi_rresp  (axi_rresp),
      .axi_rlast  (axi_rlast),
      .axi_rvalid (axi_rvalid),
      .axi_rready (axi_rready),
      .irq        (irq)
  );

  // Address and data outputs come from unreset registers and stay unknown until written.
  wire [7:0] control = {
    apb_pready, apb_pslverr, axi_awvalid, axi_wvalid, axi_bready, axi_arvalid, axi_rready, irq
  };
  wire [4:0] handshakes = {axi_awvalid, axi_wvalid, axi_bready, axi_arvalid, axi_rready};

  integer errors = 0;

  task automatic check_known(input [8*24-1:0] when);
    begin
      if (^control === 1'bx) begin
        $error("control output unknown %0s: %b (apb_pready first, irq last)", when, control);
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
    if (handshakes !== 5'd0 || irq !== 1'b0) begin
      $error("a valid, ready or the interrupt is high in reset: %b %b", handshakes, irq);
      errors = errors + 1;
    end
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // AFTER RELEASE
    repeat (RUN_CYCLES) begin
      @(negedge clk);
      check_known("after reset");
    end
    if (irq !== 1'b0) begin
      $error("interrupt raised after reset with no job");
      errors = errors + 1;
    end

    if (errors == 0) $display("gate reset top: 1 passed, 0 failed");
    else $display("gate reset top: 0 passed, 1 failed (%0d errors)", errors);
    $finish;
  end

endmodule
