// Four scratchpad lanes, one per feature bank group: tap reads, reference reads and result writes.
module bw_smp_lanes #(
    parameter ENTRY_W = 137,
    parameter INFO_W  = 97
) (
    input                clk,
    input                rst_n,
    input                abort,
    input  [       12:0] rb_base,
    // tap queue head
    input                tap_valid,
    output               tap_ready,
    input  [ENTRY_W-1:0] tap_entry,
    output [       27:0] query_slot,
    input  [        3:0] query_pending,
    output [        3:0] release_valid,
    output [       27:0] release_slot,
    output               info_valid,
    input                info_ready,
    output [ INFO_W-1:0] info_data,
    // reference reads, answered in issue order
    input                ctl_rd_valid,
    output               ctl_rd_ready,
    input  [       12:0] ctl_rd_addr,
    output               ctl_rsp_valid,
    output [      511:0] ctl_rsp_data,
    // result writes
    input                wr_valid,
    output               wr_ready,
    input  [       12:0] wr_addr,
    input  [      511:0] wr_data,
    input                wr_bank,
    output [        1:0] write_busy,     // writes of each operation bank not yet taken
    // returned tap words
    output [        3:0] ret_valid,
    output [     2047:0] ret_data,
    input  [        3:0] ret_pop,
    // scratchpad
    output [        3:0] spm_req_valid,
    input  [        3:0] spm_req_ready,
    output [        3:0] spm_req_write,
    output [       51:0] spm_req_addr,
    output [     2047:0] spm_req_wdata,
    output [      255:0] spm_req_wstrb,
    // verilator lint_off UNUSEDSIGNAL
    // Responses are tracked by the request delay line. The checker compares it with rsp_valid.
    input  [        3:0] spm_rsp_valid,
    // verilator lint_on UNUSEDSIGNAL
    input  [     2047:0] spm_rsp_data,
    output               busy
);
  `include "bw_defs.vh"
  `include "bw_smp.vh"

  localparam RET_DEPTH = 8;
  localparam WRITE_DEPTH = 4;

  // ENTRY FIELDS
  wire [ 3:0] tap_use = tap_entry[3:0];
  wire [27:0] tap_slot = tap_entry[31:4];
  wire [ 3:0] tap_share = tap_entry[35:32];
  wire [11:0] tap_offset = tap_entry[47:36];
  wire [ 3:0] tap_read = tap_use & ~tap_share;
  wire [51:0] tap_addr;
  assign query_slot = tap_slot;
  assign info_data  = {tap_share, tap_entry[ENTRY_W-1:48], tap_use};

  wire [1:0] wr_group = wr_addr[BW_SMP_GROUP_LSB+:2];
  wire [1:0] ctl_group = ctl_rd_addr[BW_SMP_GROUP_LSB+:2];

  reg [3:0] tap_done;
  wire [3:0] lane_free;
  wire [3:0] grant_write;
  wire [3:0] grant_ctl;
  wire [3:0] grant_tap;
  wire [3:0] ctl_waiting;
  wire [3:0] accept;
  wire [3:0] credit;
  wire [3:0] fifo_nonempty;
  wire [3:0] delay_busy;
  wire [3:0] ctl_arrive;
  wire [3:0] tap_wants;
  wire [1:0] lane_writes[0:3];

  wire entry_complete = ((tap_done | grant_tap | ~tap_read) == 4'hF);
  assign tap_ready  = tap_valid & entry_complete & info_ready & ~abort;
  assign info_valid = tap_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tap_done <= 4'd0;
    else if (abort | tap_ready) tap_done <= 4'd0;
    else tap_done <= tap_done | grant_tap;
  end

  // Each lane buffers its own result writes, so that a write waits only for its own lane.
  wire [3:0] write_room;
  wire [3:0] write_held;
  assign wr_ready = wr_valid & write_room[wr_group];
  assign ctl_rd_ready = ctl_rd_valid & lane_free[ctl_group] & (ctl_waiting == 4'd0);

  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_lane
      // REQUEST REGISTER
      reg rq_valid;
      reg rq_write;
      reg rq_ctl;
      reg [12:0] rq_addr;
      reg [511:0] rq_wdata;
      reg [6:0] rq_slot;
      reg rq_bank;

      // RETURN QUEUE
      reg [511:0] ret_word[0:RET_DEPTH-1];
      reg [2:0] ret_wr;
      reg [2:0] ret_rd;
      reg [3:0] ret_count;
      reg [3:0] reserved;
      reg [BW_SPM_RD_LAT-1:0] delay_read;
      reg [BW_SPM_RD_LAT-1:0] delay_ctl;

      assign tap_addr[13*g+:13] = rb_base + {1'b0, tap_slot[7*g+:7], g[1:0], tap_offset[3*g+:3]};
      assign lane_free[g] = ~rq_valid | spm_req_ready[g];
      assign tap_wants[g] = tap_valid & tap_read[g] & ~tap_done[g] & ~query_pending[g] & credit[g] & ~abort;
      // WRITE BUFFER
      // A buffered write yields to the head tap until the buffer is full.
      reg [511:0] wb_data[0:WRITE_DEPTH-1];
      reg [12:0] wb_addr[0:WRITE_DEPTH-1];
      reg wb_bank[0:WRITE_DEPTH-1];
      reg [2:0] wb_held[0:1];
      reg [1:0] wb_wr;
      reg [1:0] wb_rd;
      reg [2:0] wb_count;
      wire wb_push = wr_valid & wr_ready & (wr_group == g);
      wire wb_full = wb_count == WRITE_DEPTH;
      assign write_room[g] = ~wb_full;
      assign write_held[g] = wb_count != 3'd0;

      assign grant_ctl[g] = ctl_rd_ready & (ctl_group == g);
      assign grant_write[g] = lane_free[g] & write_held[g] & ~grant_ctl[g] & (~tap_wants[g] | wb_full);
      assign credit[g] = ({1'b0, reserved} + {1'b0, ret_count}) < RET_DEPTH;
      assign grant_tap[g] = lane_free[g] & ~grant_write[g] & ~grant_ctl[g] & tap_wants[g];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wb_wr <= 2'd0;
          wb_rd <= 2'd0;
          wb_count <= 3'd0;
        end else if (abort) begin
          wb_wr <= 2'd0;
          wb_rd <= 2'd0;
          wb_count <= 3'd0;
        end else begin
          if (wb_push) wb_wr <= wb_wr + 2'd1;
          if (grant_write[g]) wb_rd <= wb_rd + 2'd1;
          wb_count <= wb_count + {2'd0, wb_push} - {2'd0, grant_write[g]};
        end
      end

      always @(posedge clk) begin
        if (wb_push) begin
          wb_data[wb_wr] <= wr_data;
          wb_addr[wb_wr] <= wr_addr;
          wb_bank[wb_wr] <= wr_bank;
        end
      end

      // Writes of each bank until the scratchpad takes them.
      wire write_taken = accept[g] & rq_write;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wb_held[0] <= 3'd0;
          wb_held[1] <= 3'd0;
        end else if (abort) begin
          wb_held[0] <= 3'd0;
          wb_held[1] <= 3'd0;
        end else begin
          wb_held[0] <= wb_held[0] + {2'd0, wb_push & ~wr_bank} - {2'd0, write_taken & ~rq_bank};
          wb_held[1] <= wb_held[1] + {2'd0, wb_push & wr_bank} - {2'd0, write_taken & rq_bank};
        end
      end
      assign lane_writes[g] = {wb_held[1] != 3'd0, wb_held[0] != 3'd0};
      assign accept[g] = rq_valid & spm_req_ready[g];
      assign ctl_waiting[g] = rq_valid & rq_ctl;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) rq_valid <= 1'b0;
        else if (grant_write[g] | grant_ctl[g] | grant_tap[g]) rq_valid <= 1'b1;
        else if (accept[g]) rq_valid <= 1'b0;
      end

      always @(posedge clk) begin
        if (grant_write[g]) begin
          rq_write <= 1'b1;
          rq_ctl   <= 1'b0;
          rq_addr  <= wb_addr[wb_rd];
          rq_wdata <= wb_data[wb_rd];
          rq_bank  <= wb_bank[wb_rd];
        end else if (grant_ctl[g]) begin
          rq_write <= 1'b0;
          rq_ctl   <= 1'b1;
          rq_addr  <= ctl_rd_addr;
        end else if (grant_tap[g]) begin
          rq_write <= 1'b0;
          rq_ctl   <= 1'b0;
          rq_addr  <= tap_addr[13*g+:13];
          rq_slot  <= tap_slot[7*g+:7];
        end
      end

      assign release_valid[g] = accept[g] & ~rq_write & ~rq_ctl;
      assign release_slot[7*g+:7] = rq_slot;

      // RESPONSE ALIGNMENT
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          delay_read <= {BW_SPM_RD_LAT{1'b0}};
          delay_ctl  <= {BW_SPM_RD_LAT{1'b0}};
        end else begin
          delay_read <= {delay_read[BW_SPM_RD_LAT-2:0], accept[g] & ~rq_write};
          delay_ctl  <= {delay_ctl[BW_SPM_RD_LAT-2:0], accept[g] & rq_ctl};
        end
      end

      wire arrive = delay_read[BW_SPM_RD_LAT-1];
      wire arrive_tap = arrive & ~delay_ctl[BW_SPM_RD_LAT-1];
      assign ctl_arrive[g] = arrive & delay_ctl[BW_SPM_RD_LAT-1];
      wire pop = ret_pop[g] | (abort & (ret_count != 4'd0));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ret_wr <= 3'd0;
          ret_rd <= 3'd0;
          ret_count <= 4'd0;
          reserved <= 4'd0;
        end else begin
          if (arrive_tap) ret_wr <= ret_wr + 3'd1;
          if (pop) ret_rd <= ret_rd + 3'd1;
          ret_count <= ret_count + {3'd0, arrive_tap} - {3'd0, pop};
          reserved  <= reserved + {3'd0, grant_tap[g]} - {3'd0, arrive_tap};
        end
      end

      always @(posedge clk) begin
        if (arrive_tap) ret_word[ret_wr] <= spm_rsp_data[512*g+:512];
      end

      assign ret_valid[g] = ret_count != 4'd0;
      assign ret_data[512*g+:512] = ret_word[ret_rd];
      assign fifo_nonempty[g] = ret_count != 4'd0;
      assign delay_busy[g] = (delay_read != {BW_SPM_RD_LAT{1'b0}}) | rq_valid | write_held[g];

      assign spm_req_valid[g] = rq_valid;
      assign spm_req_write[g] = rq_write;
      assign spm_req_addr[13*g+:13] = rq_addr;
      assign spm_req_wdata[512*g+:512] = rq_wdata;
      assign spm_req_wstrb[64*g+:64] = {64{rq_write}};
    end
  endgenerate

  // REFERENCE RESPONSES
  assign ctl_rsp_valid = ctl_arrive != 4'd0;
  assign ctl_rsp_data = ctl_arrive[1] ? spm_rsp_data[1023:512] :
      ctl_arrive[2] ? spm_rsp_data[1535:1024] :
      ctl_arrive[3] ? spm_rsp_data[2047:1536] : spm_rsp_data[511:0];

  assign busy = (delay_busy != 4'd0) | (fifo_nonempty != 4'd0);
  assign write_busy = lane_writes[0] | lane_writes[1] | lane_writes[2] | lane_writes[3];

endmodule
