// REGISTER MAP
typedef enum {
  ACCESS_RO,
  ACCESS_WO,
  ACCESS_RW,
  ACCESS_W1C,
  ACCESS_JOB
} access_t;

typedef struct {
  logic [11:0]     offset;
  string           name;
  access_t access;
  logic [31:0]     reset;
  logic [31:0]     writable;
  logic [31:0]     defined;   // bits whose read value the map states
} register_t;

register_t regmap[$];

function void add_register(logic [11:0] offset, string name, access_t access, logic [31:0] reset,
                           logic [31:0] writable, logic [31:0] defined);
  register_t r;
  r.offset = offset;
  r.name = name;
  r.access = access;
  r.reset = reset;
  r.writable = writable;
  r.defined = defined;
  regmap.push_back(r);
endfunction

function void build_regmap();
  string fp_names[7] = '{"TAU_F", "TAU_D", "BETA_X", "BETA_F", "BETA_D", "EPSILON", "QUAT_THRESH"};
  logic [31:0] fp_resets[7] = '{
      32'h3E4C_CCCD, 32'h3DCC_CCCD, 32'h4000_0000, 32'h3F80_0000, 32'h3F80_0000, 32'h3580_0000,
      32'h3380_0000
  };
  string invd_names[4] = '{"INVD_BASE", "INVD_STEP", "INVD_SCALE", "INVD_OFFSET"};
  string base_names[3] = '{"REC_BASE", "TILE_TAB_BASE", "PIX_TAB_BASE"};
  string cam_names[4] = '{"REF_INV_FX", "REF_INV_FY", "REF_CX", "REF_CY"};
  regmap.delete();

  // control and status
  add_register(12'h000, "ID", ACCESS_RO, ID_VALUE, 0, '1);
  add_register(12'h004, "VERSION", ACCESS_RO, VERSION_VALUE, 0, '1);
  add_register(12'h008, "BUILD", ACCESS_RO, build_value, 0, 32'h00FF_FF07);
  add_register(12'h010, "CTRL", ACCESS_WO, 0, 0, '1);
  add_register(12'h014, "STATUS", ACCESS_W1C, 0, 0, 32'h0000_01F3);
  add_register(12'h018, "FAULT_INDEX", ACCESS_RO, 0, 0, 32'h0000_FFFF);
  add_register(12'h01C, "IRQ_ENABLE", ACCESS_RW, 0, 32'h3, 32'h3);
  add_register(12'h020, "IRQ_STATUS", ACCESS_W1C, 0, 0, 32'h3);

  // ring
  add_register(12'h030, "RING_BASE_LO", ACCESS_RW, 0, 32'hFFFF_FE00, '1);
  add_register(12'h034, "RING_BASE_HI", ACCESS_RW, 0, 32'hFF, 32'hFF);
  add_register(12'h038, "RING_SIZE", ACCESS_RW, 32'h100, 32'h1_FFFF, 32'h1_FFFF);
  add_register(12'h03C, "RING_HEAD", ACCESS_RW, 0, 32'hFFFF, 32'hFFFF);
  add_register(12'h040, "RING_TAIL", ACCESS_RW, 0, 32'hFFFF, 32'hFFFF);

  // counters
  for (int i = 0; i < BW_PERF_N; i++)
  add_register(12'h080 + 12'(4 * i), $sformatf("PERF_%0d", i), ACCESS_RO, 0, 0, '1);

  // job parameters
  add_register(12'h100, "VIEWS", ACCESS_JOB, 2, 32'h7, 32'h7);
  add_register(12'h104, "MAP_SIZE", ACCESS_JOB, 32'h0020_0020, 32'h01FF_01FF, 32'h01FF_01FF);
  add_register(12'h108, "CHANNELS", ACCESS_JOB, 32, 32'h1FF, 32'h1FF);
  add_register(12'h10C, "HYPS", ACCESS_JOB, 16, 32'h1FF, 32'h1FF);
  add_register(12'h110, "WINDOW", ACCESS_JOB, 1, 32'h3, 32'h3);
  add_register(12'h114, "TILE", ACCESS_JOB, 2, 32'h7, 32'h7);
  add_register(12'h118, "SIG_K", ACCESS_JOB, 16, 32'h3F, 32'h3F);
  add_register(12'h11C, "SH_DEGREE", ACCESS_JOB, 0, 32'h3, 32'h3);
  add_register(12'h120, "LAG", ACCESS_JOB, 64, 32'hFF, 32'hFF);
  add_register(12'h124, "HAM_THRESH", ACCESS_JOB, 2, 32'h3F, 32'h3F);
  for (int i = 0; i < 4; i++)
  add_register(12'h130 + 12'(4 * i), invd_names[i], ACCESS_JOB, 0, '1, '1);
  for (int i = 0; i < 7; i++)
  add_register(12'h140 + 12'(4 * i), fp_names[i], ACCESS_JOB, fp_resets[i], '1, '1);
  for (int i = 0; i < 3; i++) begin
    add_register(12'h160 + 12'(8 * i), {base_names[i], "_LO"}, ACCESS_JOB, 0, 32'hFFFF_FFC0, '1);
    add_register(12'h164 + 12'(8 * i), {base_names[i], "_HI"}, ACCESS_JOB, 0, 32'hFF, 32'hFF);
  end
  for (int i = 0; i < 4; i++)
  add_register(12'h180 + 12'(4 * i), cam_names[i], ACCESS_JOB, 0, '1, '1);
  for (int i = 0; i < 9; i++)
  add_register(12'h190 + 12'(4 * i), $sformatf("REF_ROT%0d", i), ACCESS_JOB, 0, '1, '1);
  for (int i = 0; i < 3; i++)
  add_register(12'h1B4 + 12'(4 * i), $sformatf("REF_TRANS%0d", i), ACCESS_JOB, 0, '1, '1);
  for (int v = 0; v < 4; v++) begin
    for (int i = 0; i < 9; i++)
    add_register(12'h200 + 12'(64 * v + 4 * i), $sformatf("HOMO%0d_M%0d", v, i), ACCESS_JOB, 0, '1,
                 '1);
    for (int i = 0; i < 3; i++)
    add_register(12'h224 + 12'(64 * v + 4 * i), $sformatf("HOMO%0d_B%0d", v, i), ACCESS_JOB, 0, '1,
                 '1);
  end
endfunction

function int find_register(logic [11:0] offset);
  foreach (regmap[i]) if (regmap[i].offset == {offset[11:2], 2'b00}) return i;
  return -1;
endfunction

function logic [31:0] strobe_mask(logic [3:0] strb);
  return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
endfunction

// Reads every mapped register and compares with its reset value, or with the value held in
// shadow[] where a test has written one.
task check_all_registers(logic [31:0] shadow[], string when);
  logic [31:0] data;
  foreach (regmap[i]) begin
    apb_read(regmap[i].offset, data);
    check_value(data, shadow[i], regmap[i].defined, $sformatf("%s %s", regmap[i].name, when));
  end
endtask

// REGISTER TEST
task test_regs();
  logic [31:0] shadow[];
  logic [31:0] data;
  logic [31:0] pattern;
  logic [31:0] update;
  logic [3:0] strb;
  logic slverr;
  int unmapped = 0;

  build_regmap();
  shadow = new[regmap.size()];
  foreach (regmap[i]) shadow[i] = regmap[i].reset;

  // first access after reset
  reset_release(6, 1);
  apb_expect(REG_ID, ID_VALUE, '1, "ID");
  apb_expect(REG_VERSION, VERSION_VALUE, '1, "VERSION");
  apb_expect(REG_BUILD, build_value, 32'h00FF_FF07, "BUILD");
  check(ctl.irq === 1'b0, "irq low after reset");

  // reset values
  check_all_registers(shadow, "at reset");

  // bits 1:0 of the address are ignored
  for (int low = 1; low < 4; low++) begin
    apb_read(REG_ID | 12'(low), data);
    check_value(data, ID_VALUE, '1, $sformatf("ID at offset %03h", REG_ID | 12'(low)));
  end

  // unmapped addresses
  for (int addr = 0; addr < 4096; addr += 4) begin
    if (find_register(12'(addr)) >= 0) continue;
    unmapped++;
    apb_access(0, 12'(addr), 0, 0, data, slverr);
    check(slverr === 1'b1, $sformatf("read of unmapped %03h: pslverr %b", addr, slverr));
    apb_access(1, 12'(addr), 32'hFFFF_FFFF, 4'hF, data, slverr);
    check(slverr === 1'b1, $sformatf("write of unmapped %03h: pslverr %b", addr, slverr));
  end
  $display("regs: %0d mapped, %0d unmapped words", regmap.size(), unmapped);
  check_all_registers(shadow, "after writes to unmapped addresses");

  // read-only, write-only and W1C registers while idle
  foreach (regmap[i]) begin
    if (regmap[i].access == ACCESS_RO || regmap[i].access == ACCESS_W1C)
      apb_write(regmap[i].offset, 32'hFFFF_FFFE);
  end
  apb_write(REG_CTRL, 32'hFFFF_FFFE);
  repeat (20) @(posedge ctl.clk);
  check_all_registers(shadow, "after writes to read-only bits");
  check(mem.rd_bursts == 0, "CTRL write without START started a fetch");

  // read-write registers, two complementary patterns
  foreach (regmap[i]) begin
    if (regmap[i].access != ACCESS_RW && regmap[i].access != ACCESS_JOB) continue;
    pattern = tb_random();
    apb_write(regmap[i].offset, pattern);
    apb_expect(regmap[i].offset, pattern & regmap[i].writable, regmap[i].defined, {
               regmap[i].name, " pattern"});
    apb_write(regmap[i].offset, ~pattern);
    apb_expect(regmap[i].offset, ~pattern & regmap[i].writable, regmap[i].defined, {
               regmap[i].name, " inverted pattern"});
    shadow[i] = ~pattern & regmap[i].writable;
  end
  check_all_registers(shadow, "after the pattern writes");

  // byte strobes
  for (int round = 0; round < 3; round++) begin
    foreach (regmap[i]) begin
      if (regmap[i].access != ACCESS_RW && regmap[i].access != ACCESS_JOB) continue;
      update = tb_random();
      strb   = (round == 0) ? 4'h0 : 4'(tb_random());
      apb_write(regmap[i].offset, update, strb);
      shadow[i] = (shadow[i] & ~strobe_mask(strb)) |
          (update & strobe_mask(strb) & regmap[i].writable);
    end
    check_all_registers(shadow, $sformatf("after strobed writes, round %0d", round));
  end
  check(ctl.irq === 1'b0, "irq low with IRQ_STATUS clear");

  // reset brings every register back
  reset_assert();
  foreach (regmap[i]) shadow[i] = regmap[i].reset;
  reset_release(5, 1);
  check_all_registers(shadow, "after a second reset");

  // a START with the reset values and an empty ring is a job that waits
  apb_write(REG_CTRL, 32'h1);
  repeat (50) @(posedge ctl.clk);
  apb_expect(REG_STATUS, STATUS_BUSY, 32'h1F3, "STATUS with an empty ring");
  check(mem.rd_bursts == 0, "the block read the ring while head equals tail");
  reset_assert();
  reset_release(5, 1);
endtask
