// Blackwater-3DGS top level: units and their connections.
module bw_top #(
    parameter MX_DIM = 32,
    parameter GGU_PIPES = 32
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

  `include "bw_defs.vh"
  `include "bw_job.vh"

  localparam UNITS = 5;  // dma, mx, vec, smp, tile
  localparam U_DMA = 0;
  localparam U_MX = 1;
  localparam U_VEC = 2;
  localparam U_SMP = 3;
  localparam U_TILE = 4;
  localparam NL = BW_SPM_LANES;

  // JOB AND RING
  wire [BW_JOB_W-1:0] job_cfg;
  wire job_start;
  wire [39:0] ring_base;
  wire [16:0] ring_size;
  wire [15:0] ring_tail;
  wire ring_head_wr_valid;
  wire [15:0] ring_head_wr_data;
  wire cmd_busy;
  wire [15:0] cmd_head;
  wire cmd_done;
  wire cmd_fault;
  wire [BW_FAULT_W-1:0] cmd_fault_code;
  wire [15:0] cmd_fault_index;
  wire [2*BW_PERF_N-1:0] perf_inc;

  // FETCH STREAM
  wire fetch_req_valid;
  wire fetch_req_ready;
  wire [39:0] fetch_req_addr;
  wire [4:0] fetch_req_beats;
  wire fetch_rsp_valid;
  wire fetch_rsp_ready;
  wire [255:0] fetch_rsp_data;
  wire [1:0] fetch_rsp_resp;
  wire fetch_rsp_last;

  // ISSUE AND RETIRE
  wire [BW_DESC_W-1:0] op_desc;
  wire [BW_TAG_W-1:0] op_tag;
  wire op_skip;
  wire [BW_SEQ_W-1:0] op_seq;
  wire [UNITS-1:0] op_valid;
  wire [UNITS-1:0] op_ready;
  wire [UNITS-1:0] ret_valid;
  wire [UNITS*BW_TAG_W-1:0] ret_tag;
  wire [UNITS*BW_FAULT_W-1:0] ret_fault;
  wire [UNITS-1:0] unit_idle;
  wire abort;
  wire frame_start;
  wire wnote_valid;
  wire [BW_SPM_AW-1:0] wnote_spm_base;
  wire [BW_SPM_AW-1:0] wnote_spm_len;
  wire [39:0] wnote_dram_base;
  wire [31:0] wnote_dram_bytes;
  wire [1:0] tile_path;
  wire [3:0] wring_full;  // weight ring slots, command processor to MAC array
  wire [3:0] wring_rel;
  wire wring_open;
  wire perf_retired;
  wire perf_stall;

  // SCRATCHPAD LANES
  wire [NL-1:0] lane_req_valid;
  wire [NL-1:0] lane_req_ready;
  wire [NL-1:0] lane_req_write;
  wire [NL*BW_SPM_AW-1:0] lane_req_addr;
  wire [NL*BW_SPM_DW-1:0] lane_req_wdata;
  wire [NL*BW_SPM_SW-1:0] lane_req_wstrb;
  wire [NL-1:0] lane_rsp_valid;
  wire [NL*BW_SPM_DW-1:0] lane_rsp_data;

  // TAP-CACHE FILLS
  wire fill_req_valid;
  wire fill_req_ready;
  wire [39:0] fill_req_addr;
  wire [BW_SPM_AW-1:0] fill_req_spm;
  wire fill_done_valid;
  wire [1:0] fill_done_resp;

  // RECORD WRITES
  wire wr_aw_valid;
  wire wr_aw_ready;
  wire [39:0] wr_aw_addr;
  wire [3:0] wr_aw_len;
  wire wr_w_valid;
  wire wr_w_ready;
  wire [255:0] wr_w_data;
  wire [31:0] wr_w_strb;
  wire wr_w_last;
  wire wr_b_valid;
  wire [1:0] wr_b_resp;

  // HYPERPLANE TABLE
  wire hyp_wr_valid;
  wire [8:0] hyp_wr_addr;
  wire [255:0] hyp_wr_data;

  // DEPTH CACHE STREAMS
  wire dc_slice_valid;
  wire dc_slice_ready;
  wire [BW_SPM_DW-1:0] dc_slice_data;
  wire dc_slice_last;
  wire [BW_SEQ_W-1:0] dc_slice_seq;
  wire dc_slice_null;
  wire dc_win_valid;
  wire dc_win_ready;
  wire dc_win_hit;
  wire [7:0] dc_win_start;
  wire commit_valid;
  wire commit_ready;
  wire [BW_SEQ_W-1:0] commit_seq;
  wire [31:0] commit_depth;
  wire commit_null;

  // GAUSSIAN PATH
  wire gin_valid;
  wire gin_ready;
  wire [BW_GITEM_W-1:0] gin_item;
  wire gout_valid;
  wire gout_ready;
  wire [BW_GREC_W-1:0] gout_rec;
  wire [1535:0] gout_sh;
  wire [BW_PIX_W-1:0] gout_pix;
  wire gout_fault;
  // The scheduler sends and takes one Gaussian a cycle, on lane 0 of the
  // Gaussian unit, so lane 1 of these is left unread.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] ggu_gin_ready;
  wire [1:0] ggu_gout_valid;
  wire [2*BW_GREC_W-1:0] ggu_gout_rec;
  wire [2*BW_PIX_W-1:0] ggu_gout_pix;
  wire [1:0] ggu_gout_fault;
  wire [3071:0] ggu_gout_sh;
  /* verilator lint_on UNUSEDSIGNAL */
  wire wr_in_valid;
  wire wr_in_ready;
  wire [1:0] wr_in_kind;
  wire [BW_GREC_W-1:0] wr_in_rec;
  wire [BW_PIX_W-1:0] wr_in_pix;
  wire [31:0] wr_in_aux;
  wire wr_flush_done;
  wire [1:0] wr_flush_resp;

  // UNIT IDLE AND EVENTS
  wire dma_idle;
  wire mx_idle;
  wire vec_idle;
  wire smp_idle;
  wire tile_idle;
  wire ggu_idle;
  wire wr_idle;
  wire perf_rd_beat;
  wire perf_wr_beat;
  wire perf_mx_active;
  wire perf_slice;
  wire perf_lookup;
  wire perf_hit;
  wire perf_l0;
  wire perf_l1;
  wire perf_full;
  wire [1:0] perf_gauss;
  wire perf_record;

  assign unit_idle[U_DMA] = dma_idle;
  assign unit_idle[U_MX] = mx_idle;
  assign unit_idle[U_VEC] = vec_idle;
  assign unit_idle[U_SMP] = smp_idle;
  assign unit_idle[U_TILE] = tile_idle & ggu_idle & wr_idle;

  assign perf_inc[2*BW_PERF_CYCLES+:2] = 2'd0;
  assign perf_inc[2*BW_PERF_RETIRED+:2] = {1'b0, perf_retired};
  assign perf_inc[2*BW_PERF_MX_ACTIVE+:2] = {1'b0, perf_mx_active};
  assign perf_inc[2*BW_PERF_SMP_SLICES+:2] = {1'b0, perf_slice};
  assign perf_inc[2*BW_PERF_GGU+:2] = perf_gauss;
  assign perf_inc[2*BW_PERF_DC_LOOKUPS+:2] = {1'b0, perf_lookup};
  assign perf_inc[2*BW_PERF_DC_HITS+:2] = {1'b0, perf_hit};
  assign perf_inc[2*BW_PERF_AXI_RD+:2] = {1'b0, perf_rd_beat};
  assign perf_inc[2*BW_PERF_AXI_WR+:2] = {1'b0, perf_wr_beat};
  assign perf_inc[2*BW_PERF_STALLS+:2] = {1'b0, perf_stall};
  assign perf_inc[2*BW_PERF_L0+:2] = {1'b0, perf_l0};
  assign perf_inc[2*BW_PERF_L1+:2] = {1'b0, perf_l1};
  assign perf_inc[2*BW_PERF_FULL+:2] = {1'b0, perf_full};
  assign perf_inc[2*BW_PERF_RECORDS+:2] = {1'b0, perf_record};

  // REGISTERS
  bw_reg #(
      .MX_DIM(MX_DIM),
      .GGU_PIPES(GGU_PIPES)
  ) u_reg (
      .clk(clk),
      .rst_n(rst_n),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq(irq),
      .job_cfg(job_cfg),
      .job_start(job_start),
      .ring_base(ring_base),
      .ring_size(ring_size),
      .ring_tail(ring_tail),
      .ring_head_wr_valid(ring_head_wr_valid),
      .ring_head_wr_data(ring_head_wr_data),
      .cmd_busy(cmd_busy),
      .cmd_head(cmd_head),
      .cmd_done(cmd_done),
      .cmd_fault(cmd_fault),
      .cmd_fault_code(cmd_fault_code),
      .cmd_fault_index(cmd_fault_index),
      .perf_inc(perf_inc)
  );

  // COMMAND PROCESSOR
  bw_cmd u_cmd (
      .clk(clk),
      .rst_n(rst_n),
      .job_cfg(job_cfg),
      .job_start(job_start),
      .ring_base(ring_base),
      .ring_size(ring_size),
      .ring_tail(ring_tail),
      .ring_head_wr_valid(ring_head_wr_valid),
      .ring_head_wr_data(ring_head_wr_data),
      .busy(cmd_busy),
      .head(cmd_head),
      .done(cmd_done),
      .fault(cmd_fault),
      .fault_code(cmd_fault_code),
      .fault_index(cmd_fault_index),
      .fetch_req_valid(fetch_req_valid),
      .fetch_req_ready(fetch_req_ready),
      .fetch_req_addr(fetch_req_addr),
      .fetch_req_beats(fetch_req_beats),
      .fetch_rsp_valid(fetch_rsp_valid),
      .fetch_rsp_ready(fetch_rsp_ready),
      .fetch_rsp_data(fetch_rsp_data),
      .fetch_rsp_resp(fetch_rsp_resp),
      .fetch_rsp_last(fetch_rsp_last),
      .op_desc(op_desc),
      .op_tag(op_tag),
      .op_skip(op_skip),
      .op_seq(op_seq),
      .op_valid(op_valid),
      .op_ready(op_ready),
      .ret_valid(ret_valid),
      .ret_tag(ret_tag),
      .ret_fault(ret_fault),
      .unit_idle(unit_idle),
      .abort(abort),
      .frame_start(frame_start),
      .wnote_valid(wnote_valid),
      .wnote_spm_base(wnote_spm_base),
      .wnote_spm_len(wnote_spm_len),
      .wnote_dram_base(wnote_dram_base),
      .wnote_dram_bytes(wnote_dram_bytes),
      .tile_path(tile_path),
      .wring_full(wring_full),
      .wring_open(wring_open),
      .wring_rel(wring_rel),
      .perf_retired(perf_retired),
      .perf_stall(perf_stall)
  );

  // DMA AND AXI MASTER
  bw_dma u_dma (
      .clk(clk),
      .rst_n(rst_n),
      .abort(abort),
      .idle(dma_idle),
      .op_valid(op_valid[U_DMA]),
      .op_ready(op_ready[U_DMA]),
      .op_desc(op_desc),
      .op_tag(op_tag),
      .op_skip(op_skip),
      .ret_valid(ret_valid[U_DMA]),
      .ret_tag(ret_tag[U_DMA*BW_TAG_W+:BW_TAG_W]),
      .ret_fault(ret_fault[U_DMA*BW_FAULT_W+:BW_FAULT_W]),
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
      .fetch_req_valid(fetch_req_valid),
      .fetch_req_ready(fetch_req_ready),
      .fetch_req_addr(fetch_req_addr),
      .fetch_req_beats(fetch_req_beats),
      .fetch_rsp_valid(fetch_rsp_valid),
      .fetch_rsp_ready(fetch_rsp_ready),
      .fetch_rsp_data(fetch_rsp_data),
      .fetch_rsp_resp(fetch_rsp_resp),
      .fetch_rsp_last(fetch_rsp_last),
      .fill_req_valid(fill_req_valid),
      .fill_req_ready(fill_req_ready),
      .fill_req_addr(fill_req_addr),
      .fill_req_spm(fill_req_spm),
      .fill_done_valid(fill_done_valid),
      .fill_done_resp(fill_done_resp),
      .wr_aw_valid(wr_aw_valid),
      .wr_aw_ready(wr_aw_ready),
      .wr_aw_addr(wr_aw_addr),
      .wr_aw_len(wr_aw_len),
      .wr_w_valid(wr_w_valid),
      .wr_w_ready(wr_w_ready),
      .wr_w_data(wr_w_data),
      .wr_w_strb(wr_w_strb),
      .wr_w_last(wr_w_last),
      .wr_b_valid(wr_b_valid),
      .wr_b_resp(wr_b_resp),
      .hyp_wr_valid(hyp_wr_valid),
      .hyp_wr_addr(hyp_wr_addr),
      .hyp_wr_data(hyp_wr_data),
      .spm_req_valid(lane_req_valid[BW_LANE_DMA]),
      .spm_req_ready(lane_req_ready[BW_LANE_DMA]),
      .spm_req_write(lane_req_write[BW_LANE_DMA]),
      .spm_req_addr(lane_req_addr[BW_LANE_DMA*BW_SPM_AW+:BW_SPM_AW]),
      .spm_req_wdata(lane_req_wdata[BW_LANE_DMA*BW_SPM_DW+:BW_SPM_DW]),
      .spm_req_wstrb(lane_req_wstrb[BW_LANE_DMA*BW_SPM_SW+:BW_SPM_SW]),
      .spm_rsp_valid(lane_rsp_valid[BW_LANE_DMA]),
      .spm_rsp_data(lane_rsp_data[BW_LANE_DMA*BW_SPM_DW+:BW_SPM_DW]),
      .perf_rd_beat(perf_rd_beat),
      .perf_wr_beat(perf_wr_beat)
  );

  // SCRATCHPAD
  bw_spm #(
      .LANES(NL)
  ) u_spm (
      .clk(clk),
      .rst_n(rst_n),
      .lane_req_valid(lane_req_valid),
      .lane_req_ready(lane_req_ready),
      .lane_req_write(lane_req_write),
      .lane_req_addr(lane_req_addr),
      .lane_req_wdata(lane_req_wdata),
      .lane_req_wstrb(lane_req_wstrb),
      .lane_rsp_valid(lane_rsp_valid),
      .lane_rsp_data(lane_rsp_data)
  );

  // MAC ARRAY
  bw_mx #(
      .DIM(MX_DIM)
  ) u_mx (
      .clk(clk),
      .rst_n(rst_n),
      .abort(abort),
      .idle(mx_idle),
      .op_valid(op_valid[U_MX]),
      .op_ready(op_ready[U_MX]),
      .op_desc(op_desc),
      .op_tag(op_tag),
      .op_skip(op_skip),
      .ret_valid(ret_valid[U_MX]),
      .ret_tag(ret_tag[U_MX*BW_TAG_W+:BW_TAG_W]),
      .ret_fault(ret_fault[U_MX*BW_FAULT_W+:BW_FAULT_W]),
      .spma_req_valid(lane_req_valid[BW_LANE_MX_A]),
      .spma_req_ready(lane_req_ready[BW_LANE_MX_A]),
      .spma_req_write(lane_req_write[BW_LANE_MX_A]),
      .spma_req_addr(lane_req_addr[BW_LANE_MX_A*BW_SPM_AW+:BW_SPM_AW]),
      .spma_req_wdata(lane_req_wdata[BW_LANE_MX_A*BW_SPM_DW+:BW_SPM_DW]),
      .spma_req_wstrb(lane_req_wstrb[BW_LANE_MX_A*BW_SPM_SW+:BW_SPM_SW]),
      .spma_rsp_valid(lane_rsp_valid[BW_LANE_MX_A]),
      .spma_rsp_data(lane_rsp_data[BW_LANE_MX_A*BW_SPM_DW+:BW_SPM_DW]),
      .spmb_req_valid(lane_req_valid[BW_LANE_MX_B]),
      .spmb_req_ready(lane_req_ready[BW_LANE_MX_B]),
      .spmb_req_write(lane_req_write[BW_LANE_MX_B]),
      .spmb_req_addr(lane_req_addr[BW_LANE_MX_B*BW_SPM_AW+:BW_SPM_AW]),
      .spmb_req_wdata(lane_req_wdata[BW_LANE_MX_B*BW_SPM_DW+:BW_SPM_DW]),
      .spmb_req_wstrb(lane_req_wstrb[BW_LANE_MX_B*BW_SPM_SW+:BW_SPM_SW]),
      .spmb_rsp_valid(lane_rsp_valid[BW_LANE_MX_B]),
      .spmb_rsp_data(lane_rsp_data[BW_LANE_MX_B*BW_SPM_DW+:BW_SPM_DW]),
      .wring_full(wring_full),
      .wring_open(wring_open),
      .wring_rel(wring_rel),
      .perf_active(perf_mx_active)
  );

  // VECTOR UNIT
  bw_vec u_vec (
      .clk(clk),
      .rst_n(rst_n),
      .job_cfg(job_cfg),
      .abort(abort),
      .idle(vec_idle),
      .op_valid(op_valid[U_VEC]),
      .op_ready(op_ready[U_VEC]),
      .op_desc(op_desc),
      .op_tag(op_tag),
      .op_skip(op_skip),
      .op_seq(op_seq),
      .ret_valid(ret_valid[U_VEC]),
      .ret_tag(ret_tag[U_VEC*BW_TAG_W+:BW_TAG_W]),
      .ret_fault(ret_fault[U_VEC*BW_FAULT_W+:BW_FAULT_W]),
      .spma_req_valid(lane_req_valid[BW_LANE_VEC]),
      .spma_req_ready(lane_req_ready[BW_LANE_VEC]),
      .spma_req_write(lane_req_write[BW_LANE_VEC]),
      .spma_req_addr(lane_req_addr[BW_LANE_VEC*BW_SPM_AW+:BW_SPM_AW]),
      .spma_req_wdata(lane_req_wdata[BW_LANE_VEC*BW_SPM_DW+:BW_SPM_DW]),
      .spma_req_wstrb(lane_req_wstrb[BW_LANE_VEC*BW_SPM_SW+:BW_SPM_SW]),
      .spma_rsp_valid(lane_rsp_valid[BW_LANE_VEC]),
      .spma_rsp_data(lane_rsp_data[BW_LANE_VEC*BW_SPM_DW+:BW_SPM_DW]),
      .spmb_req_valid(lane_req_valid[BW_LANE_VEC_RB]),
      .spmb_req_ready(lane_req_ready[BW_LANE_VEC_RB]),
      .spmb_req_write(lane_req_write[BW_LANE_VEC_RB]),
      .spmb_req_addr(lane_req_addr[BW_LANE_VEC_RB*BW_SPM_AW+:BW_SPM_AW]),
      .spmb_req_wdata(lane_req_wdata[BW_LANE_VEC_RB*BW_SPM_DW+:BW_SPM_DW]),
      .spmb_req_wstrb(lane_req_wstrb[BW_LANE_VEC_RB*BW_SPM_SW+:BW_SPM_SW]),
      .spmb_rsp_valid(lane_rsp_valid[BW_LANE_VEC_RB]),
      .spmb_rsp_data(lane_rsp_data[BW_LANE_VEC_RB*BW_SPM_DW+:BW_SPM_DW]),
      .spmw_req_valid(lane_req_valid[BW_LANE_VEC_WR]),
      .spmw_req_ready(lane_req_ready[BW_LANE_VEC_WR]),
      .spmw_req_write(lane_req_write[BW_LANE_VEC_WR]),
      .spmw_req_addr(lane_req_addr[BW_LANE_VEC_WR*BW_SPM_AW+:BW_SPM_AW]),
      .spmw_req_wdata(lane_req_wdata[BW_LANE_VEC_WR*BW_SPM_DW+:BW_SPM_DW]),
      .spmw_req_wstrb(lane_req_wstrb[BW_LANE_VEC_WR*BW_SPM_SW+:BW_SPM_SW]),
      .spmw_rsp_valid(lane_rsp_valid[BW_LANE_VEC_WR]),
      .spmw_rsp_data(lane_rsp_data[BW_LANE_VEC_WR*BW_SPM_DW+:BW_SPM_DW]),
      .commit_valid(commit_valid),
      .commit_ready(commit_ready),
      .commit_seq(commit_seq),
      .commit_depth(commit_depth),
      .commit_null(commit_null)
  );

  // SAMPLER
  bw_smp u_smp (
      .clk(clk),
      .rst_n(rst_n),
      .job_cfg(job_cfg),
      .job_start(job_start),
      .abort(abort),
      .idle(smp_idle),
      .op_valid(op_valid[U_SMP]),
      .op_ready(op_ready[U_SMP]),
      .op_desc(op_desc),
      .op_tag(op_tag),
      .op_skip(op_skip),
      .op_seq(op_seq),
      .ret_valid(ret_valid[U_SMP]),
      .ret_tag(ret_tag[U_SMP*BW_TAG_W+:BW_TAG_W]),
      .ret_fault(ret_fault[U_SMP*BW_FAULT_W+:BW_FAULT_W]),
      .spm_req_valid(lane_req_valid[BW_LANE_SMP+:4]),
      .spm_req_ready(lane_req_ready[BW_LANE_SMP+:4]),
      .spm_req_write(lane_req_write[BW_LANE_SMP+:4]),
      .spm_req_addr(lane_req_addr[BW_LANE_SMP*BW_SPM_AW+:4*BW_SPM_AW]),
      .spm_req_wdata(lane_req_wdata[BW_LANE_SMP*BW_SPM_DW+:4*BW_SPM_DW]),
      .spm_req_wstrb(lane_req_wstrb[BW_LANE_SMP*BW_SPM_SW+:4*BW_SPM_SW]),
      .spm_rsp_valid(lane_rsp_valid[BW_LANE_SMP+:4]),
      .spm_rsp_data(lane_rsp_data[BW_LANE_SMP*BW_SPM_DW+:4*BW_SPM_DW]),
      .fill_req_valid(fill_req_valid),
      .fill_req_ready(fill_req_ready),
      .fill_req_addr(fill_req_addr),
      .fill_req_spm(fill_req_spm),
      .fill_done_valid(fill_done_valid),
      .fill_done_resp(fill_done_resp),
      .dc_slice_valid(dc_slice_valid),
      .dc_slice_ready(dc_slice_ready),
      .dc_slice_data(dc_slice_data),
      .dc_slice_last(dc_slice_last),
      .dc_slice_seq(dc_slice_seq),
      .dc_slice_null(dc_slice_null),
      .dc_win_valid(dc_win_valid),
      .dc_win_ready(dc_win_ready),
      .dc_win_hit(dc_win_hit),
      .dc_win_start(dc_win_start),
      .wnote_valid(wnote_valid),
      .wnote_spm_base(wnote_spm_base),
      .wnote_spm_len(wnote_spm_len),
      .wnote_dram_base(wnote_dram_base),
      .wnote_dram_bytes(wnote_dram_bytes),
      .perf_slice(perf_slice)
  );

  // DEPTH CACHE
  bw_dcache u_dcache (
      .clk(clk),
      .rst_n(rst_n),
      .job_cfg(job_cfg),
      .job_start(job_start),
      .frame_start(frame_start),
      .slice_valid(dc_slice_valid),
      .slice_ready(dc_slice_ready),
      .slice_data(dc_slice_data),
      .slice_last(dc_slice_last),
      .slice_seq(dc_slice_seq),
      .slice_null(dc_slice_null),
      .win_valid(dc_win_valid),
      .win_ready(dc_win_ready),
      .win_hit(dc_win_hit),
      .win_start(dc_win_start),
      .fault_pending(wring_open),  // the pending fault also opens the weight ring
      .commit_valid(commit_valid),
      .commit_ready(commit_ready),
      .commit_seq(commit_seq),
      .commit_depth(commit_depth),
      .commit_null(commit_null),
      .hyp_wr_valid(hyp_wr_valid),
      .hyp_wr_addr(hyp_wr_addr),
      .hyp_wr_data(hyp_wr_data),
      .perf_lookup(perf_lookup),
      .perf_hit(perf_hit)
  );

  // TILE SCHEDULER
  bw_tile u_tile (
      .clk(clk),
      .rst_n(rst_n),
      .job_cfg(job_cfg),
      .job_start(job_start),
      .abort(abort),
      .idle(tile_idle),
      .op_valid(op_valid[U_TILE]),
      .op_ready(op_ready[U_TILE]),
      .op_desc(op_desc),
      .op_tag(op_tag),
      .op_skip(op_skip),
      .ret_valid(ret_valid[U_TILE]),
      .ret_tag(ret_tag[U_TILE*BW_TAG_W+:BW_TAG_W]),
      .ret_fault(ret_fault[U_TILE*BW_FAULT_W+:BW_FAULT_W]),
      .spm_req_valid(lane_req_valid[BW_LANE_TILE]),
      .spm_req_ready(lane_req_ready[BW_LANE_TILE]),
      .spm_req_write(lane_req_write[BW_LANE_TILE]),
      .spm_req_addr(lane_req_addr[BW_LANE_TILE*BW_SPM_AW+:BW_SPM_AW]),
      .spm_req_wdata(lane_req_wdata[BW_LANE_TILE*BW_SPM_DW+:BW_SPM_DW]),
      .spm_req_wstrb(lane_req_wstrb[BW_LANE_TILE*BW_SPM_SW+:BW_SPM_SW]),
      .spm_rsp_valid(lane_rsp_valid[BW_LANE_TILE]),
      .spm_rsp_data(lane_rsp_data[BW_LANE_TILE*BW_SPM_DW+:BW_SPM_DW]),
      .path(tile_path),
      .gin_valid(gin_valid),
      .gin_ready(gin_ready),
      .gin_item(gin_item),
      .gout_valid(gout_valid),
      .gout_ready(gout_ready),
      .gout_rec(gout_rec),
      .gout_sh(gout_sh),
      .gout_pix(gout_pix),
      .gout_fault(gout_fault),
      .wr_in_valid(wr_in_valid),
      .wr_in_ready(wr_in_ready),
      .wr_in_kind(wr_in_kind),
      .wr_in_rec(wr_in_rec),
      .wr_in_pix(wr_in_pix),
      .wr_in_aux(wr_in_aux),
      .wr_flush_done(wr_flush_done),
      .wr_flush_resp(wr_flush_resp),
      .perf_l0(perf_l0),
      .perf_l1(perf_l1),
      .perf_full(perf_full)
  );

  // GAUSSIAN PIPELINES
  bw_ggu #(
      .PIPES(GGU_PIPES)
  ) u_ggu (
      .clk(clk),
      .rst_n(rst_n),
      .job_cfg(job_cfg),
      .abort(abort),
      .idle(ggu_idle),
      .gin_valid({1'b0, gin_valid}),
      .gin_ready(ggu_gin_ready),
      .gin_item({{BW_GITEM_W{1'b0}}, gin_item}),
      .gout_valid(ggu_gout_valid),
      .gout_ready({1'b0, gout_ready}),
      .gout_rec(ggu_gout_rec),
      .gout_sh(ggu_gout_sh),
      .gout_pix(ggu_gout_pix),
      .gout_fault(ggu_gout_fault),
      .spm_req_valid(lane_req_valid[BW_LANE_GGU+:4]),
      .spm_req_ready(lane_req_ready[BW_LANE_GGU+:4]),
      .spm_req_write(lane_req_write[BW_LANE_GGU+:4]),
      .spm_req_addr(lane_req_addr[BW_LANE_GGU*BW_SPM_AW+:4*BW_SPM_AW]),
      .spm_req_wdata(lane_req_wdata[BW_LANE_GGU*BW_SPM_DW+:4*BW_SPM_DW]),
      .spm_req_wstrb(lane_req_wstrb[BW_LANE_GGU*BW_SPM_SW+:4*BW_SPM_SW]),
      .spm_rsp_valid(lane_rsp_valid[BW_LANE_GGU+:4]),
      .spm_rsp_data(lane_rsp_data[BW_LANE_GGU*BW_SPM_DW+:4*BW_SPM_DW]),
      .perf_gauss(perf_gauss)
  );

  assign gin_ready  = ggu_gin_ready[0];
  assign gout_valid = ggu_gout_valid[0];
  assign gout_rec   = ggu_gout_rec[BW_GREC_W-1:0];
  assign gout_pix   = ggu_gout_pix[BW_PIX_W-1:0];
  assign gout_fault = ggu_gout_fault[0];

  assign gout_sh    = ggu_gout_sh[1535:0];

  // RECORD WRITER
  bw_wr u_wr (
      .clk(clk),
      .rst_n(rst_n),
      .job_cfg(job_cfg),
      .job_start(job_start),
      .abort(abort),
      .idle(wr_idle),
      .wr_in_valid(wr_in_valid),
      .wr_in_ready(wr_in_ready),
      .wr_in_kind(wr_in_kind),
      .wr_in_rec(wr_in_rec),
      .wr_in_pix(wr_in_pix),
      .wr_in_aux(wr_in_aux),
      .wr_flush_done(wr_flush_done),
      .wr_flush_resp(wr_flush_resp),
      .wr_aw_valid(wr_aw_valid),
      .wr_aw_ready(wr_aw_ready),
      .wr_aw_addr(wr_aw_addr),
      .wr_aw_len(wr_aw_len),
      .wr_w_valid(wr_w_valid),
      .wr_w_ready(wr_w_ready),
      .wr_w_data(wr_w_data),
      .wr_w_strb(wr_w_strb),
      .wr_w_last(wr_w_last),
      .wr_b_valid(wr_b_valid),
      .wr_b_resp(wr_b_resp),
      .perf_record(perf_record)
  );

endmodule
