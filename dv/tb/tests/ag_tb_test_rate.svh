// one-slot coherence messages back to back
task automatic test_small_messages(input width_e max_width);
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
  traffic(0, 1, 100, 90, 0, 0);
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
