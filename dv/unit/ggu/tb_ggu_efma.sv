// Extended multiply-add against exactly rounded results, one operand set a cycle.
module tb_ggu_efma;

  `include "bw_ggu.vh"

  localparam MAX_CASES = 65536;

  reg clk = 1'b0;
  always #1 clk = ~clk;

  // VECTORS
  reg [31:0] vec_a[0:MAX_CASES-1];
  reg [64:0] vec_b[0:MAX_CASES-1];
  reg [64:0] vec_c[0:MAX_CASES-1];
  reg [64:0] vec_y[0:MAX_CASES-1];
  integer count = 0;

  task automatic load(input string path);
    integer fd;
    integer code;
    reg [31:0] a;
    reg [64:0] b;
    reg [64:0] c;
    reg [64:0] y;
    begin
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "cannot open %s", path);
      forever begin
        code = $fscanf(fd, "%h %h %h %h", a, b, c, y);
        if (code != 4) break;
        vec_a[count] = a;
        vec_b[count] = b;
        vec_c[count] = c;
        vec_y[count] = y;
        count = count + 1;
      end
      $fclose(fd);
    end
  endtask

  // DUT
  reg         en = 1'b0;
  reg  [31:0] a = '0;
  reg  [64:0] b = '0;
  reg  [64:0] c = '0;
  wire [64:0] y;

  bw_ggu_efma dut (
      .clk   (clk),
      .en    (en),
      .a     (a),
      .b_sign(b[64]),
      .b_exp (b[63:48]),
      .b_man (b[47:0]),
      .c_sign(c[64]),
      .c_exp (c[63:48]),
      .c_man (c[47:0]),
      .y_sign(y[64]),
      .y_exp (y[63:48]),
      .y_man (y[47:0])
  );

  // CHECK
  // An operand set enters at a rising edge with en high and its result is on
  // y after BW_GGU_EFMA_LAT - 1 more enabled edges. en drops at random, so the
  // stages must hold.
  integer issued = 0;
  integer checked = 0;
  integer passed = 0;
  integer failed = 0;
  integer stall_pct = 0;
  integer in_flight[$];

  always @(posedge clk) begin
    if (en) begin
      if (in_flight.size() == BW_GGU_EFMA_LAT - 1) begin
        checked = in_flight.pop_front();
        if (checked >= 0) begin
          if (y !== vec_y[checked]) begin
            failed = failed + 1;
            if (failed <= 10)
              $display(
                  "FAIL case %0d: a %h b %h c %h got %h want %h",
                  checked,
                  vec_a[checked],
                  vec_b[checked],
                  vec_c[checked],
                  y,
                  vec_y[checked]
              );
          end else begin
            passed = passed + 1;
          end
        end
      end
      in_flight.push_back((issued < count) ? issued : -1);
      if (issued < count) issued = issued + 1;
    end
  end

  always @(negedge clk) begin
    en <= ($urandom_range(99) >= stall_pct);
    a  <= (issued < count) ? vec_a[issued] : '0;
    b  <= (issued < count) ? vec_b[issued] : '0;
    c  <= (issued < count) ? vec_c[issued] : '0;
  end

  string  path;
  integer seed;

  initial begin
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("stall=%d", stall_pct)) stall_pct = 0;
    void'($urandom(seed));
    load(path);
    while (passed + failed < count) @(posedge clk);
    $display("tb_ggu_efma: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
