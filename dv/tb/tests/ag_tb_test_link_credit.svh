// CREDIT LINK MESSAGES UNDER DETERMINISTIC STREAMS
// Both dies send flagged streams, coherence at half rate with data half of the time and a little AXI
// traffic. The stream keeps its slots in every flit, so header returns fall behind and credit link messages
// go out, many of them urgent. The wire monitors check every link message against the credits owed for the
// messages the sending die's ports delivered (see OWED CREDITS in the monitor).
localparam int unsigned LinkCreditWire = 4;
localparam int unsigned LinkCreditCycles = 20000;
localparam int unsigned LinkCreditLeast = 100;   // link messages checked per direction
localparam int unsigned LinkCreditUrgentHead = (4 + 140) / 2;  // half the reset reservation and cap

task automatic test_link_credit(input width_e width);
  bit allowed[NumDies];
  int unsigned largest[NumDirs];
  string largest_text[NumDirs];

  det_bring_up(width, LinkCreditWire);
  for (int d = 0; d < NumDies; d++) begin
    det_program(d, 1'b0, 1'b1, allowed[d]);
    if (!allowed[d]) tb_error($sformatf("die %s: TRAINED_MIN %0d above 64 on a %0d-cycle wire", die_name(d), det_tm[d],
                                        LinkCreditWire));
  end
  u_mon_ab.owed_check = 1;
  u_mon_ba.owed_check = 1;
  det_mode(DieA, 1'b1);
  det_mode(DieB, 1'b1);
  det_open_check(DieA);
  det_open_check(DieB);

  traffic(1, 1, 50, 100, 50, 1);
  g_die[0].u_stream_src.valid_pct = 100;
  g_die[1].u_stream_src.valid_pct = 100;
  g_die[0].u_axi_mgr.issue_pct = 3;
  g_die[1].u_axi_mgr.issue_pct = 3;
  g_die[0].u_axi_mgr.err_pct = 0;
  g_die[1].u_axi_mgr.err_pct = 0;
  axi_enable(1, 1);
  repeat (LinkCreditCycles) @(posedge clk);
  det_stop();

  for (int d = 0; d < NumDirs; d++) begin
    largest[d] = 0;
    largest_text[d] = "";
    for (int k = 0; k < NumCreditCodes; k++) begin
      if (d == 0 && u_mon_ab.owed_largest[k] > largest[d]) largest[d] = u_mon_ab.owed_largest[k];
      if (d == 1 && u_mon_ba.owed_largest[k] > largest[d]) largest[d] = u_mon_ba.owed_largest[k];
      largest_text[d] = {largest_text[d], $sformatf("%s%0d", (k == 0) ? "" : ",",
                                                    (d == 0) ? u_mon_ab.owed_largest[k] : u_mon_ba.owed_largest[k])};
    end
  end
  if (u_mon_ab.owed_messages < LinkCreditLeast || u_mon_ba.owed_messages < LinkCreditLeast)
    tb_error($sformatf("only %0d and %0d credit link messages checked A>B and B>A, at least %0d each",
                       u_mon_ab.owed_messages, u_mon_ba.owed_messages, LinkCreditLeast));
  det_late_check();
  health_check(1);
  figures = $sformatf({"x%0d link messages A>B=%0d B>A=%0d short A>B=%0d B>A=%0d largest counts A>B %s B>A %s ",
                       "(urgent from %0d on a head code) %s %s"}, width_lanes(width), u_mon_ab.owed_messages,
                      u_mon_ba.owed_messages, u_mon_ab.owed_failures, u_mon_ba.owed_failures, largest_text[0],
                      largest_text[1], LinkCreditUrgentHead, det_figures(), traffic_figures());
endtask
