// REGISTER HELPERS
typedef struct {
  logic [11:0] addr;
  logic [31:0] value;
  logic [31:0] mask;   // bits compared
} reg_expect_t;

// classes 0, 2 and 4 carry no data, so they have no data credits
function automatic bit credit_has_data(input int unsigned cls);
  return !(cls == int'(CLS_AW) || cls == int'(CLS_AR) || cls == int'(CLS_B));
endfunction

// registers whose reset value holds until training reaches the result state
function automatic void reset_table(output reg_expect_t table_out[$]);
  table_out.delete();
  table_out.push_back('{RegCtrl, 32'h0000_0709, '1});
  table_out.push_back('{RegLaneTx, 32'h0, '1});
  table_out.push_back('{RegLaneRx, 32'h0, '1});
  table_out.push_back('{RegRtt, 32'h0, '1});
  table_out.push_back('{RegErrStatus, 32'h0, '1});
  table_out.push_back('{RegIntEnable, 32'h0, '1});
  table_out.push_back('{RegDetN, 32'd64, '1});
  table_out.push_back('{RegStreamShare, 32'd2, '1});
  table_out.push_back('{RegTrainedMin, 32'h0, '1});
  table_out.push_back('{RegAmInterval, 32'd4096, '1});
  table_out.push_back('{RegPatternWords, 32'h0002_0200, '1});
  table_out.push_back('{RegCrcThresh, 32'h0008_1000, '1});
  table_out.push_back('{RegMarkerThresh, 32'd4, '1});
  table_out.push_back('{RegTrainTimeout, 32'd20000, '1});
  table_out.push_back('{RegBackoff, 32'd2000, '1});
  table_out.push_back('{RegColdAfter, 32'd3, '1});
  table_out.push_back('{RegReplayTimeout, 32'h0008_0400, '1});
  table_out.push_back('{RegNakTimer, 32'd256, '1});
  table_out.push_back('{RegWeight0, 32'h1111_1111, '1});
  table_out.push_back('{RegWeight1, 32'h1, '1});
  table_out.push_back('{RegPool, 32'h00E8_00DC, '1});
  table_out.push_back('{RegPoolActive, 32'h00E8_00DC, '1});
  table_out.push_back('{RegDataUsed, 32'h0, '1});
  for (int c = 0; c < NumClasses; c++) begin
    table_out.push_back('{RegCredit0 + 12'(16 * c), 32'h008C_0004, '1});
    table_out.push_back('{RegCredit0 + 12'(16 * c + 4), credit_has_data(c) ? 32'h006c_0004 : 32'h0, '1});
    table_out.push_back('{RegCredit0 + 12'(16 * c + 8), 32'h008C_0004, '1});
    table_out.push_back('{RegCredit0 + 12'(16 * c + 12), credit_has_data(c) ? 32'h006c_0004 : 32'h0, '1});
  end
  for (logic [11:0] a = RegCntCrc; a <= RegCntSbDrop; a += 4) table_out.push_back('{a, 32'h0, '1});
  table_out.push_back('{RegCntReplayRetrain, 32'h0, '1});
  for (int p = 0; p < NumLanes; p++) table_out.push_back('{RegCntMarker0 + 12'(4 * p), 32'h0, '1});
  table_out.push_back('{RegCntAxiSlverr, 32'h0, '1});
  table_out.push_back('{RegCntAxiWfill, 32'h0, '1});
  table_out.push_back('{RegCntRespDrop, 32'h0, '1});
  table_out.push_back('{RegTimeHi, 32'h0, '1});
  table_out.push_back('{RegMboxTxLo, 32'h0, '1});
  table_out.push_back('{RegMboxTxHi, 32'h0, '1});
  table_out.push_back('{RegMboxRxLo, 32'h0, '1});
  table_out.push_back('{RegMboxRxHi, 32'h0, '1});
  table_out.push_back('{RegMboxStatus, 32'h0, '1});
  table_out.push_back('{RegId, IdValue, '1});
endfunction

task automatic apb_raw(input int unsigned die, input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                       output logic [31:0] rdata, output logic slverr);
  int unsigned waits;
  if (die == DieA) g_die[0].u_apb.access(write, addr, wdata, rdata, slverr, waits);
  else g_die[1].u_apb.access(write, addr, wdata, rdata, slverr, waits);
endtask

task automatic expect_reg(input int unsigned die, input logic [11:0] addr, input logic [31:0] value,
                          input logic [31:0] mask, input string when);
  logic [31:0] seen;
  reg_read(die, addr, seen);
  if ((seen & mask) !== (value & mask))
    tb_error($sformatf("%s: die %s register %03h reads %08h, expected %08h under mask %08h", when, die_name(die),
                       addr, seen, value, mask));
endtask

task automatic wait_irq(input int unsigned die, input logic level, input string what);
  logic seen;
  seen = 1'b0;
  repeat (4) begin
    @(posedge clk);
    seen = (die == DieA) ? g_die[0].irq : g_die[1].irq;
  end
  if (seen !== level) tb_error($sformatf("die %s: irq_o %0b %s, expected %0b", die_name(die), seen, what, level));
endtask

// TIME_LO returns the counter of the cycle before the completing access cycle
task automatic time_read_check(input int unsigned die);
  logic [31:0] low;
  logic [31:0] high;
  logic [63:0] at_completion;
  fork
    reg_read(die, RegTimeLo, low);
    begin
      @(posedge clk);
      while (!((die == DieA) ? (g_die[0].psel && g_die[0].penable && g_die[0].pready && g_die[0].paddr == RegTimeLo) :
                               (g_die[1].psel && g_die[1].penable && g_die[1].pready && g_die[1].paddr == RegTimeLo)))
        @(posedge clk);
      at_completion = (die == DieA) ? g_die[0].time_now : g_die[1].time_now;
    end
  join
  reg_read(die, RegTimeHi, high);
  if ({high, low} !== at_completion - 64'd1)
    tb_error($sformatf("die %s: TIME_HI:TIME_LO %08h%08h, time_o %0d in the completing cycle", die_name(die), high,
                       low, at_completion));
endtask

// RESET VALUES, ACCESS TYPES AND INTERRUPTS
task automatic test_regs();
  reg_expect_t table_now[$];
  logic [31:0] value;
  logic slverr;
  logic [31:0] fails;
  longint unsigned relink;

  // reset values before training gets far
  draw_phy(1'b0, 0, 1'b0);
  reset_both(16);
  reset_table(table_now);
  for (int d = 0; d < NumDies; d++) foreach (table_now[k])
    expect_reg(d, table_now[k].addr, table_now[k].value, table_now[k].mask, "after reset");
  poll_en = 1;
  wait_link_up(200000, linkup_cycles);

  // unmapped and unaligned addresses
  for (int d = 0; d < NumDies; d++) begin
    apb_raw(d, 1'b0, 12'h02C, 32'h0, value, slverr);
    if (slverr !== 1'b1) tb_error($sformatf("die %s: read of unmapped 0x02C without PSLVERR", die_name(d)));
    apb_raw(d, 1'b1, 12'h3F0, 32'hFFFF_FFFF, value, slverr);
    if (slverr !== 1'b1) tb_error($sformatf("die %s: write of unmapped 0x3F0 without PSLVERR", die_name(d)));
    apb_raw(d, 1'b0, 12'h058, 32'h0, value, slverr);
    if (slverr !== 1'b1) tb_error($sformatf("die %s: read of unmapped 0x058 without PSLVERR", die_name(d)));
    apb_raw(d, 1'b0, 12'h001, 32'h0, value, slverr);
    if (slverr !== 1'b1) tb_error($sformatf("die %s: unaligned read of 0x001 without PSLVERR", die_name(d)));
    apb_raw(d, 1'b1, 12'h052, 32'h0, value, slverr);
    if (slverr !== 1'b1) tb_error($sformatf("die %s: unaligned write of 0x052 without PSLVERR", die_name(d)));
    expect_reg(d, RegWeight0, 32'h1111_1111, '1, "after an unaligned write");
  end

  // read-only registers and fields ignore writes
  reg_write(DieA, RegId, 32'h0);
  expect_reg(DieA, RegId, IdValue, '1, "ID after a write");
  reg_read(DieA, RegTrainedMin, value);
  reg_write(DieA, RegTrainedMin, ~value);
  expect_reg(DieA, RegTrainedMin, value, '1, "TRAINED_MIN after a write");
  reg_read(DieA, RegLaneTx, value);
  reg_write(DieA, RegLaneTx, ~value);
  expect_reg(DieA, RegLaneTx, value, '1, "LANE_TX after a write");
  reg_write(DieA, RegPoolActive, 32'h0);
  expect_reg(DieA, RegPoolActive, 32'h00E8_00DC, '1, "POOL_ACTIVE after a write");
  reg_write(DieA, RegCredit0 + 12'd8, 32'h0);
  expect_reg(DieA, RegCredit0 + 12'd8, 32'h008C_0004, '1, "HEAD_ACTIVE0 after a write");
  reg_write(DieA, RegCredit0 + 12'd4, 32'h0010_0010);
  expect_reg(DieA, RegCredit0 + 12'd4, 32'h0, '1, "DATA_CREDIT0 of a class without data after a write");
  reg_write(DieA, RegDataUsed, 32'hFF);
  expect_reg(DieA, RegDataUsed, 32'h0, '1, "DATA_USED after a write");
  expect_reg(DieA, RegStatus, 32'h0, 32'h0000_0200, "STATUS.credit_pending after writes to read-only credit fields");
  reg_read(DieA, RegStatus, value);
  reg_write(DieA, RegStatus, 32'h0);
  expect_reg(DieA, RegStatus, value, 32'h0000_00FF, "STATUS after a write");

  // read-write fields, reserved bits read zero
  // 42 is taken only while it is not below TRAINED_MIN
  reg_read(DieA, RegTrainedMin, value);
  reg_write(DieA, RegDetN, 32'hFFFF_FFAA);
  expect_reg(DieA, RegDetN, (value <= 32'd42) ? 32'h0000_002A : 32'd64, '1, "DET_N");
  reg_write(DieA, RegDetN, 32'd64);
  reg_write(DieA, RegReplayTimeout, 32'hFFFF_1234);
  expect_reg(DieA, RegReplayTimeout, 32'h00FF_1234, '1, "REPLAY_TIMEOUT");
  reg_write(DieA, RegReplayTimeout, 32'h0008_0400);
  reg_write(DieA, RegWeight1, 32'hFFFF_FFF3);
  expect_reg(DieA, RegWeight1, 32'h0000_0003, '1, "WEIGHT1");
  reg_write(DieA, RegWeight1, 32'h1);
  reg_write(DieA, RegMboxTxLo, 32'hDEAD_BEEF);
  expect_reg(DieA, RegMboxTxLo, 32'hDEAD_BEEF, '1, "MBOX_TX_LO");
  reg_write(DieA, RegIntEnable, 32'hFFFF_FF80);
  expect_reg(DieA, RegIntEnable, 32'h0, '1, "INT_ENABLE reserved bits");
  // max_width 3 is stored as 2, retrain reads zero
  reg_write(DieA, RegCtrl, 32'h0000_070F & ~32'h2);
  expect_reg(DieA, RegCtrl, 32'h0000_0709, '1, "CTRL with max_width 3");

  // W1C: link_up is set on both dies, a zero leaves it, a one clears it
  for (int d = 0; d < NumDies; d++) begin
    expect_reg(d, RegIntStatus, 32'h1, 32'h1, "INT_STATUS after link-up");
    reg_write(d, RegIntStatus, 32'h0);
    expect_reg(d, RegIntStatus, 32'h1, 32'h1, "INT_STATUS after writing zero");
    reg_write(d, RegIntStatus, 32'h1);
    expect_reg(d, RegIntStatus, 32'h0, 32'h1, "INT_STATUS after writing one");
  end

  // interrupts follow status and enable
  irq_allowed[DieA] = 1;
  reg_write(DieA, RegIntEnable, 32'h8);
  wait_irq(DieA, 1'b0, "with retrain enabled and not pending");
  reg_write(DieA, RegCtrl, ctrl_value(1'b1, WIDTH_X16, 1'b1));
  wait_link_down(DieA, 20000);
  wait_irq(DieA, 1'b1, "after a retrain with its interrupt enabled");
  wait_link_up(200000, relink);
  expect_reg(DieA, RegIntStatus, 32'hB, 32'hB, "INT_STATUS after a retrain");
  reg_write(DieA, RegIntEnable, 32'h0);
  wait_irq(DieA, 1'b0, "with every interrupt disabled");
  reg_write(DieA, RegIntEnable, 32'h8);
  wait_irq(DieA, 1'b1, "re-enabled with retrain pending");
  reg_write(DieA, RegIntStatus, 32'h8);
  wait_irq(DieA, 1'b0, "after retrain status cleared");
  reg_write(DieA, RegIntStatus, 32'h7F);
  reg_write(DieA, RegIntEnable, 32'h0);
  irq_allowed[DieA] = 0;

  // RC counters: the retrain was counted, any write clears
  expect_reg(DieA, RegCntRetrain, 32'h1, '1, "CNT_RETRAIN after one retrain");
  reg_write(DieA, RegCntRetrain, 32'h0);
  expect_reg(DieA, RegCntRetrain, 32'h0, '1, "CNT_RETRAIN after a write");

  // a failed training: the peer's locked messages are lost until the step times out
  irq_allowed[DieB] = 1;
  reg_write(DieB, RegIntEnable, 32'h40);
  reg_write(DieA, RegTrainTimeout, 32'd6000);
  reg_write(DieB, RegTrainTimeout, 32'd6000);
  u_phy.sb_drop_op[0] = SB_LOCKED;
  u_phy.sb_drop_left[0] = -1;
  reg_write(DieA, RegCtrl, ctrl_value(1'b1, WIDTH_X16, 1'b1));
  fails = 0;
  while (fails == 0) begin
    repeat (500) @(posedge clk);
    reg_read(DieB, RegCntTrainFail, fails);
  end
  u_phy.sb_drop_left[0] = 0;
  u_phy.sb_drop_op[0] = SB_NONE;
  wait_irq(DieB, 1'b1, "after a training failure with the error interrupt enabled");
  expect_reg(DieB, RegErrStatus, 32'h1, 32'h1, "ERR_STATUS after a training failure");
  expect_reg(DieB, RegIntStatus, 32'h44, 32'h44, "INT_STATUS after a training failure");
  reg_write(DieB, RegErrStatus, 32'h1);
  expect_reg(DieB, RegErrStatus, 32'h0, 32'h1, "ERR_STATUS train_fail after writing one");
  reg_write(DieB, RegIntStatus, 32'h40);
  wait_irq(DieB, 1'b0, "after the error status was cleared");
  reg_write(DieB, RegCntTrainFail, 32'hFFFF_FFFF);
  reg_read(DieB, RegCntTrainFail, fails);
  if (fails > 1) tb_error($sformatf("die B: CNT_TRAIN_FAIL %0d after a write", fails));
  reg_write(DieB, RegIntEnable, 32'h0);
  reg_write(DieB, RegIntStatus, 32'h7F);
  irq_allowed[DieB] = 0;
  reg_write(DieA, RegTrainTimeout, 32'd20000);
  reg_write(DieB, RegTrainTimeout, 32'd20000);
  wait_link_up(400000, relink);

  // mailbox A to B, then an overrun
  reg_write(DieA, RegMboxTxLo, 32'h1234_5678);
  reg_write(DieA, RegMboxTxHi, 32'h000A_BCDE);
  repeat (200) @(posedge clk);
  expect_reg(DieA, RegMboxStatus, 32'h0, 32'h4, "MBOX_STATUS tx_busy after sending");
  expect_reg(DieA, RegIntStatus, 32'h20, 32'h20, "INT_STATUS mbox_tx_done");
  expect_reg(DieB, RegMboxStatus, 32'h1, 32'h3, "MBOX_STATUS rx_valid");
  expect_reg(DieB, RegMboxRxLo, 32'h1234_5678, '1, "MBOX_RX_LO");
  expect_reg(DieB, RegMboxRxHi, 32'h000A_BCDE, '1, "MBOX_RX_HI");
  expect_reg(DieB, RegIntStatus, 32'h10, 32'h10, "INT_STATUS mbox_rx");
  reg_write(DieA, RegMboxTxLo, 32'h0BAD_F00D);
  reg_write(DieA, RegMboxTxHi, 32'h0000_0001);
  repeat (200) @(posedge clk);
  expect_reg(DieB, RegMboxStatus, 32'h3, 32'h3, "MBOX_STATUS after an overrun");
  expect_reg(DieB, RegMboxRxLo, 32'h1234_5678, '1, "MBOX_RX_LO kept over an overrun");
  reg_write(DieB, RegMboxStatus, 32'h3);
  expect_reg(DieB, RegMboxStatus, 32'h0, 32'h3, "MBOX_STATUS after clearing");

  // time snapshot
  time_read_check(DieA);
  time_read_check(DieB);

  // traffic still runs
  traffic(1, 1, 70, 70, 50, 0);
  repeat (3000) @(posedge clk);
  drain(20000);
  health_check(0);
  figures = $sformatf("registers=%0d linkup=%0d %s", table_now.size(), linkup_cycles, traffic_figures());
endtask

// A 16-bit marker counter saturates. Every marker on one lane A>B is inverted by the PHY model, with markers at
// every flit and the CRC and marker retrain triggers off, until the counter has stood at all ones for a while.
task automatic test_regs_saturate();
  logic [31:0] value;
  logic [31:0] crc_errors;
  int unsigned lane;
  longint unsigned start;
  longint unsigned saturated_at;
  longint unsigned relink;
  watchdog_limit = 1500000;
  bring_up(1'b0, 0, 1'b0, WIDTH_X16);
  for (int d = 0; d < NumDies; d++) begin
    reg_write(d, RegCtrl, ctrl_value(1'b0, WIDTH_X16, 1'b0));
    reg_write(d, RegAmInterval, 32'd1);
    reg_write(d, RegCrcThresh, 32'h0000_1000);
    reg_write(d, RegMarkerThresh, 32'h0);
  end
  for (int d = 0; d < NumDies; d++) reg_write(d, RegCtrl, ctrl_value(1'b1, WIDTH_X16, 1'b0));
  wait_link_up(200000, relink);
  lane = $urandom % 16;
  u_phy.error_ppm[0][lane] = 1000000;
  start = cycle;
  value = 0;
  while (value[15:0] != 16'hFFFF && cycle - start < 1000000) begin
    repeat (2000) @(posedge clk);
    reg_read(DieB, RegCntMarker0 + 12'(4 * lane), value);
  end
  saturated_at = cycle - start;
  repeat (2000) @(posedge clk);
  reg_read(DieB, RegCntMarker0 + 12'(4 * lane), value);
  if (value !== 32'h0000_FFFF)
    tb_error($sformatf("die B: CNT_MARKER%0d reads %08h after %0d cycles of bad markers, expected 0000FFFF", lane,
                       value, cycle - start));
  reg_read(DieB, RegCntCrc, crc_errors);
  u_phy.error_ppm[0][lane] = 0;
  reg_write(DieB, RegCntMarker0 + 12'(4 * lane), 32'h0);
  reg_read(DieB, RegCntMarker0 + 12'(4 * lane), value);
  if (value > 1) tb_error($sformatf("die B: CNT_MARKER%0d reads %0d after a write", lane, value));
  figures = $sformatf("lane=%0d saturated_after=%0d crc_errors=%0d", lane, saturated_at, crc_errors);
endtask
