// World position of an absorbed pixel through the Gaussian unit's E48 chain.
module bw_tile_position (
    input  wire          clk,
    input  wire          rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [2585:0] job_cfg,  // camera fields only
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire          start,
    input  wire [   8:0] x,
    input  wire [   8:0] y,
    input  wire [  31:0] depth,
    output reg           done,
    output wire [  95:0] position
);

  `include "bw_job.vh"
  `include "bw_ggu.vh"

  // CAMERA IN E48
  wire [ 31:0] cfg_inv_fx = job_cfg[BW_JOB_REF_INV_FX+:32];
  wire [ 31:0] cfg_inv_fy = job_cfg[BW_JOB_REF_INV_FY+:32];
  wire [ 31:0] cfg_cx = job_cfg[BW_JOB_REF_CX+:32];
  wire [ 31:0] cfg_cy = job_cfg[BW_JOB_REF_CY+:32];
  wire [287:0] cfg_rot = job_cfg[BW_JOB_REF_ROT+:288];
  wire [ 95:0] cfg_trans = job_cfg[BW_JOB_REF_TRANS+:96];
  wire [ 64:0] cx_e;
  wire [ 64:0] cy_e;
  wire [194:0] trans_e;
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
    for (k = 0; k < 9; k = k + 1) begin : g_rot
      assign camera_nonfinite[4+k] = (cfg_rot[32*k+30-:8] == 8'hFF);
    end
  endgenerate

  assign camera_nonfinite[0] = (cfg_inv_fx[30:23] == 8'hFF);
  assign camera_nonfinite[1] = (cfg_inv_fy[30:23] == 8'hFF);
  assign camera_nonfinite[2] = (cfg_cx[30:23] == 8'hFF);
  assign camera_nonfinite[3] = (cfg_cy[30:23] == 8'hFF);

  // job_cfg holds for the whole job
  reg [ 31:0] inv_fx;
  reg [ 31:0] inv_fy;
  reg [ 64:0] neg_cx;
  reg [ 64:0] neg_cy;
  reg [287:0] rot;
  reg [194:0] trans;
  reg         cam_nan;

  always @(posedge clk) begin
    inv_fx  <= cfg_inv_fx;
    inv_fy  <= cfg_inv_fy;
    neg_cx  <= cx_e;
    neg_cy  <= cy_e;
    rot     <= cfg_rot;
    trans   <= trans_e;
    cam_nan <= |camera_nonfinite;
  end

  // PHASES
  // The back-projection of the next pixel overlaps the extrinsics of this
  // one, so the back half works on its own copy of the front's results.
  reg        front;
  reg        hand;
  reg        back;
  reg [ 3:0] front_phase;
  reg [ 3:0] back_phase;
  reg [ 8:0] held_x;
  reg [ 8:0] held_y;
  reg [31:0] held_depth;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front       <= 1'b0;
      hand        <= 1'b0;
      back        <= 1'b0;
      front_phase <= 4'd0;
      back_phase  <= 4'd0;
      done        <= 1'b0;
    end else begin
      done <= 1'b0;
      hand <= 1'b0;
      if (start) begin
        front       <= 1'b1;
        front_phase <= 4'd0;
      end else if (front) begin
        front_phase <= (front_phase == BW_GGU_BACKPROJ_LAST) ? 4'd0 : front_phase + 4'd1;
        if (front_phase == BW_GGU_BACKPROJ_LAST) begin
          front <= 1'b0;
          hand  <= 1'b1;
        end
      end
      if (hand) begin
        back       <= 1'b1;
        back_phase <= 4'd0;
      end else if (back) begin
        back_phase <= (back_phase == BW_GGU_EXTRINSIC_LAST) ? 4'd0 : back_phase + 4'd1;
        if (back_phase == BW_GGU_EXTRINSIC_LAST) begin
          back <= 1'b0;
          done <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      held_x     <= x;
      held_y     <= y;
      held_depth <= depth;
    end
  end

  // CHAIN
  wire [ 64:0] p_x;
  wire [ 64:0] p_y;
  wire [194:0] partial;
  reg  [ 64:0] back_x;
  reg  [ 64:0] back_y;
  reg  [194:0] back_partial;
  reg          back_nan;

  bw_ggu_backproj u_backproj (
      .clk    (clk),
      .en     (front),
      .phase  (front_phase),
      .x      (held_x),
      .y      (held_y),
      .depth  (held_depth),
      .inv_fx (inv_fx),
      .inv_fy (inv_fy),
      .neg_cx (neg_cx),
      .neg_cy (neg_cy),
      .rot    (rot),
      .trans  (trans),
      .p_x    (p_x),
      .p_y    (p_y),
      .partial(partial)
  );

  always @(posedge clk) begin
    if (hand) begin
      back_x       <= p_x;
      back_y       <= p_y;
      back_partial <= partial;
      back_nan     <= cam_nan || (held_depth[30:23] == 8'hFF);
    end
  end

  bw_ggu_extrinsic u_extrinsic (
      .clk     (clk),
      .en      (back),
      .phase   (back_phase),
      .p_x     (back_x),
      .p_y     (back_y),
      .partial (back_partial),
      .rot     (rot),
      .nan_out (back_nan),
      .position(position)
  );

endmodule
