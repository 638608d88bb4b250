// APB4 master. Signals change at the falling edge and are sampled just before the rising
// edge, so no result depends on the order in which a simulator runs processes at an edge.
class bw_tb_apb;
  virtual bw_tb_apb_if vif;
  realtime sample_delay;
  int unsigned state;
  int accesses = 0;
  int checks = 0;
  int failures = 0;

  function new(virtual bw_tb_apb_if vif, realtime sample_delay, int unsigned seed);
    this.vif = vif;
    this.sample_delay = sample_delay;
    state = 32'h2545_F491 ^ seed;
    if (state == 0) state = 1;
  endfunction

  function int unsigned next_random();
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function void idle();
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
  endfunction

  function void fail(string message);
    failures++;
    $display("[%0t] FAIL %s", $time, message);
  endfunction

  // An idle of -1 starts the setup phase at the next falling edge. Any other value must be
  // given at a falling edge with the bus idle, such as the one at which the last transfer
  // returned, and that many idle cycles pass first, so 0 gives a back-to-back transfer.
  task access (input bit write, input logic [11:0] addr, input logic [31:0] wdata,
               input logic [3:0] strb, output logic [31:0] rdata, output logic slverr,
               input int idle = -1);
    int wait_cycles = 0;
    bit waited;
    accesses++;
    if (idle < 0) begin
      @(negedge vif.clk);
    end else begin
      checks++;
      if (vif.clk !== 1'b0 || vif.psel !== 1'b0)
        fail($sformatf("APB access to %03h after %0d idle cycles not given at an idle falling edge",
                       addr, idle));
      repeat (idle) @(negedge vif.clk);
    end
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = write;
    vif.paddr = addr;
    vif.pwdata = write ? wdata : next_random();
    vif.pstrb = write ? strb : 4'b0000;
    vif.pprot = 3'(next_random());
    @(negedge vif.clk);
    vif.penable = 1'b1;
    #(sample_delay);
    waited = (vif.pready !== 1'b1);
    while (vif.pready !== 1'b1 && wait_cycles < 16) begin
      @(negedge vif.clk);
      #(sample_delay);
      wait_cycles++;
    end
    checks++;
    if (waited) fail($sformatf("APB access to %03h took more than two cycles", addr));
    rdata  = vif.prdata;
    slverr = (vif.pready === 1'b1) ? vif.pslverr : 1'bx;
    @(negedge vif.clk);
    vif.psel = 1'b0;
    vif.penable = 1'b0;
  endtask

  task write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF, int idle = -1);
    logic [31:0] unused;
    logic slverr;
    access (1, addr, data, strb, unused, slverr, idle);
    checks++;
    if (slverr !== 1'b0) fail($sformatf("APB write %03h = %08h: pslverr %b", addr, data, slverr));
  endtask

  task read(input logic [11:0] addr, output logic [31:0] data, input int idle = -1);
    logic slverr;
    access (0, addr, 32'h0, 4'h0, data, slverr, idle);
    checks++;
    if (slverr !== 1'b0) fail($sformatf("APB read %03h: pslverr %b", addr, slverr));
  endtask

  task expect_value(logic [11:0] addr, logic [31:0] want, logic [31:0] mask, string what);
    logic [31:0] data;
    read(addr, data);
    checks++;
    if (((data ^ want) & mask) != 0 || $isunknown(data & mask))
      fail($sformatf(
           "%s read %08h, expected %08h under mask %08h",
           what == "" ? $sformatf(
               "register %03h", addr
           ) : what,
           data,
           want,
           mask
           ));
  endtask
endclass
