// one-slot coherence messages back to back
task automatic test_small_messages(input width_e max_width, input bit measure_rate);
  int unsigned cap;
  int unsigned start_msgs;
  longint unsigned start;
  int unsigned window;
  real rate;
  real target;
  cap = int'(width_msg_cap(max_width));
  window = 8000;
  bring_up(1'b0, 0, 1'b0, max_width);
  check_link_shape(width_lanes(max_width));
  traffic(0, 1, 100, measure_rate ? 100 : 90, 0, 0);
  repeat (1000) @(posedge clk);
  start = cycle;
  start_msgs = coh_delivered(0);
  repeat (window) @(posedge clk);
  rate = real'(coh_delivered(0) - start_msgs) / real'(cycle - start);
  target = real'(cap) / real'(width_cycles(max_width));
  figures = $sformatf("width=x%0d rate=%.3f/cycle table=%.3f full_flits=%0d longest_run=%0d msgs_per_flit=%s %s %s",
                      width_lanes(max_width), rate, target, u_mon_ab.full_flits, u_mon_ab.max_full_run,
                      histogram(), traffic_figures(), wire_figures());
  drain(20000);
  if (u_mon_ab.max_msgs != cap || u_mon_ab.full_flits == 0 || u_mon_ab.max_full_run < 2)
    tb_error($sformatf("wire A>B: at most %0d messages per flit, %0d full flits, longest run %0d, cap %0d",
                       u_mon_ab.max_msgs, u_mon_ab.full_flits, u_mon_ab.max_full_run, cap));
  if (measure_rate && rate < 0.95 * target)
    tb_error($sformatf("one-slot rate %.3f per cycle, table %.3f", rate, target));
  health_check(1);
endtask

function automatic string histogram();
  string text;
  text = "";
  for (int i = 0; i <= 15; i++)
    if (u_mon_ab.msgs_per_flit[i] != 0) text = {text, $sformatf("%0d:%0d,", i, u_mon_ab.msgs_per_flit[i])};
  return text;
endfunction

// stream goodput at x16
task automatic test_goodput();
  int unsigned start_beats;
  longint unsigned start;
  real rate;
  bring_up(1'b0, 0, 1'b0, WIDTH_X16);
  check_link_shape(16);
  traffic(1, 0, 100, 100, 0, 1);
  repeat (1000) @(posedge clk);
  start = cycle;
  start_beats = delivered(0, ChStream);
  repeat (8000) @(posedge clk);
  rate = real'(delivered(0, ChStream) - start_beats) / real'(cycle - start);
  figures = $sformatf("goodput=%.3f beats/cycle (%.2f Gb/s) table=0.750 (122.88 Gb/s) %s", rate,
                      rate * 512.0 * 0.32, traffic_figures());
  drain(20000);
  if (rate < 0.95 * 0.75) tb_error($sformatf("stream goodput %.3f beats per cycle, table 0.750", rate));
  health_check(1);
endtask

// A stalled response port stops only itself: request and snoop keep at least half the pace they had
// before the stall, when they shared the flits with the response class.
task automatic test_coh_stall();
  int unsigned start[NumChans];
  int unsigned ahead[NumChans];
  int unsigned stalled[NumChans];
  bring_up(1'b0, 0, 1'b0, WIDTH_X16);
  traffic(0, 1, 100, 100, 30, 0);
  repeat (1000) @(posedge clk);
  for (int c = 0; c < NumChans; c++) start[c] = delivered(0, c);
  repeat (4000) @(posedge clk);
  for (int c = 0; c < NumChans; c++) ahead[c] = delivered(0, c) - start[c];
  g_die[1].g_coh[2].u_sink.ready_pct = 0;
  repeat (1000) @(posedge clk);
  for (int c = 0; c < NumChans; c++) start[c] = delivered(0, c);
  repeat (4000) @(posedge clk);
  for (int c = 0; c < NumChans; c++) stalled[c] = delivered(0, c) - start[c];
  figures = $sformatf("per 4000 cycles before/during stall: req=%0d/%0d snp=%0d/%0d rsp=%0d/%0d %s", ahead[ChReq],
                      stalled[ChReq], ahead[ChSnp], stalled[ChSnp], ahead[ChRsp], stalled[ChRsp], traffic_figures());
  if (stalled[ChRsp] != 0)
    tb_error($sformatf("A>B coh_rsp delivered %0d messages with its ready held low", stalled[ChRsp]));
  if (2 * stalled[ChReq] < ahead[ChReq] || 2 * stalled[ChSnp] < ahead[ChSnp])
    tb_error($sformatf({"A>B request and snoop moved %0d and %0d messages in 4000 cycles behind a stalled ",
                        "response port, %0d and %0d before the stall"}, stalled[ChReq], stalled[ChSnp], ahead[ChReq],
                       ahead[ChSnp]));
  g_die[1].g_coh[2].u_sink.ready_pct = 100;
  drain(20000);
  health_check(1);
endtask

