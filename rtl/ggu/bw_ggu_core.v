// Gaussian conversion pipelines behind a two-wide dispatcher and collector.
module bw_ggu_core #(
    parameter PIPES    = 32,
    parameter HAS_SH23 = 1
) (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          flush,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [2585:0] job_cfg,    // only the camera, threshold and degree fields
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [   1:0] in_valid,   // lane 0 is the older item
    output wire          in_ready,
    input  wire [2181:0] in_item,    // two x {row, pix, depth, y, x}
    output wire [   1:0] out_valid,  // lane 0 is the older result
    input  wire          out_ready,
    output wire [2175:0] out_rec,
    output wire [2879:0] out_sh,     // FP32 SH 3 to 47 of each result
    output wire [  33:0] out_pix,
    output wire [   1:0] out_fault,
    output wire          busy
);

  // Only some of the shared definitions are used here.
  `include "bw_job.vh"

  localparam integer PAIR_TOTAL = PIPES / 2;
  localparam [4:0] PAIRS = PAIR_TOTAL[4:0];
  localparam ITEM_W = 1091;

  // JOB CONSTANTS
  wire [ 31:0] cfg_inv_fx = job_cfg[BW_JOB_REF_INV_FX+:32];
  wire [ 31:0] cfg_inv_fy = job_cfg[BW_JOB_REF_INV_FY+:32];
  wire [ 31:0] cfg_cx = job_cfg[BW_JOB_REF_CX+:32];
  wire [ 31:0] cfg_cy = job_cfg[BW_JOB_REF_CY+:32];
  wire [287:0] cfg_rot = job_cfg[BW_JOB_REF_ROT+:288];
  wire [ 95:0] cfg_trans = job_cfg[BW_JOB_REF_TRANS+:96];
  wire [ 64:0] cx_e;
  wire [ 64:0] cy_e;
  wire [194:0] trans_e;
  wire [368:0] view_q;
  wire [ 15:0] camera_nonfinite;

  bw_ggu_to_e u_cx (
      .sign   (~cfg_cx[31]),
      .man    ({(cfg_cx[30:23] != 8'd0), cfg_cx[22:0]}),
      .lsb_exp($signed({8'd0, (cfg_cx[30:23] == 8'd0) ? 8'd1 : cfg_cx[30:23]}) - 16'sd150),
      .y      (cx_e)
  );

  bw_ggu_to_e u_cy (
      .sign   (~cfg_cy[31]),
      .man    ({(cfg_cy[30:23] != 8'd0), cfg_cy[22:0]}),
      .lsb_exp($signed({8'd0, (cfg_cy[30:23] == 8'd0) ? 8'd1 : cfg_cy[30:23]}) - 16'sd150),
      .y      (cy_e)
  );

  genvar k;
  generate
    for (k = 0; k < 3; k = k + 1) begin : g_trans
      wire [31:0] t = cfg_trans[32*k+:32];

      bw_ggu_to_e u_trans (
          .sign   (t[31]),
          .man    ({(t[30:23] != 8'd0), t[22:0]}),
          .lsb_exp($signed({8'd0, (t[30:23] == 8'd0) ? 8'd1 : t[30:23]}) - 16'sd150),
          .y      (trans_e[65*k+:65])
      );

      assign camera_nonfinite[13+k] = (t[30:23] == 8'hFF);
    end
    for (k = 0; k < 9; k = k + 1) begin : g_view
      bw_ggu_f32_fix #(
          .FRAC(39)
      ) u_view (
          .a(cfg_rot[32*k+:32]),
          .y(view_q[41*k+:41])
      );

      assign camera_nonfinite[4+k] = (cfg_rot[32*k+30-:8] == 8'hFF);
    end
  endgenerate

  assign camera_nonfinite[0] = (cfg_inv_fx[30:23] == 8'hFF);
  assign camera_nonfinite[1] = (cfg_inv_fy[30:23] == 8'hFF);
  assign camera_nonfinite[2] = (cfg_cx[30:23] == 8'hFF);
  assign camera_nonfinite[3] = (cfg_cy[30:23] == 8'hFF);

  reg [ 31:0] inv_fx;
  reg [ 31:0] inv_fy;
  reg [ 64:0] neg_cx;
  reg [ 64:0] neg_cy;
  reg [287:0] rot;
  reg [194:0] trans;
  reg         cam_nan;
  reg [368:0] view;
  reg [ 31:0] thresh;
  reg [  1:0] degree;

  // job_cfg holds for the whole job, so one register stage is enough
  always @(posedge clk) begin
    inv_fx  <= cfg_inv_fx;
    inv_fy  <= cfg_inv_fy;
    neg_cx  <= cx_e;
    neg_cy  <= cy_e;
    rot     <= cfg_rot;
    trans   <= trans_e;
    cam_nan <= |camera_nonfinite;
    view    <= view_q;
    thresh  <= job_cfg[BW_JOB_QUAT_THRESH+:32];
    degree  <= job_cfg[BW_JOB_SH_DEG+:2];
  end

  // PHASE AND STALL
  reg  [3:0] phase;
  wire       en = !(|out_valid && !out_ready);
  wire [3:0] accept_pair = phase + 4'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) phase <= 4'd0;
    else if (en) phase <= phase + 4'd1;
  end

  assign in_ready = en && ({1'b0, accept_pair} < PAIRS);

  // PIPELINES
  wire [PIPES-1:0] pipe_valid;
  wire [PIPES-1:0] pipe_fault;
  wire [PIPES-1:0] pipe_busy;
  wire [1088*PIPES-1:0] pipe_rec;
  wire [1440*PIPES-1:0] pipe_sh;
  wire [17*PIPES-1:0] pipe_pix;

  genvar p;
  generate
    for (p = 0; p < PIPES; p = p + 1) begin : g_pipe
      localparam integer PAIR_INDEX = p / 2;
      localparam [3:0] PAIR = PAIR_INDEX[3:0];
      localparam LANE = p % 2;
      localparam [3:0] PHASE_RESET = 4'd0 - PAIR;
      reg [3:0] local_phase;

      // Each pipeline keeps its own copy of the phase, because one counter
      // driving all of them missed the clock on its fan-out
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) local_phase <= PHASE_RESET;
        else if (en) local_phase <= local_phase + 4'd1;
      end

      bw_ggu_pipe #(
          .HAS_SH23(HAS_SH23)
      ) u_pipe (
          .clk      (clk),
          .rst_n    (rst_n),
          .en       (en),
          .flush    (flush),
          .phase    (local_phase),
          .in_valid (in_valid[LANE] && in_ready && (accept_pair == PAIR)),
          .in_item  (in_item[ITEM_W*LANE+:ITEM_W]),
          .inv_fx   (inv_fx),
          .inv_fy   (inv_fy),
          .neg_cx   (neg_cx),
          .neg_cy   (neg_cy),
          .rot      (rot),
          .trans    (trans),
          .cam_nan  (cam_nan),
          .view     (view),
          .thresh   (thresh),
          .degree   (degree),
          .out_valid(pipe_valid[p]),
          .out_rec  (pipe_rec[1088*p+:1088]),
          .out_sh   (pipe_sh[1440*p+:1440]),
          .out_pix  (pipe_pix[17*p+:17]),
          .out_fault(pipe_fault[p]),
          .busy     (pipe_busy[p])
      );
    end
  endgenerate

  // COLLECTOR
  wire present = ({1'b0, phase} < PAIRS);
  wire [4:0] even = present ? {phase, 1'b0} : 5'd0;

  assign out_valid = present ? pipe_valid[even+:2] : 2'b00;
  assign out_rec   = pipe_rec[1088*even+:2176];
  assign out_sh    = pipe_sh[1440*even+:2880];
  assign out_pix   = pipe_pix[17*even+:34];
  assign out_fault = pipe_fault[even+:2];
  assign busy      = |pipe_busy;

endmodule
