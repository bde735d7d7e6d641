// WEIGHTED ROUND ROBIN OVER ONE- AND FIVE-SLOT CLASSES
// Die A keeps W, R, the stream and the three coherence classes without data waiting at every pick, with every
// far port ready. A five-slot message that does not fit the room left in the flit waits for the next flit
// with its picks, so each round still gives every waiting class its weight w of picks (1 for a weight of 0),
// out of S, the sum over those classes. AW waits now and then and takes picks of its own, which leave the
// others' picks per round unchanged, so it is counted in neither n nor N.
//
// Share. The picks of the waiting classes in the whole flits of a window hold k whole rounds and two part
// rounds, each with 0 to w picks of class c, so the count n of class c and the total N obey
// |n S - N w| <= 2 w S, as in the coherence-only test.
localparam int unsigned WrrMixedWindow = 8000;
localparam int unsigned WrrMixedSettle = 2000;
localparam int unsigned WrrMixedWire = 4;
localparam int unsigned WrrMixedWrite = 256;   // W beats per burst
localparam int unsigned WrrMixedRead = 64;     // R beats per burst
localparam int unsigned WrrMixedLatency = 2;   // memory cycles to the first R beat
localparam int unsigned WrrMixedNarrow = 4;    // 16-byte beats, so 256 beats fill one 4 KB page

typedef int unsigned wrr_weights_t[9];

task automatic wrr_mixed_phase(input wrr_weights_t weight, inout string text);
  int unsigned classes[6];
  logic [31:0] weight0;
  logic [31:0] weight1;
  logic [31:0] value;
  int unsigned picks;
  int unsigned sum;
  int unsigned first[16];
  int unsigned count[16];
  int unsigned held[16];
  int unsigned total;
  int unsigned cls;
  longint excess;
  string weights_text;

  classes = '{int'(CLS_W), int'(CLS_R), int'(CLS_STREAM), int'(CLS_CREQ), int'(CLS_CSNP), int'(CLS_CRSP)};
  weight0 = '0;
  for (int c = 0; c < 8; c++) weight0[4*c+:4] = 4'(weight[c]);
  weight1 = 32'(4'(weight[8]));
  reg_write(DieA, RegWeight0, weight0);
  reg_write(DieA, RegWeight1, weight1);
  reg_read(DieA, RegWeight0, value);
  if (value != weight0) tb_error($sformatf("die A: WEIGHT0 reads %08h, written %08h", value, weight0));
  reg_read(DieA, RegWeight1, value);
  if (value != weight1) tb_error($sformatf("die A: WEIGHT1 reads %08h, written %08h", value, weight1));
  weights_text = $sformatf("%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d", weight[0], weight[1], weight[2], weight[3],
                           weight[4], weight[5], weight[6], weight[7], weight[8]);
  repeat (WrrMixedSettle) @(posedge clk);

  // one window, with the cycles in which each source is held at die A's port
  for (int c = 0; c < 16; c++) begin
    first[c] = u_mon_ab.msgs_new[c];
    held[c] = 0;
  end
  repeat (WrrMixedWindow) begin
    @(negedge clk);
    if (g_die[0].s_wvalid && !g_die[0].s_wready) held[CLS_W]++;
    if (g_die[0].m_rvalid && !g_die[0].m_rready) held[CLS_R]++;
    if (g_die[0].s_tvalid && !g_die[0].s_tready) held[CLS_STREAM]++;
    for (int c = 0; c < 3; c++) if (g_die[0].c_tx_valid[c] && !g_die[0].c_tx_ready[c]) held[int'(CLS_CREQ)+c]++;
  end
  for (int c = 0; c < 16; c++) count[c] = u_mon_ab.msgs_new[c] - first[c];
  sum = 0;
  total = 0;
  foreach (classes[i]) begin
    cls = classes[i];
    sum += (weight[cls] == 0) ? 1 : weight[cls];
    total += count[cls];
  end

  text = {text, $sformatf("weights %s: ", weights_text)};
  foreach (classes[i]) begin
    cls = classes[i];
    picks = (weight[cls] == 0) ? 1 : weight[cls];
    excess = longint'(count[cls]) * longint'(sum) - longint'(total) * longint'(picks);
    if (excess < 0) excess = -excess;
    if (excess > longint'(2 * picks * sum))
      tb_error($sformatf("weights %s: class %0d takes %0d of %0d picks, share %0d/%0d allows %0d to %0d", weights_text,
                         cls, count[cls], total, picks, sum,
                         (total * picks > 2 * picks * sum) ? (total * picks - 2 * picks * sum + sum - 1) / sum : 0,
                         (total * picks + 2 * picks * sum) / sum));
    text = {text, $sformatf("class %0d=%0d (expected %0d, held %0d%%) ", cls, count[cls],
                            (total * picks + sum / 2) / sum, 100 * held[cls] / WrrMixedWindow)};
  end
  text = {text, $sformatf("aw=%0d total=%0d; ", count[CLS_AW], total)};
endtask

task automatic test_wrr_mixed();
  wrr_weights_t weight;
  string text;
  bring_up_wire(WIDTH_X16, WrrMixedWire, 0);
  check_link_shape(16);

  // die A writes 256-beat bursts
  g_die[0].u_axi_mgr.issue_pct = 100;
  g_die[0].u_axi_mgr.read_pct = 0;
  g_die[0].u_axi_mgr.valid_pct = 100;
  g_die[0].u_axi_mgr.bready_pct = 100;
  g_die[0].u_axi_mgr.beat_size = WrrMixedNarrow;
  g_die[0].u_axi_mgr.min_len = WrrMixedWrite;
  g_die[0].u_axi_mgr.max_len = WrrMixedWrite;
  g_die[0].u_axi_mgr.long_pct = 0;
  g_die[0].u_axi_mgr.fixed_pct = 0;
  g_die[0].u_axi_mgr.wrap_pct = 0;
  g_die[0].u_axi_mgr.err_pct = 0;
  g_die[0].u_axi_mgr.lock_pct = 0;
  g_die[0].u_axi_mgr.page_aligned = 1;
  g_die[0].u_axi_mgr.window = 1 << 20;

  // die B reads 64-beat bursts from die A's memory
  g_die[1].u_axi_mgr.issue_pct = 100;
  g_die[1].u_axi_mgr.read_pct = 100;
  g_die[1].u_axi_mgr.valid_pct = 100;
  g_die[1].u_axi_mgr.rready_pct = 100;
  g_die[1].u_axi_mgr.beat_size = 6;
  g_die[1].u_axi_mgr.min_len = WrrMixedRead;
  g_die[1].u_axi_mgr.max_len = WrrMixedRead;
  g_die[1].u_axi_mgr.long_pct = 0;
  g_die[1].u_axi_mgr.fixed_pct = 0;
  g_die[1].u_axi_mgr.wrap_pct = 0;
  g_die[1].u_axi_mgr.err_pct = 0;
  g_die[1].u_axi_mgr.lock_pct = 0;
  g_die[1].u_axi_mgr.page_aligned = 1;
  g_die[1].u_axi_mgr.window = 1 << 20;
  g_die[0].u_axi_mem.delay_min = WrrMixedLatency;
  g_die[0].u_axi_mem.delay_max = WrrMixedLatency;

  // stream and coherence from die A only, every sink ready
  traffic(0, 0, 100, 100, 0, 1);
  g_die[0].u_stream_src.enable = 1;
  for (int c = 0; c < 3; c++) coh_source(DieA, c, 1'b1, 100, 0);
  axi_enable(1, 1);

  text = "";
  weight = '{3, 6, 0, 12, 0, 11, 4, 13, 0};
  wrr_mixed_phase(weight, text);
  weight = '{1, 9, 0, 2, 0, 5, 3, 0, 7};
  wrr_mixed_phase(weight, text);

  figures = {text, traffic_figures()};
  axi_drain(60000);
  drain(20000);
  health_check(1);
endtask
