// AXI HELPERS
localparam int unsigned ErrAxiAbort = 6;
localparam int unsigned StatusAxiDown = 11;
localparam real RateTableBeats = 0.75;  // five-slot messages per cycle at x16, three per flit

task automatic axi_enable(input bit die_a, input bit die_b);
  axi_ready_check[DieA] = 1;
  axi_ready_check[DieB] = 1;
  g_die[0].u_axi_mgr.enable = die_a;
  g_die[1].u_axi_mgr.enable = die_b;
endtask

// random readiness and delays on both memories and both managers
task automatic axi_randomize();
  for (int d = 0; d < NumDies; d++) begin
    if (d == 0) begin
      g_die[0].u_axi_mem.aw_ready_pct = 50 + $urandom % 51;
      g_die[0].u_axi_mem.w_ready_pct = 50 + $urandom % 51;
      g_die[0].u_axi_mem.ar_ready_pct = 50 + $urandom % 51;
      g_die[0].u_axi_mem.r_valid_pct = 50 + $urandom % 51;
      g_die[0].u_axi_mem.b_valid_pct = 50 + $urandom % 51;
      g_die[0].u_axi_mem.delay_max = 10 + $urandom % 80;
      g_die[0].u_axi_mem.early_w = 1'($urandom);
      g_die[0].u_axi_mgr.rready_pct = 50 + $urandom % 51;
      g_die[0].u_axi_mgr.bready_pct = 50 + $urandom % 51;
      g_die[0].u_axi_mgr.id_count = 1 + $urandom % 64;
    end else begin
      g_die[1].u_axi_mem.aw_ready_pct = 50 + $urandom % 51;
      g_die[1].u_axi_mem.w_ready_pct = 50 + $urandom % 51;
      g_die[1].u_axi_mem.ar_ready_pct = 50 + $urandom % 51;
      g_die[1].u_axi_mem.r_valid_pct = 50 + $urandom % 51;
      g_die[1].u_axi_mem.b_valid_pct = 50 + $urandom % 51;
      g_die[1].u_axi_mem.delay_max = 10 + $urandom % 80;
      g_die[1].u_axi_mem.early_w = 1'($urandom);
      g_die[1].u_axi_mgr.rready_pct = 50 + $urandom % 51;
      g_die[1].u_axi_mgr.bready_pct = 50 + $urandom % 51;
      g_die[1].u_axi_mgr.id_count = 1 + $urandom % 64;
    end
  end
endtask

function automatic bit axi_idle();
  return g_die[0].u_axi_mgr.idle() && g_die[1].u_axi_mgr.idle() && axi_model.outstanding(0) == 0 &&
         axi_model.outstanding(1) == 0;
endfunction

// stop issuing, then wait for every transaction to complete
task automatic axi_drain(input longint unsigned limit);
  longint unsigned start;
  axi_enable(0, 0);
  start = cycle;
  while (!axi_idle() && cycle - start < limit) @(posedge clk);
  if (!axi_idle())
    tb_error($sformatf("axi drain: %0d and %0d transactions still open after %0d cycles", axi_model.outstanding(0),
                       axi_model.outstanding(1), limit));
  axi_model.final_check();
endtask

function automatic int unsigned axi_done(input int unsigned dir);
  return axi_model.reads_ok[dir] + axi_model.writes_ok[dir] + axi_model.reads_err[dir] + axi_model.writes_err[dir];
endfunction

function automatic string axi_figures();
  return $sformatf("%s; %s; open max A r/w=%0d/%0d B r/w=%0d/%0d", axi_model.figures(0), axi_model.figures(1),
                   g_die[0].u_axi_mgr.reads_open_max, g_die[0].u_axi_mgr.writes_open_max,
                   g_die[1].u_axi_mgr.reads_open_max, g_die[1].u_axi_mgr.writes_open_max);
endfunction

// the bridge's own SLVERR and fill counts against the model
task automatic axi_counter_check();
  logic [31:0] value;
  for (int d = 0; d < NumDies; d++) begin
    reg_read(d, RegCntAxiSlverr, value);
    if (value != axi_model.reads_slverr[d] + axi_model.writes_slverr[d])
      tb_error($sformatf("die %s: CNT_AXI_SLVERR %0d, %0d SLVERR completions seen on its subordinate port",
                         die_name(d), value, axi_model.reads_slverr[d] + axi_model.writes_slverr[d]));
    reg_read(d, RegCntAxiWfill, value);
    if (value != axi_model.w_fill[1-d])
      tb_error($sformatf("die %s: CNT_AXI_WFILL %0d, %0d fill beats seen by its memory", die_name(d), value,
                         axi_model.w_fill[1-d]));
  end
endtask

// RANDOM TRAFFIC
// every burst type, size and length, many IDs, random readiness on all five channels of both ports
task automatic test_axi_random();
  bring_up(1'b1, 2, 1'b1, WIDTH_X16);
  axi_randomize();
  traffic(1, 1, 60, 70, 50, 0);
  axi_enable(1, 1);
  repeat (10000) @(posedge clk);
  axi_drain(40000);
  drain(20000);
  for (int d = 0; d < NumDirs; d++)
    if (axi_done(d) < 200) tb_error($sformatf("%s axi: only %0d transactions completed", dir_name(d), axi_done(d)));
  axi_counter_check();
  health_check(1);
  figures = $sformatf("%s %s %s", axi_figures(), traffic_figures(), phy_figures());
endtask

// USE CASE FOUR
// Progress of every class in windows of 500 cycles, and at least half the unstalled rate over the stall, first
// with the far coherence response port stalled, then with the far coherence request port stalled.
localparam int unsigned IsoWindow = 500;
localparam int unsigned IsoWindows = 8;

typedef struct {
  int unsigned stream[NumDirs];
  int unsigned req[NumDirs];
  int unsigned snp[NumDirs];
  int unsigned rsp[NumDirs];
  int unsigned axi_req[NumDirs];   // W beats reaching the far memory
  int unsigned axi_rsp[NumDirs];   // R beats and B responses reaching the requester
} iso_count_t;

function automatic iso_count_t iso_sample();
  iso_count_t count;
  for (int d = 0; d < NumDirs; d++) begin
    count.stream[d] = delivered(d, ChStream);
    count.req[d] = delivered(d, ChReq);
    count.snp[d] = delivered(d, ChSnp);
    count.rsp[d] = delivered(d, ChRsp);
    count.axi_req[d] = axi_model.w_far[d] + ((d == 0) ? g_die[1].u_axi_mem.ar_taken : g_die[0].u_axi_mem.ar_taken);
    count.axi_rsp[d] = axi_model.r_beats[d] + axi_model.writes_ok[d] + axi_model.writes_err[d];
  end
  return count;
endfunction

function automatic iso_count_t iso_diff(input iso_count_t later, input iso_count_t earlier);
  iso_count_t count;
  for (int d = 0; d < NumDirs; d++) begin
    count.stream[d] = later.stream[d] - earlier.stream[d];
    count.req[d] = later.req[d] - earlier.req[d];
    count.snp[d] = later.snp[d] - earlier.snp[d];
    count.rsp[d] = later.rsp[d] - earlier.rsp[d];
    count.axi_req[d] = later.axi_req[d] - earlier.axi_req[d];
    count.axi_rsp[d] = later.axi_rsp[d] - earlier.axi_rsp[d];
  end
  return count;
endfunction

// axi_rsp of direction d travels back along 1 - d, so the A>B responses are axi_rsp[1]
function automatic string iso_show(input iso_count_t count);
  return $sformatf({"A>B stream=%0d req=%0d snp=%0d rsp=%0d axi_req=%0d axi_rsp=%0d ",
                    "B>A stream=%0d req=%0d snp=%0d rsp=%0d axi_req=%0d axi_rsp=%0d"}, count.stream[0],
                   count.req[0], count.snp[0], count.rsp[0], count.axi_req[0], count.axi_rsp[1], count.stream[1],
                   count.req[1], count.snp[1], count.rsp[1], count.axi_req[1], count.axi_rsp[0]);
endfunction

// stalled 0 for the response port, 1 for the request port, both at die B
task automatic iso_stalled(input bit request_stalled, output iso_count_t total, output int unsigned idle_windows);
  iso_count_t at_start;
  iso_count_t at_step;
  iso_count_t step;
  bit moved;
  idle_windows = 0;
  at_start = iso_sample();
  total = iso_diff(at_start, at_start);
  for (int w = 0; w < IsoWindows; w++) begin
    at_step = iso_sample();
    repeat (IsoWindow) @(posedge clk);
    step = iso_diff(iso_sample(), at_step);
    if (!request_stalled) begin
      // everything but the A>B response class must move in every window
      moved = step.stream[0] != 0 && step.req[0] != 0 && step.snp[0] != 0 && step.axi_req[0] != 0 &&
              step.axi_rsp[1] != 0 && step.stream[1] != 0 && step.req[1] != 0 && step.snp[1] != 0 &&
              step.rsp[1] != 0 && step.axi_req[1] != 0 && step.axi_rsp[0] != 0;
      if (step.rsp[0] != 0)
        tb_error($sformatf("A>B coh_rsp delivered %0d messages with its ready held low", step.rsp[0]));
    end else begin
      // every response class in the stalled direction must move in every window
      moved = step.rsp[0] != 0 && step.axi_rsp[1] != 0;
      if (step.req[0] != 0)
        tb_error($sformatf("A>B coh_req delivered %0d messages with its ready held low", step.req[0]));
    end
    if (!moved) begin
      idle_windows++;
      tb_error($sformatf("%s stall, window %0d of %0d cycles: a class made no progress: %s",
                         request_stalled ? "request" : "response", w, IsoWindow, iso_show(step)));
    end
  end
  total = iso_diff(iso_sample(), at_start);
endtask

// every class but the stalled one keeps at least half its unstalled rate
function automatic void iso_half(input string phase, input iso_count_t free_run, input iso_count_t stalled,
                                 input bit request_stalled);
  string names[12];
  int unsigned before_stall[12];
  int unsigned during[12];
  names = '{"A>B stream", "A>B coh_req", "A>B coh_snp", "A>B coh_rsp", "A>B axi requests", "A>B axi responses",
            "B>A stream", "B>A coh_req", "B>A coh_snp", "B>A coh_rsp", "B>A axi requests", "B>A axi responses"};
  before_stall = '{free_run.stream[0], free_run.req[0], free_run.snp[0], free_run.rsp[0], free_run.axi_req[0],
                   free_run.axi_rsp[1], free_run.stream[1], free_run.req[1], free_run.snp[1], free_run.rsp[1],
                   free_run.axi_req[1], free_run.axi_rsp[0]};
  during = '{stalled.stream[0], stalled.req[0], stalled.snp[0], stalled.rsp[0], stalled.axi_req[0],
             stalled.axi_rsp[1], stalled.stream[1], stalled.req[1], stalled.snp[1], stalled.rsp[1],
             stalled.axi_req[1], stalled.axi_rsp[0]};
  for (int k = 0; k < 12; k++) begin
    if (k == (request_stalled ? 1 : 3)) continue;
    if (2 * during[k] < before_stall[k])
      tb_error($sformatf("%s stall: %s moved %0d in %0d cycles, %0d before the stall", phase, names[k], during[k],
                         IsoWindow * IsoWindows, before_stall[k]));
  end
endfunction

task automatic test_axi_isolation();
  iso_count_t start;
  iso_count_t free_run;
  iso_count_t rsp_stall;
  iso_count_t req_stall;
  int unsigned idle_rsp;
  int unsigned idle_req;
  bring_up(1'b0, 0, 1'b0, WIDTH_X16);
  traffic(1, 1, 100, 100, 30, 0);
  axi_enable(1, 1);
  repeat (1000) @(posedge clk);
  start = iso_sample();
  repeat (IsoWindow * IsoWindows) @(posedge clk);
  free_run = iso_diff(iso_sample(), start);

  g_die[1].g_coh[2].u_sink.ready_pct = 0;
  repeat (1000) @(posedge clk);
  iso_stalled(0, rsp_stall, idle_rsp);
  g_die[1].g_coh[2].u_sink.ready_pct = 100;

  g_die[1].g_coh[0].u_sink.ready_pct = 0;
  repeat (1000) @(posedge clk);
  iso_stalled(1, req_stall, idle_req);
  g_die[1].g_coh[0].u_sink.ready_pct = 100;

  iso_half("response", free_run, rsp_stall, 0);
  iso_half("request", free_run, req_stall, 1);
  figures = $sformatf("per %0d cycles: free [%s] rsp_stalled [%s] req_stalled [%s]", IsoWindow * IsoWindows,
                      iso_show(free_run), iso_show(rsp_stall), iso_show(req_stall));
  axi_drain(40000);
  drain(20000);
  axi_counter_check();
  health_check(1);
endtask

// R1: WARM RETRAIN WITH A LOST FLIT
// Nothing is lost, so every AXI transaction completes OKAY with its data. Stream and coherence losses stay
// allowed as in the retrain test.
task automatic test_axi_retrain();
  int unsigned lane;
  logic [31:0] crc_errors;
  logic [31:0] retrains;
  longint unsigned relink;
  bring_up(1'b0, 0, 1'b0, WIDTH_X16);
  traffic(1, 1, 80, 70, 50, 0);
  axi_enable(1, 1);
  repeat (3000) @(posedge clk);

  // corrupt a few flits each way, then force the retrain
  model.warm_retrain(cycle);
  lane = $urandom % 16;
  for (int d = 0; d < NumDirs; d++) u_phy.error_ppm[d][lane] = 100000;
  repeat (12) @(posedge clk);
  for (int d = 0; d < NumDirs; d++) u_phy.error_ppm[d][lane] = 0;
  repeat (20) @(posedge clk);
  reg_write(DieA, RegCtrl, ctrl_value(1'b1, WIDTH_X16, 1'b1));
  wait_link_down(DieA, 20000);
  wait_link_up(200000, relink);
  repeat (4000) @(posedge clk);
  axi_drain(40000);
  drain(20000);
  reg_read(DieA, RegCntCrc, crc_errors);
  reg_read(DieA, RegCntRetrain, retrains);
  if (retrains == 0) tb_error("retrain counter of die A is zero");
  axi_counter_check();
  health_check(0);
  figures = $sformatf("relink=%0d crc_errors_A=%0d retrains_A=%0d bit_errors=%0d %s %s", relink, crc_errors, retrains,
                      u_phy.bit_errors[0] + u_phy.bit_errors[1], axi_figures(), traffic_figures());
endtask

// R1: PEER RESET WITH EVERY TRACKER BUSY
// Die B's memory sits on every request, die A fills 32 read and 32 write trackers, and die B is reset. Every
// transaction must end with SLVERR, in acceptance order, and new traffic must then work.
task automatic test_axi_peer_reset();
  longint unsigned start;
  longint unsigned relink;
  int unsigned reads_open;
  int unsigned writes_open;
  int unsigned done_before;
  logic [31:0] slverr_count;
  logic [31:0] err_status;
  bring_up(1'b0, 0, 1'b0, WIDTH_X16);
  g_die[1].u_axi_mem.delay_min = 20000;
  g_die[1].u_axi_mem.delay_max = 30000;
  g_die[0].u_axi_mgr.issue_pct = 100;
  g_die[0].u_axi_mgr.max_reads = AxiTrackers;
  g_die[0].u_axi_mgr.max_writes = AxiTrackers;
  g_die[0].u_axi_mgr.valid_pct = 100;
  g_die[0].u_axi_mgr.max_len = 4;
  g_die[0].u_axi_mgr.long_pct = 0;
  g_die[0].u_axi_mgr.err_pct = 0;
  g_die[0].u_axi_mgr.id_count = 64;
  traffic(1, 1, 50, 70, 50, 0);
  axi_enable(1, 0);
  start = cycle;
  while ((axi_model.rd_out[0].size() < AxiTrackers || axi_model.wr_out[0].size() < AxiTrackers) &&
         cycle - start < 20000)
    @(posedge clk);
  reads_open = axi_model.rd_out[0].size();
  writes_open = axi_model.wr_out[0].size();
  if (reads_open != AxiTrackers || writes_open != AxiTrackers)
    tb_error($sformatf("die A took %0d reads and %0d writes, expected %0d of each with the far memory stalled",
                       reads_open, writes_open, AxiTrackers));
  axi_enable(0, 0);
  repeat (50) @(posedge clk);

  reset_die(DieB, 20);
  start = cycle;
  while (axi_model.outstanding(0) != 0 && cycle - start < 60000) @(posedge clk);
  if (axi_model.outstanding(0) != 0)
    tb_error($sformatf("%0d transactions of die A still open %0d cycles after the reset of die B",
                       axi_model.outstanding(0), cycle - start));
  if (axi_model.reads_slverr[0] != reads_open || axi_model.writes_slverr[0] != writes_open)
    tb_error($sformatf("die A: %0d reads and %0d writes ended with SLVERR, %0d and %0d were open",
                       axi_model.reads_slverr[0], axi_model.writes_slverr[0], reads_open, writes_open));
  reg_read(DieA, RegCntAxiSlverr, slverr_count);
  reg_read(DieA, RegErrStatus, err_status);
  if (!err_status[ErrAxiAbort]) tb_error($sformatf("die A: ERR_STATUS %08h without axi_abort", err_status));

  // new traffic after the cold link-up
  wait_link_up(200000, relink);
  g_die[1].u_axi_mem.delay_min = 2;
  g_die[1].u_axi_mem.delay_max = 40;
  g_die[0].u_axi_mgr.issue_pct = 30;
  done_before = axi_done(0);
  axi_enable(1, 1);
  repeat (5000) @(posedge clk);
  axi_drain(40000);
  drain(20000);
  if (axi_done(0) < done_before + 100)
    tb_error($sformatf("A>B axi: %0d transactions completed after the cold link-up", axi_done(0) - done_before));
  axi_counter_check();
  health_check(0);
  figures = $sformatf("open_at_reset r/w=%0d/%0d slverr r/w=%0d/%0d CNT_AXI_SLVERR_A=%0d relink=%0d after=%0d %s",
                      reads_open, writes_open, axi_model.reads_slverr[0], axi_model.writes_slverr[0], slverr_count,
                      relink, axi_done(0) - done_before, axi_figures());
endtask

// S1: WRITE DATA AHEAD OF ITS ADDRESS ACROSS A PEER RESET
// Die B's memory holds AWREADY low and takes W beats early. Die A is reset, so die B's manager port must keep
// the AW shown, fill the owed beats with WSTRB zero, and pair every later write with its own data.
task automatic test_axi_s1();
  longint unsigned start;
  longint unsigned relink;
  int unsigned early;
  int unsigned done_before;
  logic [31:0] fills;
  bring_up(1'b0, 0, 1'b0, WIDTH_X16);
  g_die[1].u_axi_mem.hold_aw = 1;
  g_die[1].u_axi_mem.early_w = 1;
  g_die[0].u_axi_mgr.read_pct = 0;
  g_die[0].u_axi_mgr.issue_pct = 50;
  // W beats trickle in, so the reset cuts a burst that the memory has begun to take
  g_die[0].u_axi_mgr.valid_pct = 10;
  g_die[0].u_axi_mgr.min_len = 12;
  g_die[0].u_axi_mgr.max_len = 16;
  g_die[0].u_axi_mgr.fixed_pct = 0;
  g_die[0].u_axi_mgr.wrap_pct = 0;
  g_die[0].u_axi_mgr.long_pct = 0;
  g_die[0].u_axi_mgr.err_pct = 0;
  g_die[0].u_axi_mgr.lock_pct = 0;
  axi_enable(1, 0);
  start = cycle;
  while (g_die[1].u_axi_mem.w_early < 2 && cycle - start < 20000) @(posedge clk);
  early = g_die[1].u_axi_mem.w_early;
  if (early < 2) tb_error($sformatf("die B's memory took %0d W beats ahead of their AW", early));

  reset_die(DieA, 20);
  wait_link_up(200000, relink);
  repeat (300) @(posedge clk);
  g_die[1].u_axi_mem.hold_aw = 0;
  g_die[0].u_axi_mgr.valid_pct = 80;
  repeat (500) @(posedge clk);

  // writes and reads over the same windows must now pair and read back right
  g_die[0].u_axi_mgr.read_pct = 50;
  g_die[0].u_axi_mgr.min_len = 1;
  g_die[0].u_axi_mgr.max_len = 8;
  done_before = axi_done(0);
  axi_enable(1, 1);
  repeat (6000) @(posedge clk);
  axi_drain(40000);
  reg_read(DieB, RegCntAxiWfill, fills);
  if (axi_model.w_fill[0] == 0) tb_error("die B's memory saw no fill beat after the reset of die A");
  if (axi_done(0) < done_before + 100)
    tb_error($sformatf("A>B axi: %0d transactions completed after the cold link-up", axi_done(0) - done_before));
  axi_counter_check();
  health_check(0);
  figures = $sformatf("early_w=%0d fills=%0d CNT_AXI_WFILL_B=%0d relink=%0d after=%0d open_bursts_max=%0d %s", early,
                      axi_model.w_fill[0], fills, relink, axi_done(0) - done_before, g_die[1].u_axi_mem.open_max,
                      axi_figures());
endtask

// R2: CREDIT REGISTERS WRITTEN UNDER A STALLED CLASS AND A WARM RETRAIN
// Written against the head and data credit tables of the interface specification (HEAD_CREDITc, DATA_CREDITc,
// their active copies, POOL and POOL_ACTIVE).
localparam int unsigned NewHeadReserved = 10;
localparam int unsigned NewHeadCap = 30;
localparam int unsigned NewDataReserved = 6;
localparam int unsigned NewDataCap = 20;
localparam int unsigned NewHeadPool = 200;
localparam int unsigned NewDataPool = 210;
localparam logic [31:0] DefHeadCredit = 32'h008C_0004;  // cap 140, reserved 4
localparam logic [31:0] DefDataCredit = 32'h006c_0004;  // cap 108, reserved 4
localparam logic [31:0] DefPool = 32'h00E8_00DC;       // data pool 232, head pool 220

function automatic logic [31:0] credit_word(input int unsigned reserved, input int unsigned cap);
  return {7'h0, 9'(cap), 7'h0, 9'(reserved)};
endfunction

task automatic credit_expect(input int unsigned die, input logic [31:0] head, input logic [31:0] data,
                             input logic [31:0] pool, input logic [31:0] head_active,
                             input logic [31:0] data_active, input logic [31:0] pool_active, input bit pending,
                             input string when);
  logic [11:0] base;
  base = RegCredit0 + 12'(16 * CLS_CRSP);
  expect_reg(die, base, head, '1, {when, ", HEAD_CREDIT8"});
  expect_reg(die, base + 12'd4, data, '1, {when, ", DATA_CREDIT8"});
  expect_reg(die, base + 12'd8, head_active, '1, {when, ", HEAD_ACTIVE8"});
  expect_reg(die, base + 12'd12, data_active, '1, {when, ", DATA_ACTIVE8"});
  expect_reg(die, RegPool, pool, '1, {when, ", POOL"});
  expect_reg(die, RegPoolActive, pool_active, '1, {when, ", POOL_ACTIVE"});
  expect_reg(die, RegStatus, pending ? 32'h0000_0200 : 32'h0, 32'h0000_0200, {when, ", STATUS.credit_pending"});
endtask

task automatic store_used(input int unsigned die, output int unsigned heads, output int unsigned data);
  logic [31:0] value;
  reg_read(die, RegStatus, value);
  heads = int'(value[24:16]);
  reg_read(die, RegDataUsed, value);
  data = int'(value[8:0]);
endtask

// Only A>B coherence responses run, stalled at die B, until the class holds all its credits of one kind.
task automatic credit_fill(input int unsigned data_pct, output int unsigned heads, output int unsigned data);
  traffic(0, 0, 100, 100, data_pct, 0);
  g_die[0].g_coh[2].u_src.enable = 1;
  g_die[1].g_coh[2].u_sink.ready_pct = 0;
  repeat (3000) @(posedge clk);
  store_used(DieB, heads, data);
  g_die[0].g_coh[2].u_src.enable = 0;
  g_die[1].g_coh[2].u_sink.ready_pct = 100;
  repeat (1000) @(posedge clk);
endtask

task automatic test_axi_credit();
  logic [31:0] new_head;
  logic [31:0] new_data;
  logic [31:0] new_pool;
  logic [31:0] value;
  longint unsigned relink;
  int unsigned heads_stalled;
  int unsigned data_stalled;
  int unsigned heads_retrain;
  int unsigned data_retrain;
  int unsigned heads_mixed;
  int unsigned data_mixed;
  int unsigned heads_small;
  int unsigned data_small;
  new_head = credit_word(NewHeadReserved, NewHeadCap);
  new_data = credit_word(NewDataReserved, NewDataCap);
  new_pool = {7'h0, 9'(NewDataPool), 7'h0, 9'(NewHeadPool)};
  bring_up(1'b0, 0, 1'b0, WIDTH_X16);
  traffic(1, 1, 80, 80, 50, 0);
  axi_enable(1, 1);
  g_die[1].g_coh[2].u_sink.ready_pct = 0;
  repeat (3000) @(posedge clk);
  store_used(DieB, heads_stalled, data_stalled);

  // written while up: pending only
  reg_write(DieB, RegCredit0 + 12'(16 * CLS_CRSP), new_head);
  reg_write(DieB, RegCredit0 + 12'(16 * CLS_CRSP + 4), new_data);
  reg_write(DieB, RegPool, new_pool);
  credit_expect(DieB, new_head, new_data, new_pool, DefHeadCredit, DefDataCredit, DefPool, 1, "written while up");

  // a warm retrain keeps the advertised values; AXI is stopped first because lost flits are not replayed yet
  axi_drain(40000);
  model.warm_retrain(cycle);
  reg_write(DieB, RegCtrl, ctrl_value(1'b1, WIDTH_X16, 1'b1));
  wait_link_down(DieB, 20000);
  wait_link_up(200000, relink);
  axi_enable(1, 1);
  repeat (2000) @(posedge clk);
  store_used(DieB, heads_retrain, data_retrain);
  credit_expect(DieB, new_head, new_data, new_pool, DefHeadCredit, DefDataCredit, DefPool, 1, "after the warm retrain");
  for (int d = 0; d < NumDies; d++) begin
    reg_read(d, RegErrStatus, value);
    if (value[1]) tb_error($sformatf("die %s: receive buffer overflow after the warm retrain", die_name(d)));
  end

  // drain everything, then a cold link-up by link enable applies the written values
  g_die[1].g_coh[2].u_sink.ready_pct = 100;
  axi_drain(40000);
  drain(20000);
  axi_ready_check[DieB] = 0;
  reg_write(DieB, RegCtrl, ctrl_value(1'b0, WIDTH_X16, 1'b0));
  repeat (100) @(posedge clk);
  reg_write(DieB, RegCtrl, ctrl_value(1'b1, WIDTH_X16, 1'b0));
  wait_link_down(DieA, 20000);
  wait_link_up(200000, relink);
  axi_ready_check[DieB] = 1;
  credit_expect(DieB, new_head, new_data, new_pool, new_head, new_data, new_pool, 0, "after the cold link-up");

  // the stalled response class now holds exactly its reservation and cap of the kind that runs out first
  credit_fill(100, heads_mixed, data_mixed);
  if (heads_mixed != NewDataReserved + NewDataCap || data_mixed != NewDataReserved + NewDataCap)
    tb_error($sformatf("die B holds %0d heads and %0d data entries for stalled data responses, expected %0d of each",
                       heads_mixed, data_mixed, NewDataReserved + NewDataCap));
  credit_fill(0, heads_small, data_small);
  if (heads_small != NewHeadReserved + NewHeadCap || data_small != 0)
    tb_error($sformatf("die B holds %0d heads and %0d data entries for stalled one-slot responses, expected %0d and 0",
                       heads_small, data_small, NewHeadReserved + NewHeadCap));

  traffic(1, 1, 80, 80, 50, 0);
  axi_enable(1, 1);
  repeat (3000) @(posedge clk);
  axi_drain(40000);
  drain(20000);
  axi_counter_check();
  health_check(0);
  figures = $sformatf({"heads/data used at die B: stalled=%0d/%0d after_retrain=%0d/%0d new_credits_data=%0d/%0d ",
                       "new_credits_one_slot=%0d/%0d relink=%0d %s %s"}, heads_stalled, data_stalled, heads_retrain,
                      data_retrain, heads_mixed, data_mixed, heads_small, data_small, relink, axi_figures(),
                      traffic_figures());
endtask

// R10: MIXED AXI AND STREAM GOODPUT AT X16
// Die A writes and reads 64-beat bursts while both streams run saturated. Five-slot messages (stream beats,
// W beats one way, R beats the other) must fill at least 95% of three per flit in each direction.
task automatic test_axi_goodput();
  int unsigned start_data[NumDirs];
  int unsigned start_small;
  int unsigned start_flits[3];
  int unsigned start_link;
  longint unsigned start;
  real rate[NumDirs];
  bring_up(1'b0, 0, 1'b0, WIDTH_X16);
  g_die[0].u_axi_mgr.issue_pct = 100;
  g_die[0].u_axi_mgr.valid_pct = 100;
  g_die[0].u_axi_mgr.rready_pct = 100;
  g_die[0].u_axi_mgr.bready_pct = 100;
  g_die[0].u_axi_mgr.narrow_pct = 0;
  g_die[0].u_axi_mgr.fixed_pct = 0;
  g_die[0].u_axi_mgr.wrap_pct = 0;
  g_die[0].u_axi_mgr.err_pct = 0;
  g_die[0].u_axi_mgr.lock_pct = 0;
  g_die[0].u_axi_mgr.long_pct = 0;
  g_die[0].u_axi_mgr.full_strb_pct = 100;
  g_die[0].u_axi_mgr.min_len = 64;
  g_die[0].u_axi_mgr.max_len = 64;
  g_die[0].u_axi_mgr.page_aligned = 1;
  g_die[0].u_axi_mgr.window = 1 << 20;
  g_die[1].u_axi_mem.delay_max = 10;
  traffic(1, 0, 100, 100, 0, 1);
  axi_enable(1, 0);
  repeat (2000) @(posedge clk);
  start = cycle;
  start_data[0] = delivered(0, ChStream) + axi_model.w_far[0];
  start_data[1] = delivered(1, ChStream) + axi_model.r_beats[0];
  start_small = g_die[1].u_axi_mem.aw_taken + g_die[1].u_axi_mem.ar_taken;
  for (int k = 0; k < 3; k++) start_flits[k] = u_mon_ab.kinds[k];
  start_link = u_mon_ab.msgs_class[CLS_LINK];
  repeat (8000) @(posedge clk);
  rate[0] = real'(delivered(0, ChStream) + axi_model.w_far[0] - start_data[0]) / real'(cycle - start);
  rate[1] = real'(delivered(1, ChStream) + axi_model.r_beats[0] - start_data[1]) / real'(cycle - start);
  figures = $sformatf({"A>B five-slot=%.3f/cycle B>A five-slot=%.3f/cycle table=%.3f one-slot requests=%0d ",
                       "A>B flits payload=%0d idle=%0d control=%0d link_msgs=%0d stream A>B=%0d B>A=%0d %s"}, rate[0],
                      rate[1], RateTableBeats, g_die[1].u_axi_mem.aw_taken + g_die[1].u_axi_mem.ar_taken - start_small,
                      u_mon_ab.kinds[0] - start_flits[0], u_mon_ab.kinds[1] - start_flits[1],
                      u_mon_ab.kinds[2] - start_flits[2], u_mon_ab.msgs_class[CLS_LINK] - start_link,
                      delivered(0, ChStream), delivered(1, ChStream), axi_figures());
  for (int d = 0; d < NumDirs; d++)
    if (rate[d] < 0.95 * RateTableBeats)
      tb_error($sformatf("%s: %.3f five-slot messages per cycle, table %.3f", dir_name(d), rate[d], RateTableBeats));
  axi_drain(40000);
  drain(20000);
  health_check(1);
endtask

// ONE DIE'S RESET UNDER FULL TRAFFIC
// Every agent of the reset die offers a transfer in the first cycle at_step the release of rst_ni, and the
// port checks hold every ready low until the logic behind it is out of reset and the link is up.
task automatic test_axi_die_reset(input int unsigned die);
  int unsigned peer;
  int unsigned first_offers;
  int unsigned baseline[NumDirs];
  logic [31:0] aborted[NumDies];
  longint unsigned relink;
  peer = 1 - die;
  bring_up(1'b1, 2, 1'b1, WIDTH_X16);
  axi_randomize();
  traffic(1, 1, 80, 70, 50, 0);
  axi_enable(1, 1);
  repeat (3000 + $urandom % 500) @(posedge clk);
  traffic(1, 1, 100, 70, 50, 0);
  reset_die(die, 20 + $urandom % 20);
  traffic(1, 1, 80, 70, 50, 0);
  first_offers = (die == DieA) ? g_die[0].u_axi_mgr.first_offers : g_die[1].u_axi_mgr.first_offers;
  if (first_offers != 2)
    tb_error($sformatf("die %s: %0d AXI requests shown in the first cycle after reset, expected a read and a write",
                       die_name(die), first_offers));
  wait_link_down(peer, 20000);
  wait_link_up(200000, relink);
  for (int d = 0; d < NumDirs; d++) baseline[d] = axi_done(d);
  repeat (5000) @(posedge clk);
  axi_drain(40000);
  drain(20000);
  for (int d = 0; d < NumDirs; d++)
    if (axi_done(d) < baseline[d] + 100)
      tb_error($sformatf("%s axi: %0d transactions completed after the cold link-up", dir_name(d),
                         axi_done(d) - baseline[d]));
  for (int d = 0; d < NumDies; d++) begin
    reg_read(d, RegCntAborted, aborted[d]);
    if (aborted[d] != model.aborted[1-d])
      tb_error($sformatf("die %s: aborted counter %0d, %0d abort beats seen on its m_axis", die_name(d),
                         aborted[d], model.aborted[1-d]));
  end
  axi_counter_check();
  health_check(0);
  figures = $sformatf("die=%s relink=%0d lost_txns=%0d first_cycle_axi=%0d %s %s %s", die_name(die), relink,
                      axi_model.lost_txns[die], first_offers, axi_figures(), traffic_figures(), phy_figures());
endtask

// LINK DOWN FOR GOOD
// Die A clears CTRL.link_en with reads and writes of its own open. They end with SLVERR at once, and requests
// taken while the link stays down are answered with SLVERR as well. After the link is enabled again both dies
// come up cold and traffic runs normally.
// The write of link_en takes effect at its completing edge and the link state follows at the next edge, so
// die A is down for good from the second cycle after that edge. From then on the only responses without SLVERR
// allowed on die A are the R beat and the B already on its subordinate port in that entry cycle.
longint unsigned down_entry;
bit down_watch;
int unsigned down_reads_ok;
int unsigned down_writes_ok;
int unsigned down_late_shown;
string down_text;

// Samples at the falling edge, where the port holds the values of the cycle, and notes for every normal
// completion the cycle its beat first appeared.
task automatic down_watcher();
  longint unsigned r_since;
  longint unsigned b_since;
  bit r_shown;
  bit b_shown;
  r_shown = 0;
  b_shown = 0;
  r_since = 0;
  b_since = 0;
  while (down_watch) begin
    @(negedge clk);
    if (g_die[0].s_rvalid === 1'b1 && !r_shown) begin
      r_shown = 1;
      r_since = cycle;
    end
    if (g_die[0].s_bvalid === 1'b1 && !b_shown) begin
      b_shown = 1;
      b_since = cycle;
    end
    if (cycle >= down_entry && g_die[0].s_rvalid === 1'b1 && g_die[0].s_rready === 1'b1 &&
        g_die[0].s_rresp !== AxiSlvErr) begin
      if (g_die[0].s_rlast === 1'b1) down_reads_ok++;
      if (r_since > down_entry) down_late_shown++;
      down_text = {down_text, $sformatf(" R id=%02h last=%0b shown %0d taken %0d", g_die[0].s_rid,
                                        g_die[0].s_rlast, r_since, cycle)};
    end
    if (cycle >= down_entry && g_die[0].s_bvalid === 1'b1 && g_die[0].s_bready === 1'b1 &&
        g_die[0].s_bresp !== AxiSlvErr) begin
      down_writes_ok++;
      if (b_since > down_entry) down_late_shown++;
      down_text = {down_text, $sformatf(" B id=%02h shown %0d taken %0d", g_die[0].s_bid, b_since, cycle)};
    end
    if (g_die[0].s_rvalid === 1'b1 && g_die[0].s_rready === 1'b1) r_shown = 0;
    if (g_die[0].s_bvalid === 1'b1 && g_die[0].s_bready === 1'b1) b_shown = 0;
  end
endtask

task automatic test_axi_link_down();
  logic [31:0] value;
  longint unsigned start;
  longint unsigned relink;
  int unsigned open_at_disable;
  int unsigned slverr_at_disable;
  int unsigned ok_at_disable;
  int unsigned ok_while_down;
  int unsigned answered_down;
  int unsigned done_before;
  bring_up(1'b0, 0, 1'b0, WIDTH_X16);
  g_die[1].u_axi_mem.delay_min = 300;
  g_die[1].u_axi_mem.delay_max = 900;
  axi_enable(1, 0);
  repeat (2000) @(posedge clk);
  open_at_disable = axi_model.outstanding(0);

  // down for good: requests are taken and answered with SLVERR
  axi_ready_check[DieA] = 0;
  axi_ready_check[DieB] = 0;
  axi_model.link_disabled(DieA);
  ok_at_disable = axi_done(0);
  down_entry = '1;
  down_watch = 1;
  down_reads_ok = 0;
  down_writes_ok = 0;
  down_late_shown = 0;
  down_text = "";
  fork
    down_watcher();
  join_none
  reg_write(DieA, RegCtrl, ctrl_value(1'b0, WIDTH_X16, 1'b0));
  // the write returns at the falling edge after its completing edge
  down_entry = cycle + 1;
  slverr_at_disable = axi_model.reads_slverr[0] + axi_model.writes_slverr[0];
  reg_read(DieA, RegStatus, value);
  if (!value[StatusAxiDown] || value[StatusStateLsb+:4] != 4'(LS_DISABLED))
    tb_error($sformatf("die A: STATUS %08h after clearing link_en, expected disabled with axi_down", value));
  repeat (20) @(posedge clk);
  reg_read(DieA, RegStatus, value);
  if (!value[StatusAxiDown])
    tb_error($sformatf("die A: STATUS %08h 20 cycles after clearing link_en, expected axi_down", value));
  repeat (3000) @(posedge clk);
  answered_down = axi_model.reads_slverr[0] + axi_model.writes_slverr[0] - slverr_at_disable;
  if (axi_model.reads_slverr[0] + axi_model.writes_slverr[0] < open_at_disable + 20)
    tb_error($sformatf("die A: %0d SLVERR completions while down for good, %0d were open and new requests came",
                       axi_model.reads_slverr[0] + axi_model.writes_slverr[0], open_at_disable));
  if (down_late_shown != 0 || down_reads_ok > 1 || down_writes_ok > 1)
    tb_error($sformatf({"die A: %0d reads and %0d writes completed normally after entry to link down for good ",
                        "at cycle %0d, %0d responses first shown after that cycle:%s"}, down_reads_ok,
                       down_writes_ok, down_entry, down_late_shown, down_text));
  g_die[0].u_axi_mgr.enable = 0;
  start = cycle;
  while (axi_model.outstanding(0) != 0 && cycle - start < 20000) @(posedge clk);
  if (axi_model.outstanding(0) != 0)
    tb_error($sformatf("die A: %0d transactions still open while down for good", axi_model.outstanding(0)));

  // enabled again: a cold link-up, then normal service
  down_watch = 0;
  ok_while_down = axi_done(0) - ok_at_disable;
  reg_write(DieA, RegCtrl, ctrl_value(1'b1, WIDTH_X16, 1'b0));
  wait_link_up(200000, relink);
  axi_model.force_cold[0] = 0;
  axi_model.force_cold[1] = 0;
  reg_read(DieA, RegStatus, value);
  if (value[StatusAxiDown]) tb_error($sformatf("die A: STATUS %08h with axi_down after the link-up", value));
  g_die[1].u_axi_mem.delay_min = 2;
  g_die[1].u_axi_mem.delay_max = 40;
  done_before = axi_done(0) + axi_done(1);
  axi_enable(1, 1);
  repeat (4000) @(posedge clk);
  axi_drain(40000);
  if (axi_done(0) + axi_done(1) < done_before + 200)
    tb_error($sformatf("axi: %0d transactions completed after the link came back", axi_done(0) + axi_done(1) - done_before));
  axi_counter_check();
  health_check(0);
  figures = $sformatf("open_at_disable=%0d normal_before_entry=%0d normal_after_entry r/w=%0d/%0d answered_while_down=%0d relink=%0d after=%0d %s",
                      open_at_disable, ok_while_down - down_reads_ok - down_writes_ok, down_reads_ok,
                      down_writes_ok, answered_down, relink, axi_done(0) + axi_done(1) - done_before, axi_figures());
endtask

// RESPONSES DROPPED BY THE MANAGER PORT
// Die B's memory answers only well after the cold link-up that die A's reset causes, so every response it
// gives for die A's old requests is taken while die B's manager port drains, and CNT_AXI_RESP_DROP of die B
// must count each R beat and B exactly.
task automatic test_axi_resp_drop();
  longint unsigned start;
  longint unsigned relink;
  int unsigned given_before;
  int unsigned given_after;
  logic [31:0] dropped;
  bring_up(1'b0, 0, 1'b0, WIDTH_X16);
  g_die[1].u_axi_mem.delay_min = 4000;
  g_die[1].u_axi_mem.delay_max = 6000;
  g_die[0].u_axi_mgr.issue_pct = 100;
  g_die[0].u_axi_mgr.max_reads = AxiTrackers;
  g_die[0].u_axi_mgr.max_writes = AxiTrackers;
  g_die[0].u_axi_mgr.valid_pct = 100;
  g_die[0].u_axi_mgr.max_len = 8;
  g_die[0].u_axi_mgr.long_pct = 0;
  g_die[0].u_axi_mgr.err_pct = 0;
  axi_enable(1, 0);
  start = cycle;
  while ((axi_model.rd_out[0].size() < AxiTrackers || axi_model.wr_out[0].size() < AxiTrackers) &&
         cycle - start < 20000)
    @(posedge clk);
  axi_enable(0, 0);
  repeat (100) @(posedge clk);
  given_before = g_die[1].u_axi_mem.r_given + g_die[1].u_axi_mem.b_given;

  reset_die(DieA, 20);
  wait_link_up(200000, relink);
  start = cycle;
  while (!g_die[1].u_axi_mem.quiet() && cycle - start < 20000) @(posedge clk);
  repeat (200) @(posedge clk);
  given_after = g_die[1].u_axi_mem.r_given + g_die[1].u_axi_mem.b_given - given_before;
  reg_read(DieB, RegCntRespDrop, dropped);
  if (given_before != 0) tb_error($sformatf("die B's memory answered %0d times before the reset", given_before));
  if (given_after == 0) tb_error("die B's memory gave no response after the reset of die A");
  if (dropped != given_after)
    tb_error($sformatf("die B: CNT_AXI_RESP_DROP %0d, its memory gave %0d R beats and B responses while draining",
                       dropped, given_after));

  // then normal service
  g_die[1].u_axi_mem.delay_min = 2;
  g_die[1].u_axi_mem.delay_max = 40;
  axi_enable(1, 1);
  repeat (3000) @(posedge clk);
  axi_drain(40000);
  axi_counter_check();
  health_check(0);
  figures = $sformatf("responses_drained=%0d CNT_AXI_RESP_DROP_B=%0d relink=%0d %s", given_after, dropped, relink,
                      axi_figures());
endtask
