// Command processor: ring fetch, decode, scoreboard, issue and job control.
module bw_cmd (
    clk,
    rst_n,
    job_cfg,
    job_start,
    ring_base,
    ring_size,
    ring_tail,
    ring_head_wr_valid,
    ring_head_wr_data,
    busy,
    head,
    done,
    fault,
    fault_code,
    fault_index,
    fetch_req_valid,
    fetch_req_ready,
    fetch_req_addr,
    fetch_req_beats,
    fetch_rsp_valid,
    fetch_rsp_ready,
    fetch_rsp_data,
    fetch_rsp_resp,
    fetch_rsp_last,
    op_desc,
    op_tag,
    op_skip,
    op_seq,
    op_valid,
    op_ready,
    ret_valid,
    ret_tag,
    ret_fault,
    unit_idle,
    abort,
    frame_start,
    wnote_valid,
    wnote_spm_base,
    wnote_spm_len,
    wnote_dram_base,
    wnote_dram_bytes,
    tile_path,
    wring_full,
    wring_open,
    wring_rel,
    perf_retired,
    perf_stall
);

  `include "bw_defs.vh"
  `include "bw_job.vh"
  `include "bw_cmd.vh"

  localparam NU = BW_CMD_UNITS;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_CHECK = 3'd1;
  localparam [2:0] ST_RUN = 3'd2;
  localparam [2:0] ST_FINISH = 3'd3;
  localparam [2:0] ST_ABORT = 3'd4;
  localparam [2:0] ST_REPORT = 3'd5;

  input wire clk;
  input wire rst_n;

  // JOB AND RING
  input wire [BW_JOB_W-1:0] job_cfg;
  input wire job_start;
  input wire [39:0] ring_base;
  input wire [16:0] ring_size;
  input wire [15:0] ring_tail;
  input wire ring_head_wr_valid;
  input wire [15:0] ring_head_wr_data;

  // STATUS
  output wire busy;
  output reg [15:0] head;
  output reg done;
  output reg fault;
  output reg [4:0] fault_code;
  output reg [15:0] fault_index;

  // FETCH STREAM
  output wire fetch_req_valid;
  input wire fetch_req_ready;
  output wire [39:0] fetch_req_addr;
  output wire [4:0] fetch_req_beats;
  input wire fetch_rsp_valid;
  output wire fetch_rsp_ready;
  input wire [255:0] fetch_rsp_data;
  input wire [1:0] fetch_rsp_resp;
  input wire fetch_rsp_last;

  // ISSUE AND RETIRE
  output wire [BW_DESC_W-1:0] op_desc;
  output wire [BW_TAG_W-1:0] op_tag;
  output wire op_skip;
  output wire [BW_SEQ_W-1:0] op_seq;
  output wire [NU-1:0] op_valid;
  input wire [NU-1:0] op_ready;
  input wire [NU-1:0] ret_valid;
  input wire [NU*BW_TAG_W-1:0] ret_tag;
  input wire [NU*BW_FAULT_W-1:0] ret_fault;
  input wire [NU-1:0] unit_idle;
  // The port name is fixed by the top level.
  /* verilator lint_off SYMRSVDWORD */
  output reg abort;
  /* verilator lint_on SYMRSVDWORD */
  output reg frame_start;

  // WRITE NOTICE
  output wire wnote_valid;
  output wire [12:0] wnote_spm_base;
  output wire [12:0] wnote_spm_len;
  output wire [39:0] wnote_dram_base;
  output wire [31:0] wnote_dram_bytes;

  input wire [1:0] tile_path;
  output wire [BW_CMD_RSLOTS-1:0] wring_full;  // weight ring slots
  output wire wring_open;
  input wire [BW_CMD_RSLOTS-1:0] wring_rel;
  output wire perf_retired;
  output wire perf_stall;

  // JOB PARAMETER CHECK
  wire [2:0] views = job_cfg[BW_JOB_VIEWS+:BW_JOB_VIEWS_W];
  wire [8:0] map_w = job_cfg[BW_JOB_MAP_W+:BW_JOB_MAP_W_W];
  wire [8:0] map_h = job_cfg[BW_JOB_MAP_H+:BW_JOB_MAP_H_W];
  wire [8:0] channels = job_cfg[BW_JOB_CHANNELS+:BW_JOB_CHANNELS_W];
  wire [8:0] hyps = job_cfg[BW_JOB_HYPS+:BW_JOB_HYPS_W];
  wire [1:0] log2r = job_cfg[BW_JOB_LOG2R+:BW_JOB_LOG2R_W];
  wire [2:0] log2t = job_cfg[BW_JOB_LOG2T+:BW_JOB_LOG2T_W];
  wire [5:0] sig_k = job_cfg[BW_JOB_SIG_K+:BW_JOB_SIG_K_W];
  wire [1:0] sh_deg = job_cfg[BW_JOB_SH_DEG+:BW_JOB_SH_DEG_W];
  wire [7:0] lag = job_cfg[BW_JOB_LAG+:BW_JOB_LAG_W];

  wire params_ok = (views >= 3'd2) && (views <= 3'd4) &&
      (map_w >= 9'd1) && (map_w <= 9'd256) && (map_h >= 9'd1) && (map_h <= 9'd256) &&
      (channels >= 9'd32) && (channels <= 9'd256) && (channels[4:0] == 5'd0) &&
      (hyps >= 9'd16) && (hyps <= 9'd256) && (hyps[3:0] == 4'd0) &&
      (log2r >= 2'd1) && (log2t >= 3'd2) && (log2t <= 3'd5) &&
      (sig_k >= 6'd8) && (sig_k <= 6'd32) &&
      ((BW_HAS_SH23 != 0) || (sh_deg <= 2'd1)) &&
      (lag >= 8'd1) && (lag <= 8'd128);

  // CONTROL
  reg [2:0] state;
  reg [1:0] abort_age;
  wire fetch_idle;
  wire dec_stopped;
  wire issue_fence_end;
  wire issue_fence_frame;
  wire [15:0] issue_fence_index;
  wire issue_fault_known;
  wire [4:0] issue_fault_code;
  wire [15:0] issue_fault_index;
  wire issue_empty;
  wire [2:0] issue_retired;
  wire set_done;
  reg [5:0] retire_backlog;

  wire start = job_start & (state == ST_IDLE);
  wire run = state == ST_RUN;
  wire drain_done = fetch_idle & (retire_backlog == 6'd0);
  wire abort_done = (abort_age == 2'd3) & (&unit_idle) & drain_done;
  wire clear = start | (state == ST_ABORT && abort_done);
  wire flush = (state == ST_FINISH) | (state == ST_ABORT);

  wire decode_ready;
  wire entry_ready;
  wire entry_valid;
  wire [15:0] entry_index;
  wire [16:0] entry_next = {1'b0, entry_index} + 17'd1;
  wire [16:0] fence_next = {1'b0, issue_fence_index} + 17'd1;

  assign busy = state != ST_IDLE;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      abort <= 1'b0;
      abort_age <= 2'd0;
      done <= 1'b0;
      fault <= 1'b0;
      fault_code <= 5'd0;
      fault_index <= 16'd0;
      frame_start <= 1'b0;
      head <= 16'd0;
    end else begin
      done <= 1'b0;
      fault <= 1'b0;
      frame_start <= issue_fence_frame;
      case (state)
        ST_IDLE: begin
          if (start) state <= ST_CHECK;
          else if (ring_head_wr_valid) head <= ring_head_wr_data;
        end
        ST_CHECK: begin
          if (params_ok) begin
            state <= ST_RUN;
          end else begin
            fault_code <= 5'd1 << BW_FAULT_ILLEGAL;
            fault_index <= head;
            state <= ST_REPORT;
          end
        end
        ST_RUN: begin
          if (entry_valid && entry_ready)
            head <= (entry_next == ring_size) ? 16'd0 : entry_next[15:0];
          if (issue_fault_known) begin
            state <= ST_ABORT;
            abort <= 1'b1;
            abort_age <= 2'd0;
          end else if (issue_fence_end) begin
            state <= ST_FINISH;
            head  <= (fence_next == ring_size) ? 16'd0 : fence_next[15:0];
          end
        end
        ST_FINISH: begin
          if (drain_done) begin
            done  <= 1'b1;
            state <= ST_IDLE;
          end
        end
        ST_ABORT: begin
          if (abort_age != 2'd3) abort_age <= abort_age + 2'd1;
          if (abort_done) begin
            abort <= 1'b0;
            frame_start <= 1'b1;
            fault_code <= issue_fault_code;
            fault_index <= issue_fault_index;
            head <= issue_fault_index;
            state <= ST_REPORT;
          end
        end
        default: begin
          fault <= 1'b1;
          state <= ST_IDLE;
        end
      endcase
    end
  end

  // Retire events reach the counter one a cycle, so the job end waits for the backlog.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) retire_backlog <= 6'd0;
    else if (start) retire_backlog <= 6'd0;
    else
      retire_backlog <= retire_backlog + {3'd0, issue_retired} + {5'd0, set_done} -
          {5'd0, perf_retired};
  end

  assign perf_retired = retire_backlog != 6'd0;

  // FETCH
  wire [BW_INSTR_W-1:0] entry_instr;
  wire [1:0] entry_resp;

  assign entry_ready = decode_ready & run;

  bw_cmd_fetch u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .run(run & ~dec_stopped),
      .drain(flush | dec_stopped),
      .ring_base(ring_base),
      .ring_size(ring_size),
      .ring_tail(ring_tail),
      .head(head),
      .fetch_req_valid(fetch_req_valid),
      .fetch_req_ready(fetch_req_ready),
      .fetch_req_addr(fetch_req_addr),
      .fetch_req_beats(fetch_req_beats),
      .fetch_rsp_valid(fetch_rsp_valid),
      .fetch_rsp_ready(fetch_rsp_ready),
      .fetch_rsp_data(fetch_rsp_data),
      .fetch_rsp_resp(fetch_rsp_resp),
      .fetch_rsp_last(fetch_rsp_last),
      .out_valid(entry_valid),
      .out_ready(entry_ready),
      .out_instr(entry_instr),
      .out_resp(entry_resp),
      .out_index(entry_index),
      .idle(fetch_idle)
  );

  // DECODE
  wire push_valid;
  wire push_ready;
  wire [BW_DOP_W-1:0] push_data;

  bw_cmd_decode u_decode (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .flush(flush),
      .lag(lag),
      .in_valid(entry_valid & run),
      .in_ready(decode_ready),
      .in_instr(entry_instr),
      .in_resp(entry_resp),
      .in_index(entry_index),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data(push_data),
      .set_done(set_done),
      .stopped(dec_stopped)
  );

  // ISSUE
  bw_cmd_issue u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .run(run),
      .abort(abort),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data(push_data),
      .op_valid(op_valid),
      .op_ready(op_ready),
      .op_desc(op_desc),
      .op_tag(op_tag),
      .op_skip(op_skip),
      .op_seq(op_seq),
      .ret_valid(ret_valid),
      .ret_tag(ret_tag),
      .ret_fault(ret_fault),
      .tile_path(tile_path),
      .wring_full(wring_full),
      .wring_open(wring_open),
      .wring_rel(wring_rel),
      .wnote_valid(wnote_valid),
      .wnote_spm_base(wnote_spm_base),
      .wnote_spm_len(wnote_spm_len),
      .wnote_dram_base(wnote_dram_base),
      .wnote_dram_bytes(wnote_dram_bytes),
      .fence_end(issue_fence_end),
      .fence_frame(issue_fence_frame),
      .fence_index(issue_fence_index),
      .fault_known(issue_fault_known),
      .fault_code(issue_fault_code),
      .fault_index(issue_fault_index),
      .empty(issue_empty),
      .retired(issue_retired),
      .stall(perf_stall)
  );

  // Only the fields checked at job start are read here.
  wire unused_ok = &{1'b0, issue_empty, fence_next[16], entry_next[16], job_cfg[BW_JOB_W-1:BW_JOB_HAM_THRESH]};

endmodule
