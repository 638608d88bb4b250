// Stitched netlist of the layout build under the name and parameters of bw_top.
module bw_top #(
    parameter int MX_DIM = 8,
    parameter int GGU_PIPES = 8
) (
    input wire clk,
    input wire rst_n,

    // APB4 SLAVE
    input wire apb_psel,
    input wire apb_penable,
    input wire apb_pwrite,
    input wire [11:0] apb_paddr,
    input wire [31:0] apb_pwdata,
    input wire [3:0] apb_pstrb,
    input wire [2:0] apb_pprot,
    output wire [31:0] apb_prdata,
    output wire apb_pready,
    output wire apb_pslverr,

    // AXI4 MASTER
    output wire [5:0] axi_awid,
    output wire [39:0] axi_awaddr,
    output wire [7:0] axi_awlen,
    output wire [2:0] axi_awsize,
    output wire [1:0] axi_awburst,
    output wire [3:0] axi_awcache,
    output wire [2:0] axi_awprot,
    output wire axi_awvalid,
    input wire axi_awready,
    output wire [255:0] axi_wdata,
    output wire [31:0] axi_wstrb,
    output wire axi_wlast,
    output wire axi_wvalid,
    input wire axi_wready,
    input wire [5:0] axi_bid,
    input wire [1:0] axi_bresp,
    input wire axi_bvalid,
    output wire axi_bready,
    output wire [5:0] axi_arid,
    output wire [39:0] axi_araddr,
    output wire [7:0] axi_arlen,
    output wire [2:0] axi_arsize,
    output wire [1:0] axi_arburst,
    output wire [3:0] axi_arcache,
    output wire [2:0] axi_arprot,
    output wire axi_arvalid,
    input wire axi_arready,
    input wire [5:0] axi_rid,
    input wire [255:0] axi_rdata,
    input wire [1:0] axi_rresp,
    input wire axi_rlast,
    input wire axi_rvalid,
    output wire axi_rready,

    output wire irq
);

  // The netlists are built at one size only, so a testbench at another size must stop here.
  initial begin
    if (MX_DIM != 8 || GGU_PIPES != 8)
      $fatal(1, "stitched netlist is MX_DIM=8, GGU_PIPES=8, asked for %0d and %0d", MX_DIM, GGU_PIPES);
  end

  bw_top_glue u_glue (.*);

endmodule
