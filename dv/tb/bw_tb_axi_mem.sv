`timescale 1ns / 1ps

module bw_tb_axi_mem (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [  5:0] axi_awid,
    input  logic [ 39:0] axi_awaddr,
    input  logic [  7:0] axi_awlen,
    input  logic [  2:0] axi_awsize,
    input  logic [  1:0] axi_awburst,
    input  logic [  3:0] axi_awcache,
    input  logic [  2:0] axi_awprot,
    input  logic         axi_awvalid,
    output logic         axi_awready,
    input  logic [255:0] axi_wdata,
    input  logic [ 31:0] axi_wstrb,
    input  logic         axi_wlast,
    input  logic         axi_wvalid,
    output logic         axi_wready,
    output logic [  5:0] axi_bid,
    output logic [  1:0] axi_bresp,
    output logic         axi_bvalid,
    input  logic         axi_bready,
    input  logic [  5:0] axi_arid,
    input  logic [ 39:0] axi_araddr,
    input  logic [  7:0] axi_arlen,
    input  logic [  2:0] axi_arsize,
    input  logic [  1:0] axi_arburst,
    input  logic [  3:0] axi_arcache,
    input  logic [  2:0] axi_arprot,
    input  logic         axi_arvalid,
    output logic         axi_arready,
    output logic [  5:0] axi_rid,
    output logic [255:0] axi_rdata,
    output logic [  1:0] axi_rresp,
    output logic         axi_rlast,
    output logic         axi_rvalid,
    input  logic         axi_rready,
    output logic [ 39:0] rd_beat_addr,
    output logic [ 39:0] wr_resp_addr
);

  import bw_tb_pkg::*;

  bw_tb_mem m = new();

  always @(posedge clk) begin
    m.awid = axi_awid;
    m.awaddr = axi_awaddr;
    m.awlen = axi_awlen;
    m.awvalid = axi_awvalid;
    m.wdata = axi_wdata;
    m.wstrb = axi_wstrb;
    m.wlast = axi_wlast;
    m.wvalid = axi_wvalid;
    m.bready = axi_bready;
    m.arid = axi_arid;
    m.araddr = axi_araddr;
    m.arlen = axi_arlen;
    m.arvalid = axi_arvalid;
    m.rready = axi_rready;
    m.tick(rst_n);
    axi_awready <= m.awready;
    axi_wready <= m.wready;
    axi_arready <= m.arready;
    axi_bid <= m.bid;
    axi_bresp <= m.bresp;
    axi_bvalid <= m.bvalid;
    axi_rid <= m.rid;
    axi_rdata <= m.rdata;
    axi_rresp <= m.rresp;
    axi_rlast <= m.rlast;
    axi_rvalid <= m.rvalid;
    rd_beat_addr <= m.raddr;
    wr_resp_addr <= m.baddr;
  end

  // PROTOCOL CHECKS
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_arvalid && !axi_arready |=> axi_arvalid && $stable(
      {axi_arid, axi_araddr, axi_arlen, axi_arsize, axi_arburst, axi_arcache, axi_arprot}
  ))
  else begin
    m.protocol_errors++;
    $error("axi: AR dropped or changed before arready");
  end

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_awvalid && !axi_awready |=> axi_awvalid && $stable(
      {axi_awid, axi_awaddr, axi_awlen, axi_awsize, axi_awburst, axi_awcache, axi_awprot}
  ))
  else begin
    m.protocol_errors++;
    $error("axi: AW dropped or changed before awready");
  end

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_wvalid && !axi_wready |=> axi_wvalid && $stable(
      {axi_wdata, axi_wstrb, axi_wlast}
  ))
  else begin
    m.protocol_errors++;
    $error("axi: W dropped or changed before wready");
  end

  a_ar_form :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_arvalid |-> axi_arsize == 3'd5 && axi_arburst == 2'b01 && axi_arcache == 4'b0011 &&
      axi_arprot == 3'b000 && axi_arlen < 8'd16)
  else begin
    m.protocol_errors++;
    $error("axi: AR size %0d burst %0d cache %h prot %h len %0d", axi_arsize, axi_arburst,
           axi_arcache, axi_arprot, axi_arlen);
  end

  a_aw_form :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_awvalid |-> axi_awsize == 3'd5 && axi_awburst == 2'b01 && axi_awcache == 4'b0011 &&
      axi_awprot == 3'b000 && axi_awlen < 8'd16)
  else begin
    m.protocol_errors++;
    $error("axi: AW size %0d burst %0d cache %h prot %h len %0d", axi_awsize, axi_awburst,
           axi_awcache, axi_awprot, axi_awlen);
  end

  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_arvalid |-> {1'b0, axi_araddr[11:5]} + {1'b0, axi_arlen} < 9'd128)
  else begin
    m.protocol_errors++;
    $error("axi: read burst %010h len %0d crosses 4 KB", axi_araddr, axi_arlen);
  end

  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_awvalid |-> {1'b0, axi_awaddr[11:5]} + {1'b0, axi_awlen} < 9'd128)
  else begin
    m.protocol_errors++;
    $error("axi: write burst %010h len %0d crosses 4 KB", axi_awaddr, axi_awlen);
  end

endmodule
