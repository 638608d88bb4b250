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
  // job_cfg holds for the whole job. It is registered as it enters and the
  // conversions work from those registers, so the pipelines see a new job
  // three cycles after job_cfg changes.
  reg [ 31:0] inv_fx;
  reg [ 31:0] inv_fy;
  reg [ 31:0] cam_cx;
  reg [ 31:0] cam_cy;
  reg [287:0] rot;
  reg [ 95:0] cam_trans;
  reg [ 31:0] thresh;
  reg [  1:0] degree;

  always @(posedge clk) begin
    inv_fx    <= job_cfg[BW_JOB_REF_INV_FX+:32];
    inv_fy    <= job_cfg[BW_JOB_REF_INV_FY+:32];
    cam_cx    <= job_cfg[BW_JOB_REF_CX+:32];
    cam_cy    <= job_cfg[BW_JOB_REF_CY+:32];
    rot       <= job_cfg[BW_JOB_REF_ROT+:288];
    cam_trans <= job_cfg[BW_JOB_REF_TRANS+:96];
    thresh    <= job_cfg[BW_JOB_QUAT_THRESH+:32];
    degree    <= job_cfg[BW_JOB_SH_DEG+:2];
  end

  wire [ 64:0] cx_e;
  wire [ 64:0] cy_e;
  wire [194:0] trans_e;
  wire [368:0] view;
  wire [ 15:0] camera_nonfinite;

  bw_ggu_to_e u_cx (
      .sign   (~cam_cx[31]),
      .man    ({(cam_cx[30:23] != 8'd0), cam_cx[22:0]}),
      .lsb_exp($signed({8'd0, (cam_cx[30:23] == 8'd0) ? 8'd1 : cam_cx[30:23]}) - 16'sd150),
      .y      (cx_e)
  );

  bw_ggu_to_e u_cy (
      .sign   (~cam_cy[31]),
      .man    ({(cam_cy[30:23] != 8'd0), cam_cy[22:0]}),
      .lsb_exp($signed({8'd0, (cam_cy[30:23] == 8'd0) ? 8'd1 : cam_cy[30:23]}) - 16'sd150),
      .y      (cy_e)
  );

  genvar k;
  generate
    for (k = 0; k < 3; k = k + 1) begin : g_trans
      wire [31:0] t = cam_trans[32*k+:32];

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
          .clk(clk),
          .a  (rot[32*k+:32]),
          .y  (view[41*k+:41])
      );

      assign camera_nonfinite[4+k] = (rot[32*k+30-:8] == 8'hFF);
    end
  endgenerate

  assign camera_nonfinite[0] = (inv_fx[30:23] == 8'hFF);
  assign camera_nonfinite[1] = (inv_fy[30:23] == 8'hFF);
  assign camera_nonfinite[2] = (cam_cx[30:23] == 8'hFF);
  assign camera_nonfinite[3] = (cam_cy[30:23] == 8'hFF);

  reg [ 64:0] neg_cx;
  reg [ 64:0] neg_cy;
  reg [194:0] trans;
  reg         cam_nan;

  always @(posedge clk) begin
    neg_cx  <= cx_e;
    neg_cy  <= cy_e;
    trans   <= trans_e;
    cam_nan <= |camera_nonfinite;
  end

  // PHASE AND STALL
  // An item is accepted for the pair after the one the phase points at, and
  // that pair takes it from the dispatch register one enabled cycle later.
  // The collector reads the pair before the one the phase points at.
  reg  [3:0] phase;
  reg  [3:0] collect;
  wire       en = !(|out_valid && !out_ready);
  wire [3:0] accept_pair = phase + 4'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase   <= 4'd0;
      collect <= 4'd15;
    end else if (en) begin
      phase   <= phase + 4'd1;
      collect <= collect + 4'd1;
    end
  end

  assign in_ready = en && ({1'b0, accept_pair} < PAIRS);

  // DISPATCH REGISTER
  // Each group of pipelines reads its own copy of the accepted items, so
  // that the read of the row queues ends in a register and no single
  // register drives every pipeline.
  localparam GROUP_PIPES = 8;
  localparam integer GROUPS = (PIPES + GROUP_PIPES - 1) / GROUP_PIPES;

  wire [GROUPS-1:0] group_busy;
  wire [2*GROUPS-1:0] group_valid;
  wire [2*ITEM_W*GROUPS-1:0] group_item;

  genvar g;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      (* keep *) reg [1:0] valid;
      (* keep *) reg [2*ITEM_W-1:0] item;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) valid <= 2'b00;
        else if (flush) valid <= 2'b00;
        else if (en) valid <= in_valid & {2{in_ready}};
      end

      always @(posedge clk) begin
        if (en) item <= in_item;
      end

      assign group_valid[2*g+:2] = valid;
      assign group_item[2*ITEM_W*g+:2*ITEM_W] = item;
      assign group_busy[g] = |valid;
    end
  endgenerate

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
      localparam GROUP = p / GROUP_PIPES;
      localparam [3:0] PHASE_RESET = 4'd15 - PAIR;
      reg [3:0] local_phase;

      // Each pipeline keeps its own copy of the phase, because one counter
      // driving all of them missed the clock on its fan-out
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) local_phase <= PHASE_RESET;
        else if (en) local_phase <= local_phase + 4'd1;
      end

      // A pipeline samples the dispatch register only at its own stage shift,
      // which is the enabled cycle after its pair's acceptance.
      bw_ggu_pipe #(
          .HAS_SH23(HAS_SH23)
      ) u_pipe (
          .clk      (clk),
          .rst_n    (rst_n),
          .en       (en),
          .flush    (flush),
          .phase    (local_phase),
          .in_valid (group_valid[2*GROUP+LANE]),
          .in_item  (group_item[2*ITEM_W*GROUP+ITEM_W*LANE+:ITEM_W]),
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
  wire present = ({1'b0, collect} < PAIRS);
  wire [4:0] even = present ? {collect, 1'b0} : 5'd0;

  assign out_valid = present ? pipe_valid[even+:2] : 2'b00;
  assign out_rec   = pipe_rec[1088*even+:2176];
  assign out_sh    = pipe_sh[1440*even+:2880];
  assign out_pix   = pipe_pix[17*even+:34];
  assign out_fault = pipe_fault[even+:2];
  assign busy      = (|pipe_busy) || (|group_busy);

endmodule
