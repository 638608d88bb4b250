`timescale 1ns / 1ps

package bw_tb_pkg;
  timeunit 1ns; timeprecision 1ps;

  `include "bw_defs.vh"

  // REGISTER OFFSETS
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_VERSION = 12'h004;
  localparam logic [11:0] REG_BUILD = 12'h008;
  localparam logic [11:0] REG_CTRL = 12'h010;
  localparam logic [11:0] REG_STATUS = 12'h014;
  localparam logic [11:0] REG_FAULT_INDEX = 12'h018;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h01C;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h020;
  localparam logic [11:0] REG_RING_BASE_LO = 12'h030;
  localparam logic [11:0] REG_RING_BASE_HI = 12'h034;
  localparam logic [11:0] REG_RING_SIZE = 12'h038;
  localparam logic [11:0] REG_RING_HEAD = 12'h03C;
  localparam logic [11:0] REG_RING_TAIL = 12'h040;
  localparam logic [11:0] REG_PERF_BUSY = 12'h080;
  localparam logic [11:0] REG_PERF_RETIRED = 12'h084;
  localparam logic [11:0] REG_PERF_MX_ACTIVE = 12'h088;
  localparam logic [11:0] REG_PERF_RD_BEATS = 12'h09C;
  localparam logic [11:0] REG_PERF_WR_BEATS = 12'h0A0;
  localparam logic [11:0] REG_PERF_STALLS = 12'h0A4;
  localparam logic [11:0] REG_VIEWS = 12'h100;
  localparam logic [11:0] REG_MAP_SIZE = 12'h104;
  localparam logic [11:0] REG_CHANNELS = 12'h108;
  localparam logic [11:0] REG_HYPS = 12'h10C;
  localparam logic [11:0] REG_WINDOW = 12'h110;
  localparam logic [11:0] REG_TILE = 12'h114;
  localparam logic [11:0] REG_SIG_K = 12'h118;
  localparam logic [11:0] REG_SH_DEGREE = 12'h11C;
  localparam logic [11:0] REG_LAG = 12'h120;

  localparam logic [31:0] ID_VALUE = 32'h4257_3347;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [31:0] BUILD_OPTIONS = {
    29'd0, 1'(BW_HAS_SH23), 1'(BW_HAS_SAES), 1'(BW_HAS_DCACHE)
  };
  localparam logic [5:0] OPC_ILLEGAL = 6'h07;

  localparam logic [31:0] STATUS_BUSY = 32'h1;
  localparam logic [31:0] STATUS_DONE = 32'h2;
  localparam int STATUS_FAULT_LSB = 4;

  `include "bw_tb_mem.svh"
  `include "bw_tb_apb.svh"
  `include "bw_tb_env.svh"
endpackage
