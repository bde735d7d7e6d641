// CREDIT RETURNS IN PAYLOAD FLIT HEADERS
// Every port of both dies carries traffic at about 0.6 on a short wire with the reset registers, so that the
// flits leave full and spare-room link messages meet the ends of flits. The wire monitors check the header
// return of every new payload flit and every credit link message against the credits owed for what the
// sending die's ports delivered (see HEADER RETURNS and OWED CREDITS in the monitor).
localparam int unsigned HdrCreditWire = 4;
localparam int unsigned HdrCreditCycles = 20000;
localparam int unsigned HdrCreditPct = 60;
localparam int unsigned HdrCreditChecks = 4000;   // headers judged per direction
localparam int unsigned HdrCreditBounded = 1000;  // of them with a bound above zero
localparam int unsigned HdrCreditLinks = 20;      // flits with link messages per direction

task automatic hdr_credit_axi(input int unsigned die);
  if (die == DieA) begin
    g_die[0].u_axi_mgr.issue_pct = HdrCreditPct;
    g_die[0].u_axi_mgr.valid_pct = HdrCreditPct;
    g_die[0].u_axi_mgr.rready_pct = HdrCreditPct;
    g_die[0].u_axi_mgr.bready_pct = HdrCreditPct;
    g_die[0].u_axi_mgr.err_pct = 0;
    g_die[0].u_axi_mem.aw_ready_pct = HdrCreditPct;
    g_die[0].u_axi_mem.w_ready_pct = HdrCreditPct;
    g_die[0].u_axi_mem.ar_ready_pct = HdrCreditPct;
    g_die[0].u_axi_mem.r_valid_pct = HdrCreditPct;
    g_die[0].u_axi_mem.b_valid_pct = HdrCreditPct;
  end else begin
    g_die[1].u_axi_mgr.issue_pct = HdrCreditPct;
    g_die[1].u_axi_mgr.valid_pct = HdrCreditPct;
    g_die[1].u_axi_mgr.rready_pct = HdrCreditPct;
    g_die[1].u_axi_mgr.bready_pct = HdrCreditPct;
    g_die[1].u_axi_mgr.err_pct = 0;
    g_die[1].u_axi_mem.aw_ready_pct = HdrCreditPct;
    g_die[1].u_axi_mem.w_ready_pct = HdrCreditPct;
    g_die[1].u_axi_mem.ar_ready_pct = HdrCreditPct;
    g_die[1].u_axi_mem.r_valid_pct = HdrCreditPct;
    g_die[1].u_axi_mem.b_valid_pct = HdrCreditPct;
  end
endtask

task automatic test_hdr_credit(input width_e width);
  bring_up_wire(width, HdrCreditWire, 0);
  check_link_shape(width_lanes(width));
  u_mon_ab.header_check = 1;
  u_mon_ba.header_check = 1;
  u_mon_ab.owed_check = 1;
  u_mon_ba.owed_check = 1;

  // traffic
  traffic(1, 1, HdrCreditPct, HdrCreditPct, 50, 0);
  for (int d = 0; d < NumDies; d++) hdr_credit_axi(d);
  axi_enable(1, 1);
  repeat (HdrCreditCycles) @(posedge clk);

  // the amount checked, before the drain
  figures = $sformatf({"x%0d headers checked A>B=%0d B>A=%0d bounded A>B=%0d B>A=%0d at the bound A>B=%0d B>A=%0d ",
                       "largest bound A>B=%0d B>A=%0d flits with link messages A>B=%0d B>A=%0d"}, width_lanes(width),
                      u_mon_ab.header_checked, u_mon_ba.header_checked, u_mon_ab.header_bounded,
                      u_mon_ba.header_bounded, u_mon_ab.header_tight, u_mon_ba.header_tight,
                      u_mon_ab.header_largest, u_mon_ba.header_largest, u_mon_ab.owed_messages,
                      u_mon_ba.owed_messages);
  if (u_mon_ab.header_checked < HdrCreditChecks || u_mon_ba.header_checked < HdrCreditChecks ||
      u_mon_ab.header_bounded < HdrCreditBounded || u_mon_ba.header_bounded < HdrCreditBounded)
    tb_error($sformatf("only %0d and %0d headers checked A>B and B>A, %0d and %0d with a bound, at least %0d and %0d",
                       u_mon_ab.header_checked, u_mon_ba.header_checked, u_mon_ab.header_bounded,
                       u_mon_ba.header_bounded, HdrCreditChecks, HdrCreditBounded));
  if (u_mon_ab.owed_messages < HdrCreditLinks || u_mon_ba.owed_messages < HdrCreditLinks)
    tb_error($sformatf("only %0d and %0d flits with credit link messages A>B and B>A, at least %0d each",
                       u_mon_ab.owed_messages, u_mon_ba.owed_messages, HdrCreditLinks));

  axi_drain(60000);
  drain(20000);
  figures = {figures, " ", traffic_figures(), " ", axi_figures()};
  health_check(1);
endtask
