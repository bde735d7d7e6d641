// STALLED WRITE DATA AT THE FAR MANAGER PORT
// Die B's memory holds WREADY low while both dies run AXI reads and writes, streams and coherence traffic on
// a 40-cycle wire. The stalled W class backs up its own AW and B, so those three are left out of the rate
// check. Every other class in both directions must keep at least half its rate before the stall in every
// window of the stall, and everything must complete once W is taken again.
localparam int unsigned WStallClasses = 17;
localparam int unsigned WStallFreeWindows = 2;
localparam int unsigned WStallWindows = 4;

typedef int unsigned wstall_count_t[WStallClasses];

function automatic string wstall_name(input int unsigned k);
  case (k)
    0: return "A>B stream";
    1: return "A>B coh_req";
    2: return "A>B coh_snp";
    3: return "A>B coh_rsp";
    4: return "A>B AR";
    5: return "B>A R beats";
    6: return "B>A stream";
    7: return "B>A coh_req";
    8: return "B>A coh_snp";
    9: return "B>A coh_rsp";
    10: return "B>A AR";
    11: return "B>A W beats";
    12: return "A>B R beats";
    13: return "A>B B";
    14: return "A>B W beats";
    15: return "A>B AW";
    16: return "B>A B";
    default: return "?";
  endcase
endfunction

// the last three are the stalled class and the two it holds back
function automatic bit wstall_checked(input int unsigned k);
  return k < 14;
endfunction

function automatic wstall_count_t wstall_sample();
  wstall_count_t count;
  count[0] = delivered(0, ChStream);
  count[1] = delivered(0, ChReq);
  count[2] = delivered(0, ChSnp);
  count[3] = delivered(0, ChRsp);
  count[4] = g_die[1].u_axi_mem.ar_taken;
  count[5] = axi_model.r_beats[0];
  count[6] = delivered(1, ChStream);
  count[7] = delivered(1, ChReq);
  count[8] = delivered(1, ChSnp);
  count[9] = delivered(1, ChRsp);
  count[10] = g_die[0].u_axi_mem.ar_taken;
  count[11] = axi_model.w_far[1];
  count[12] = axi_model.r_beats[1];
  count[13] = axi_model.writes_ok[1] + axi_model.writes_err[1] + axi_model.writes_slverr[1];
  count[14] = axi_model.w_far[0];
  count[15] = g_die[1].u_axi_mem.aw_taken;
  count[16] = axi_model.writes_ok[0] + axi_model.writes_err[0] + axi_model.writes_slverr[0];
  return count;
endfunction

task automatic wstall_window(input int unsigned length, output wstall_count_t step);
  wstall_count_t at_start;
  wstall_count_t at_end;
  at_start = wstall_sample();
  repeat (length) @(posedge clk);
  at_end = wstall_sample();
  for (int k = 0; k < WStallClasses; k++) step[k] = at_end[k] - at_start[k];
endtask

function automatic string wstall_rates(input wstall_count_t during, input wstall_count_t unstalled,
                                       input int unsigned window);
  string text;
  text = "";
  for (int k = 0; k < WStallClasses; k++)
    text = {text, $sformatf("%s%s %.3f, %.3f", (k == 0) ? "" : "; ", wstall_name(k), real'(during[k]) / real'(window),
                            real'(unstalled[k]) / real'(window))};
  return text;
endfunction

task automatic test_axi_w_stall(input width_e max_width);
  int unsigned window;
  wstall_count_t step;
  wstall_count_t free_run;
  wstall_count_t stall_min;
  wstall_count_t after;
  int unsigned writes_open;
  int unsigned heads;
  int unsigned data;
  int unsigned data_most;
  string text;
  window = (max_width == WIDTH_X16) ? 2000 : 4000;
  bring_up_longest(max_width);

  // all traffic, with a wide address range so that reads rarely wait for a stalled write to the same bytes
  traffic(1, 1, 100, 100, 30, 0);
  g_die[0].u_axi_mgr.window = 262144;
  g_die[1].u_axi_mgr.window = 262144;
  axi_enable(1, 1);
  repeat (1500) @(posedge clk);

  // rate before the stall, per window
  for (int k = 0; k < WStallClasses; k++) free_run[k] = 0;
  for (int w = 0; w < WStallFreeWindows; w++) begin
    wstall_window(window, step);
    for (int k = 0; k < WStallClasses; k++) free_run[k] += step[k];
  end
  for (int k = 0; k < WStallClasses; k++) free_run[k] /= WStallFreeWindows;
  for (int k = 0; k < WStallClasses; k++)
    if (free_run[k] == 0)
      tb_error($sformatf("%s made no progress in %0d cycles before the stall", wstall_name(k), window));

  // W held at die B, settled until the queues behind it are full
  g_die[1].u_axi_mem.w_ready_pct = 0;
  repeat (window / 2) @(posedge clk);
  for (int k = 0; k < WStallClasses; k++) stall_min[k] = '1;
  data_most = 0;
  for (int w = 0; w < WStallWindows; w++) begin
    wstall_window(window, step);
    store_used(DieB, heads, data);
    if (data > data_most) data_most = data;
    for (int k = 0; k < WStallClasses; k++) if (step[k] < stall_min[k]) stall_min[k] = step[k];
    if (step[14] != 0) tb_error($sformatf("die B's memory took %0d W beats with WREADY held low", step[14]));
    for (int k = 0; k < WStallClasses; k++)
      if (wstall_checked(k) && 2 * step[k] < free_run[k])
        tb_error($sformatf({"%s at %.3f per cycle in window %0d of the W stall, %.3f before it. Per cycle in ",
                            "this window, before: %s"}, wstall_name(k), real'(step[k]) / real'(window), w,
                           real'(free_run[k]) / real'(window), wstall_rates(step, free_run, window)));
  end
  writes_open = axi_model.wr_out[0].size();
  if (writes_open != AxiTrackers)
    tb_error($sformatf("die A holds %0d writes at the end of the W stall, the stall must fill all %0d trackers",
                       writes_open, AxiTrackers));

  // W taken again, and every class moves
  g_die[1].u_axi_mem.w_ready_pct = 100;
  wstall_window(window, after);
  for (int k = 0; k < WStallClasses; k++)
    if (after[k] == 0)
      tb_error($sformatf("%s made no progress in %0d cycles after the W stall", wstall_name(k), window));

  text = "";
  for (int k = 0; k < WStallClasses; k++)
    text = {text, $sformatf("%s %0d/%0d/%0d, ", wstall_name(k), free_run[k], stall_min[k], after[k])};
  figures = $sformatf("x%0d per %0d cycles before/stalled min/after: %swrites_open=%0d B_data_used_max=%0d %s %s",
                      width_lanes(max_width), window, text, writes_open, data_most, longest_figures(),
                      axi_figures());
  axi_drain(60000);
  drain(20000);
  axi_counter_check();
  health_check(1);
endtask
