// Testbench of the squared feature distance datapath against the reference model.
module tb_tile_dist;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  integer         passed = 0;
  integer         failed = 0;

  // DUT
  reg             in_valid = 1'b0;
  reg     [  3:0] in_probe = 4'd0;
  reg             in_first = 1'b0;
  reg             in_last = 1'b0;
  reg     [511:0] in_pixel = '0;
  reg     [511:0] in_ref = '0;
  wire            out_valid;
  wire    [  3:0] out_probe;
  wire    [ 31:0] out_dist;
  wire            busy;

  bw_tile_dist dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_probe (in_probe),
      .in_first (in_first),
      .in_last  (in_last),
      .in_pixel (in_pixel),
      .in_ref   (in_ref),
      .out_valid(out_valid),
      .out_probe(out_probe),
      .out_dist (out_dist),
      .busy     (busy)
  );

  // EXPECTED RESULTS
  // Distances leave in the order their last slices went in.
  reg [35:0] expected[$];

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      if (expected.size() == 0) begin
        failed = failed + 1;
        $display("FAIL distance with none expected");
      end else if ({out_probe, out_dist} !== expected[0]) begin
        failed = failed + 1;
        if (failed <= 20)
          $display(
              "FAIL probe %0d distance %h, want probe %0d %h",
              out_probe,
              out_dist,
              expected[0][35:32],
              expected[0][31:0]
          );
        void'(expected.pop_front());
      end else begin
        passed = passed + 1;
        void'(expected.pop_front());
      end
    end
  end

  // STIMULUS
  string path_name;
  integer fd;
  integer code;
  string kind;
  integer slices;
  integer probes;
  reg [511:0] pixel_words[0:7];
  reg [511:0] ref_words[0:9][0:7];
  reg [31:0] want[0:9];
  integer s;
  integer p;
  integer seed;
  integer cases = 0;

  initial begin
    if (!$value$plusargs("vectors=%s", path_name)) $fatal(1, "no +vectors");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    fd = $fopen(path_name, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path_name);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    forever begin
      code = $fscanf(fd, "%s", kind);
      if (code != 1 || kind == "E") break;
      code = $fscanf(fd, "%d %d", slices, probes);
      for (s = 0; s < slices; s = s + 1) code = $fscanf(fd, " P %h", pixel_words[s]);
      for (p = 0; p < probes; p = p + 1) begin
        for (s = 0; s < slices; s = s + 1) code = $fscanf(fd, " R %h", ref_words[p][s]);
        code = $fscanf(fd, " D %h", want[p]);
        expected.push_back({p[3:0], want[p]});
      end
      // slices go in probe by probe, as the engine feeds them
      for (s = 0; s < slices; s = s + 1) begin
        for (p = 0; p < probes; p = p + 1) begin
          @(negedge clk);
          in_valid = 1'b1;
          in_probe = p[3:0];
          in_first = (s == 0);
          in_last  = (s == slices - 1);
          in_pixel = pixel_words[s];
          in_ref   = ref_words[p][s];
        end
      end
      @(negedge clk);
      in_valid = 1'b0;
      repeat ($urandom_range(3)) @(negedge clk);
      cases = cases + 1;
    end
    repeat (200) @(posedge clk);
    if (expected.size() != 0) begin
      failed = failed + expected.size();
      $display("FAIL %0d distances missing", expected.size());
    end
    if (cases == 0) begin
      failed = failed + 1;
      $display("FAIL no cases read");
    end
    $display("tb_tile_dist: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
