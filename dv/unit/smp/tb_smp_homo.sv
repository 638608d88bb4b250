// Homography alone against reference vectors, one job after another.
module tb_smp_homo;
  localparam TAG_W = 16;
  localparam MAX_JOBS = 64;
  localparam MAX_VECTORS = 65536;

  reg clk = 0;
  reg rst_n = 0;
  always #1 clk = ~clk;

  reg [1151:0] homo_m;
  reg [383:0] homo_b;
  reg [31:0] invd_base;
  reg [31:0] invd_step;
  reg in_valid = 0;
  reg [15:0] in_x;
  reg [15:0] in_y;
  reg [7:0] in_k;
  reg [1:0] in_view;
  reg [TAG_W-1:0] in_tag;
  wire out_valid;
  wire [TAG_W-1:0] out_tag;
  wire [16:0] out_x0;
  wire [16:0] out_y0;
  wire out_zero;
  wire [63:0] out_weights;

  bw_smp_homo #(
      .TAG_W(TAG_W)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .homo_m     (homo_m),
      .homo_b     (homo_b),
      .invd_base  (invd_base),
      .invd_step  (invd_step),
      .in_valid   (in_valid),
      .in_x       (in_x),
      .in_y       (in_y),
      .in_k       (in_k),
      .in_view    (in_view),
      .in_tag     (in_tag),
      .out_valid  (out_valid),
      .out_tag    (out_tag),
      .out_x0     (out_x0),
      .out_y0     (out_y0),
      .out_zero   (out_zero),
      .out_weights(out_weights)
  );

  // VECTORS
  reg [1599:0] jobs[0:MAX_JOBS-1];
  reg [1:0] vec_view[0:MAX_VECTORS-1];
  reg [15:0] vec_x[0:MAX_VECTORS-1];
  reg [15:0] vec_y[0:MAX_VECTORS-1];
  reg [7:0] vec_k[0:MAX_VECTORS-1];
  reg vec_zero[0:MAX_VECTORS-1];
  reg [16:0] vec_x0[0:MAX_VECTORS-1];
  reg [16:0] vec_y0[0:MAX_VECTORS-1];
  reg [63:0] vec_weights[0:MAX_VECTORS-1];
  integer job_count;
  integer count;
  integer base;
  integer received;
  integer mismatches;
  integer seen_zero;
  integer fd;
  integer rc;
  integer n;
  integer gap;
  integer index;
  string dir;

  task automatic load_vectors;
    integer v;
    integer x;
    integer y;
    integer k;
    integer z;
    integer x0;
    integer y0;
    reg [63:0] w;
    fd = $fopen({dir, "/homo_vec.hex"}, "r");
    if (fd == 0) $fatal(1, "no vector file in %s", dir);
    n = 0;
    while (!$feof(fd)) begin
      rc = $fscanf(fd, "%h %h %h %h %h %h %h %h\n", v, x, y, k, z, x0, y0, w);
      if (rc == 8) begin
        vec_view[n] = v[1:0];
        vec_x[n] = x[15:0];
        vec_y[n] = y[15:0];
        vec_k[n] = k[7:0];
        vec_zero[n] = z[0];
        vec_x0[n] = x0[16:0];
        vec_y0[n] = y0[16:0];
        vec_weights[n] = w;
        n = n + 1;
      end
    end
    $fclose(fd);
  endtask

  // CHECK
  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      index = base + out_tag;
      if (out_zero !== vec_zero[index]) begin
        mismatches = mismatches + 1;
        if (mismatches < 10)
          $display("FAIL vector %0d: zero %b, expected %b", index, out_zero, vec_zero[index]);
      end else if (vec_zero[index] && out_weights !== 64'd0) begin
        mismatches = mismatches + 1;
        if (mismatches < 10) $display("FAIL vector %0d: zero tap with weights %h", index, out_weights);
      end else if (!vec_zero[index] && (out_x0 !== vec_x0[index] || out_y0 !== vec_y0[index] ||
                                        out_weights !== vec_weights[index])) begin
        mismatches = mismatches + 1;
        if (mismatches < 10)
          $display("FAIL vector %0d: corner %h %h weights %h, expected %h %h %h", index, out_x0, out_y0,
                   out_weights, vec_x0[index], vec_y0[index], vec_weights[index]);
      end
      if (vec_zero[index]) seen_zero = seen_zero + 1;
      received = received + 1;
    end
  end

  initial begin
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "+dir= missing");
    if (!$value$plusargs("count=%d", count)) count = 512;
    if (!$value$plusargs("gap=%d", gap)) gap = 30;
    $readmemh({dir, "/homo_jobs.hex"}, jobs);
    load_vectors();
    job_count = n / count;
    if (job_count == 0 || job_count * count != n) $fatal(1, "%0d vectors do not make whole jobs", n);
    mismatches = 0;
    received = 0;
    seen_zero = 0;
    base = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1;
    for (int j = 0; j < job_count; j++) begin
      @(posedge clk);
      {invd_step, invd_base, homo_b, homo_m} <= jobs[j];
      base <= j * count;
      repeat (2) @(posedge clk);
      for (int i = 0; i < count; i++) begin
        while ($urandom_range(99) < gap) begin
          in_valid <= 1'b0;
          @(posedge clk);
        end
        in_valid <= 1'b1;
        in_view <= vec_view[j*count+i];
        in_x <= vec_x[j*count+i];
        in_y <= vec_y[j*count+i];
        in_k <= vec_k[j*count+i];
        in_tag <= i[TAG_W-1:0];
        @(posedge clk);
      end
      in_valid <= 1'b0;
      // The job fields hold still until the last tap of the job has left.
      repeat (100) @(posedge clk);
    end
    if (received != n) mismatches = mismatches + 1;
    $display("homography: %0d vectors, %0d received, %0d zero taps, %0d mismatches", n, received, seen_zero,
             mismatches);
    if (mismatches != 0) $fatal(1, "homography test failed");
    $finish;
  end
endmodule
