// CREDIT LINK MESSAGES UNDER DETERMINISTIC STREAMS
// Both dies send flagged streams, coherence at half rate with data half of the time and a little AXI
// traffic. The wire monitors check every credit link message against the credits owed for the messages the
// sending die's ports delivered (see OWED CREDITS in the monitor).
//
// With the reset credits no counter comes near half of what a die advertises, and link messages go out for
// spare room only. For the urgent case the shared caps of every class but the stream are set to zero on both
// dies, so that two credits owed on a code make a link message urgent. The stream keeps its reset credits,
// so that its flagged beats stay on time.
localparam int unsigned LinkCreditWire = 4;
localparam int unsigned LinkCreditCycles = 20000;
localparam int unsigned LinkCreditLeast = 100;   // link messages checked per direction

// head and data caps of every class but the stream on both dies, applied at a cold link-up
task automatic link_credit_caps(input int unsigned cap);
  logic [31:0] value;
  longint unsigned relink;
  for (int d = 0; d < NumDies; d++) reg_write(d, RegCtrl, det_ctrl(d, 1'b0, 1'b0));
  wait_link_down(DieA, 20000);
  wait_link_down(DieB, 20000);
  for (int d = 0; d < NumDies; d++)
    for (int c = 0; c < NumClasses; c++)
      for (int k = 0; k < 2; k++) begin
        if (c == int'(CLS_STREAM) || (k == 1 && !SpecDataClasses[c])) continue;
        reg_read(d, RegCredit0 + 12'(16 * c + 4 * k), value);
        value[24:16] = 9'(cap);
        reg_write(d, RegCredit0 + 12'(16 * c + 4 * k), value);
      end
  for (int d = 0; d < NumDies; d++) reg_write(d, RegCtrl, det_ctrl(d, 1'b1, 1'b0));
  wait_link_up(200000, relink);
  det_wait_synced(20000);
  check_link_shape(width_lanes(det_width));
  for (int d = 0; d < NumDies; d++)
    for (int c = 0; c < NumClasses; c++)
      for (int k = 0; k < 2; k++) begin
        if (c == int'(CLS_STREAM)) continue;
        reg_read(d, RegCredit0 + 12'(16 * c + 8 + 4 * k), value);
        if (value[24:16] != ((k == 0 || SpecDataClasses[c]) ? 9'(cap) : 9'd0))
          tb_error($sformatf("die %s: class %0d %s cap advertised as %0d after the cold link-up, written %0d",
                             die_name(d), c, (k == 0) ? "head" : "data", value[24:16], cap));
      end
endtask

// Urgency comes at half the reservation plus cap that the sending die advertises for the class and kind.
task automatic link_credit_urgency(input int unsigned die);
  logic [31:0] value;
  int unsigned count;
  for (int k = 0; k < NumCreditCodes; k++) begin
    if (k < NumClasses) reg_read(die, RegCredit0 + 12'(16 * k + 8), value);
    else reg_read(die, RegCredit0 + 12'(16 * (k - 3) + 12), value);
    count = (int'(value[8:0]) + int'(value[24:16])) / 2;
    if (count == 0) count = 1;
    if (die == DieA) u_mon_ab.owed_urgency[k] = count;
    else u_mon_ba.owed_urgency[k] = count;
  end
endtask

task automatic test_link_credit(input width_e width, input int cap);
  bit allowed[NumDies];
  string largest_text[NumDirs];
  string urgency_text;

  det_bring_up(width, LinkCreditWire);
  if (cap >= 0) link_credit_caps(cap);
  for (int d = 0; d < NumDies; d++) begin
    det_program(d, 1'b0, 1'b1, allowed[d]);
    if (!allowed[d])
      tb_error($sformatf("die %s: TRAINED_MIN %0d above 64 on a %0d-cycle wire", die_name(d), det_tm[d],
                         LinkCreditWire));
    link_credit_urgency(d);
  end
  u_mon_ab.owed_check = 1;
  u_mon_ba.owed_check = 1;
  det_mode(DieA, 1'b1);
  det_mode(DieB, 1'b1);
  det_open_check(DieA);
  det_open_check(DieB);

  // traffic
  traffic(1, 1, 50, 100, 50, 1);
  g_die[0].u_stream_src.valid_pct = 100;
  g_die[1].u_stream_src.valid_pct = 100;
  g_die[0].u_axi_mgr.issue_pct = 3;
  g_die[1].u_axi_mgr.issue_pct = 3;
  g_die[0].u_axi_mgr.err_pct = 0;
  g_die[1].u_axi_mgr.err_pct = 0;
  axi_enable(1, 1);
  // spare-room link messages are rarer than urgent ones, so the run with the reset credits is twice as long
  repeat ((cap < 0) ? 2 * LinkCreditCycles : LinkCreditCycles) @(posedge clk);
  det_stop();

  // figures and the amount checked
  urgency_text = "";
  for (int k = 0; k < NumCreditCodes; k++) begin
    largest_text[0] = {largest_text[0], $sformatf("%s%0d", (k == 0) ? "" : ",", u_mon_ab.owed_largest[k])};
    largest_text[1] = {largest_text[1], $sformatf("%s%0d", (k == 0) ? "" : ",", u_mon_ba.owed_largest[k])};
    urgency_text = {urgency_text, $sformatf("%s%0d", (k == 0) ? "" : ",", u_mon_ab.owed_urgency[k])};
  end
  figures = $sformatf({"x%0d cap=%0d link messages A>B=%0d B>A=%0d pair checks A>B=%0d B>A=%0d urgent A>B=%0d ",
                       "B>A=%0d (from %s) largest counts A>B %s B>A %s %s %s"}, width_lanes(width), cap,
                      u_mon_ab.owed_messages, u_mon_ba.owed_messages, u_mon_ab.pair_checked,
                      u_mon_ba.pair_checked, u_mon_ab.owed_urgent, u_mon_ba.owed_urgent, urgency_text,
                      largest_text[0], largest_text[1], det_figures(), traffic_figures());
  if (u_mon_ab.owed_messages < LinkCreditLeast || u_mon_ba.owed_messages < LinkCreditLeast ||
      u_mon_ab.pair_checked < LinkCreditLeast || u_mon_ba.pair_checked < LinkCreditLeast)
    tb_error($sformatf("only %0d and %0d link messages and %0d and %0d pair checks A>B and B>A, at least %0d each",
                       u_mon_ab.owed_messages, u_mon_ba.owed_messages, u_mon_ab.pair_checked,
                       u_mon_ba.pair_checked, LinkCreditLeast));
  if (cap >= 0 && (u_mon_ab.owed_urgent == 0 || u_mon_ba.owed_urgent == 0))
    tb_error($sformatf("%0d and %0d credit link messages A>B and B>A carry an urgent count (%s), at least one each",
                       u_mon_ab.owed_urgent, u_mon_ba.owed_urgent, urgency_text));
  det_late_check();
  health_check(1);
endtask
