// APB4 register slave with the job shadow bank, status, interrupt and counters.
module bw_reg #(
    parameter MX_DIM = 32,
    parameter GGU_PIPES = 32
) (
    clk,
    rst_n,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pprot,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    irq,
    job_cfg,
    job_start,
    ring_base,
    ring_size,
    ring_tail,
    ring_head_wr_valid,
    ring_head_wr_data,
    cmd_busy,
    cmd_head,
    cmd_done,
    cmd_fault,
    cmd_fault_code,
    cmd_fault_index,
    perf_inc
);

  // The shared include files define more names than this unit uses.
  `include "bw_defs.vh"
  `include "bw_job.vh"
  `include "bw_reg.vh"

  input wire clk;
  input wire rst_n;

  // APB4 SLAVE
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [11:0] apb_paddr;
  input wire [31:0] apb_pwdata;
  input wire [3:0] apb_pstrb;
  input wire [2:0] apb_pprot;
  output reg [31:0] apb_prdata;
  output wire apb_pready;
  output wire apb_pslverr;
  output wire irq;

  // JOB AND RING
  output reg [BW_JOB_W-1:0] job_cfg;
  output reg job_start;
  output wire [39:0] ring_base;
  output wire [16:0] ring_size;
  output wire [15:0] ring_tail;
  output reg ring_head_wr_valid;
  output reg [15:0] ring_head_wr_data;

  // COMMAND PROCESSOR STATUS
  input wire cmd_busy;
  input wire [15:0] cmd_head;
  input wire cmd_done;
  input wire cmd_fault;
  input wire [4:0] cmd_fault_code;
  input wire [15:0] cmd_fault_index;

  // COUNTER EVENTS
  input wire [2*BW_PERF_N-1:0] perf_inc;

  // ACCESS DECODE
  reg ready_q;
  wire [9:0] word_addr = apb_paddr[11:2];
  wire access = apb_psel & apb_penable & ready_q;
  wire write_access = access & apb_pwrite;

  wire [31:0] byte_mask = {
    {8{apb_pstrb[3]}}, {8{apb_pstrb[2]}}, {8{apb_pstrb[1]}}, {8{apb_pstrb[0]}}
  };
  wire [31:0] write_bits = apb_pwdata & byte_mask;

  function [31:0] merge_bits;
    input [31:0] old_value;
    input [31:0] new_value;
    input [31:0] mask;
    begin
      merge_bits = (old_value & ~mask) | (new_value & mask);
    end
  endfunction

  // Job register index: 0 to BW_REG_JOB_WORDS-1, or BW_REG_JOB_WORDS when unmapped.
  function [6:0] job_index;
    input [9:0] addr;
    begin
      job_index = BW_REG_JOB_WORDS[6:0];
      if (addr >= 10'h040 && addr <= 10'h049) job_index = addr[6:0] - 7'h40;
      else if (addr >= 10'h04C && addr <= 10'h056) job_index = addr[6:0] - 7'h4C + 7'd10;
      else if (addr >= 10'h058 && addr <= 10'h05D) job_index = addr[6:0] - 7'h58 + 7'd21;
      else if (addr >= 10'h060 && addr <= 10'h06F) job_index = addr[6:0] - 7'h60 + 7'd27;
      else if (addr >= 10'h080 && addr <= 10'h0BF && addr[3:0] < 4'd12)
        job_index = 7'd43 + {1'b0, addr[5:4], 2'b00} * 7'd3 + {3'b000, addr[3:0]};
    end
  endfunction

  function [31:0] job_mask;
    input integer index;
    begin
      case (index)
        0: job_mask = 32'h0000_0007;
        1: job_mask = 32'h01FF_01FF;
        2, 3: job_mask = 32'h0000_01FF;
        4, 7: job_mask = 32'h0000_0003;
        5: job_mask = 32'h0000_0007;
        6, 9: job_mask = 32'h0000_003F;
        8: job_mask = 32'h0000_00FF;
        21, 23, 25: job_mask = 32'hFFFF_FFC0;
        22, 24, 26: job_mask = 32'h0000_00FF;
        default: job_mask = 32'hFFFF_FFFF;
      endcase
    end
  endfunction

  function [31:0] job_reset;
    input integer index;
    begin
      case (index)
        0: job_reset = 32'd2;
        1: job_reset = 32'h0020_0020;
        2: job_reset = 32'd32;
        3: job_reset = 32'd16;
        4: job_reset = 32'd1;
        5: job_reset = 32'd2;
        6: job_reset = 32'd16;
        8: job_reset = 32'd64;
        9: job_reset = 32'd2;
        14: job_reset = 32'h3E4C_CCCD;
        15: job_reset = 32'h3DCC_CCCD;
        16: job_reset = 32'h4000_0000;
        17: job_reset = 32'h3F80_0000;
        18: job_reset = 32'h3F80_0000;
        19: job_reset = 32'h3580_0000;
        20: job_reset = 32'h3380_0000;
        default: job_reset = 32'd0;
      endcase
    end
  endfunction

  wire [6:0] access_job = job_index(word_addr);
  wire access_is_job = access_job != BW_REG_JOB_WORDS[6:0];
  wire access_is_perf = word_addr >= BW_REG_PERF && word_addr < BW_REG_PERF + BW_PERF_N;

  reg mapped;
  reg mapped_q;
  always @(*) begin
    case (word_addr)
      BW_REG_ID, BW_REG_VERSION, BW_REG_BUILD, BW_REG_CTRL, BW_REG_STATUS, BW_REG_FAULT_INDEX,
      BW_REG_IRQ_ENABLE, BW_REG_IRQ_STATUS, BW_REG_RING_BASE_LO, BW_REG_RING_BASE_HI,
      BW_REG_RING_SIZE, BW_REG_RING_HEAD, BW_REG_RING_TAIL:
      mapped = 1'b1;
      default: mapped = access_is_job | access_is_perf;
    endcase
  end

  assign apb_pready  = ready_q;
  assign apb_pslverr = access & ~mapped_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ready_q <= 1'b0;
    else ready_q <= 1'b1;
  end

  // CONTROL AND RING REGISTERS
  reg [31:0] ring_base_lo;
  reg [31:0] ring_base_hi;
  reg [31:0] ring_size_q;
  reg [31:0] ring_tail_q;
  reg [31:0] irq_enable;
  reg [31:0] irq_status;
  reg [31:0] status_sticky;
  reg [15:0] fault_index;
  reg job_busy;

  wire write_ctrl = write_access & (word_addr == BW_REG_CTRL);
  wire start_req = write_ctrl & apb_pstrb[0] & apb_pwdata[0] & ~job_busy;
  wire write_status = write_access & (word_addr == BW_REG_STATUS);
  wire write_irq_status = write_access & (word_addr == BW_REG_IRQ_STATUS);

  wire [31:0] status_set = {23'd0, cmd_fault ? cmd_fault_code : 5'd0, 2'b00, cmd_done, 1'b0};
  wire [31:0] irq_set = {30'd0, cmd_fault, cmd_done};
  wire [31:0] head_merged = merge_bits({16'd0, cmd_head}, apb_pwdata, byte_mask & 32'h0000_FFFF);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_base_lo <= 32'd0;
      ring_base_hi <= 32'd0;
      ring_size_q <= 32'h100;
      ring_tail_q <= 32'd0;
      irq_enable <= 32'd0;
      irq_status <= 32'd0;
      status_sticky <= 32'd0;
      fault_index <= 16'd0;
      job_busy <= 1'b0;
      ring_head_wr_valid <= 1'b0;
      ring_head_wr_data <= 16'd0;
      job_start <= 1'b0;
    end else begin
      job_start <= start_req;
      ring_head_wr_valid <= write_access & (word_addr == BW_REG_RING_HEAD) & ~job_busy;
      if (write_access & (word_addr == BW_REG_RING_HEAD)) ring_head_wr_data <= head_merged[15:0];

      if (write_access) begin
        case (word_addr)
          BW_REG_RING_BASE_LO:
          ring_base_lo <= merge_bits(ring_base_lo, apb_pwdata, byte_mask & 32'hFFFF_FE00);
          BW_REG_RING_BASE_HI:
          ring_base_hi <= merge_bits(ring_base_hi, apb_pwdata, byte_mask & 32'h0000_00FF);
          BW_REG_RING_SIZE:
          ring_size_q <= merge_bits(ring_size_q, apb_pwdata, byte_mask & 32'h0001_FFFF);
          BW_REG_RING_TAIL:
          ring_tail_q <= merge_bits(ring_tail_q, apb_pwdata, byte_mask & 32'h0000_FFFF);
          BW_REG_IRQ_ENABLE:
          irq_enable <= merge_bits(irq_enable, apb_pwdata, byte_mask & 32'h0000_0003);
          default: ;
        endcase
      end

      // Set wins over a clear in the same cycle so that no event is lost.
      status_sticky <= ((write_status ? status_sticky & ~write_bits : status_sticky) | status_set)
          & 32'h0000_01F2;
      irq_status <= ((write_irq_status ? irq_status & ~write_bits : irq_status) | irq_set)
          & 32'h0000_0003;
      if (cmd_fault) fault_index <= cmd_fault_index;

      // BUSY is kept here, not taken from the command processor, because that
      // leaves idle two edges after the START write and returns to idle one edge
      // before done or fault reaches the status bits.
      if (start_req) job_busy <= 1'b1;
      else if (cmd_done || cmd_fault) job_busy <= 1'b0;
    end
  end

  assign ring_base = {ring_base_hi[7:0], ring_base_lo[31:9], 9'd0};
  assign ring_size = ring_size_q[16:0];
  assign ring_tail = ring_tail_q[15:0];
  assign irq = |(irq_status[1:0] & irq_enable[1:0]);

  // JOB REGISTERS
  reg [31:0] job_word[0:BW_REG_JOB_WORDS-1];

  genvar gi;
  generate
    for (gi = 0; gi < BW_REG_JOB_WORDS; gi = gi + 1) begin : g_job_word
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) job_word[gi] <= job_reset(gi);
        else if (write_access && access_job == gi)
          job_word[gi] <= merge_bits(job_word[gi], apb_pwdata, byte_mask & job_mask(gi));
      end
    end
  endgenerate

  // Pack the live registers in the shadow layout.
  wire [BW_JOB_W-1:0] job_live;
  assign job_live[BW_JOB_VIEWS+:BW_JOB_VIEWS_W] = job_word[0][2:0];
  assign job_live[BW_JOB_MAP_W+:BW_JOB_MAP_W_W] = job_word[1][8:0];
  assign job_live[BW_JOB_MAP_H+:BW_JOB_MAP_H_W] = job_word[1][24:16];
  assign job_live[BW_JOB_CHANNELS+:BW_JOB_CHANNELS_W] = job_word[2][8:0];
  assign job_live[BW_JOB_HYPS+:BW_JOB_HYPS_W] = job_word[3][8:0];
  assign job_live[BW_JOB_LOG2R+:BW_JOB_LOG2R_W] = job_word[4][1:0];
  assign job_live[BW_JOB_LOG2T+:BW_JOB_LOG2T_W] = job_word[5][2:0];
  assign job_live[BW_JOB_SIG_K+:BW_JOB_SIG_K_W] = job_word[6][5:0];
  assign job_live[BW_JOB_SH_DEG+:BW_JOB_SH_DEG_W] = job_word[7][1:0];
  assign job_live[BW_JOB_LAG+:BW_JOB_LAG_W] = job_word[8][7:0];
  assign job_live[BW_JOB_HAM_THRESH+:BW_JOB_HAM_THRESH_W] = job_word[9][5:0];
  assign job_live[BW_JOB_INVD_BASE+:32] = job_word[10];
  assign job_live[BW_JOB_INVD_STEP+:32] = job_word[11];
  assign job_live[BW_JOB_INVD_SCALE+:32] = job_word[12];
  assign job_live[BW_JOB_INVD_OFFSET+:32] = job_word[13];
  assign job_live[BW_JOB_TAU_F+:32] = job_word[14];
  assign job_live[BW_JOB_TAU_D+:32] = job_word[15];
  assign job_live[BW_JOB_BETA_X+:32] = job_word[16];
  assign job_live[BW_JOB_BETA_F+:32] = job_word[17];
  assign job_live[BW_JOB_BETA_D+:32] = job_word[18];
  assign job_live[BW_JOB_EPSILON+:32] = job_word[19];
  assign job_live[BW_JOB_QUAT_THRESH+:32] = job_word[20];
  assign job_live[BW_JOB_REC_BASE+:BW_JOB_REC_BASE_W] = {job_word[22][7:0], job_word[21]};
  assign job_live[BW_JOB_TILE_TAB_BASE+:BW_JOB_TILE_TAB_BASE_W] = {job_word[24][7:0], job_word[23]};
  assign job_live[BW_JOB_PIX_TAB_BASE+:BW_JOB_PIX_TAB_BASE_W] = {job_word[26][7:0], job_word[25]};
  assign job_live[BW_JOB_REF_INV_FX+:32] = job_word[27];
  assign job_live[BW_JOB_REF_INV_FY+:32] = job_word[28];
  assign job_live[BW_JOB_REF_CX+:32] = job_word[29];
  assign job_live[BW_JOB_REF_CY+:32] = job_word[30];

  generate
    for (gi = 0; gi < 9; gi = gi + 1) begin : g_ref_rot
      assign job_live[BW_JOB_REF_ROT+32*gi+:32] = job_word[31+gi];
    end
    for (gi = 0; gi < 3; gi = gi + 1) begin : g_ref_trans
      assign job_live[BW_JOB_REF_TRANS+32*gi+:32] = job_word[40+gi];
    end
    for (gi = 0; gi < 36; gi = gi + 1) begin : g_homo_m
      assign job_live[BW_JOB_HOMO_M+32*gi+:32] = job_word[43+12*(gi/9)+(gi%9)];
    end
    for (gi = 0; gi < 12; gi = gi + 1) begin : g_homo_b
      assign job_live[BW_JOB_HOMO_B+32*gi+:32] = job_word[52+12*(gi/3)+(gi%3)];
    end
  endgenerate

  // SHADOW BANK
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) job_cfg <= {BW_JOB_W{1'b0}};
    else if (start_req) job_cfg <= job_live;
  end

  // PERFORMANCE COUNTERS
  reg [31:0] perf_count[0:BW_PERF_N-1];

  generate
    for (gi = 0; gi < BW_PERF_N; gi = gi + 1) begin : g_perf
      wire [ 1:0] increment = (gi == BW_PERF_CYCLES) ? 2'd1 : perf_inc[2*gi+:2];
      wire [32:0] sum = {1'b0, perf_count[gi]} + {31'd0, increment};
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) perf_count[gi] <= 32'd0;
        else if (start_req) perf_count[gi] <= 32'd0;
        else if (job_busy) perf_count[gi] <= sum[32] ? 32'hFFFF_FFFF : sum[31:0];
      end
    end
  endgenerate

  // READ DATA
  reg [31:0] read_value;
  wire [31:0] build_word = {
    8'd0, GGU_PIPES[7:0], MX_DIM[7:0], 5'd0, BW_HAS_SH23[0], BW_HAS_SAES[0], BW_HAS_DCACHE[0]
  };

  wire [9:0] perf_offset = word_addr - BW_REG_PERF;
  wire [3:0] perf_index = perf_offset[3:0];

  integer ri;
  always @(*) begin
    read_value = 32'd0;
    case (word_addr)
      BW_REG_ID: read_value = BW_REG_ID_VALUE;
      BW_REG_VERSION: read_value = BW_REG_VERSION_VALUE;
      BW_REG_BUILD: read_value = build_word;
      BW_REG_STATUS: read_value = status_sticky | {31'd0, job_busy};
      BW_REG_FAULT_INDEX: read_value = {16'd0, fault_index};
      BW_REG_IRQ_ENABLE: read_value = irq_enable;
      BW_REG_IRQ_STATUS: read_value = irq_status;
      BW_REG_RING_BASE_LO: read_value = ring_base_lo;
      BW_REG_RING_BASE_HI: read_value = ring_base_hi;
      BW_REG_RING_SIZE: read_value = ring_size_q;
      BW_REG_RING_HEAD: read_value = {16'd0, cmd_head};
      BW_REG_RING_TAIL: read_value = ring_tail_q;
      default: begin
        for (ri = 0; ri < BW_REG_JOB_WORDS; ri = ri + 1)
        if (access_is_job && access_job == ri[6:0]) read_value = job_word[ri];
        for (ri = 0; ri < BW_PERF_N; ri = ri + 1)
        if (access_is_perf && perf_index == ri[3:0]) read_value = perf_count[ri];
      end
    endcase
  end

  // The read data and the decode error are taken in the setup phase, so no
  // path runs from the address port to the data port within a cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_prdata <= 32'd0;
      mapped_q   <= 1'b0;
    end else if (apb_psel && !apb_penable) begin
      apb_prdata <= read_value;
      mapped_q   <= mapped;
    end
  end

  // PROTECTION, BYTE ADDRESS AND COMMAND BUSY UNUSED
  wire unused_ok = &{
    1'b0, cmd_busy, apb_pprot, apb_paddr[1:0], perf_offset[9:4], head_merged[31:16]
  };

endmodule
