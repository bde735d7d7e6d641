// CREDIT REGISTERS AND LIMITS
localparam int unsigned LongestWire = 40;          // cycles to the least delayed lane
localparam int unsigned StoreEntries = 256;
localparam logic [11:0] AddrHeadCredit0 = 12'h300; // class c at + 16c
localparam logic [11:0] AddrDataCredit0 = 12'h304;
localparam logic [11:0] AddrHeadActive0 = 12'h308;
localparam logic [11:0] AddrDataActive0 = 12'h30C;
localparam logic [11:0] AddrPool = 12'h390;
localparam logic [11:0] AddrPoolActive = 12'h394;
localparam logic [11:0] AddrDataUsed = 12'h398;
localparam int unsigned StatusHeadUsedLsb = 16;
localparam logic [NumClasses-1:0] SpecDataClasses = 9'b1_1110_1010;

// RATE WINDOWS
real window_rate[NumChans];
int unsigned window_count[NumChans];

// A>B deliveries per channel over one window, after a settling time
task automatic measure_window(input int unsigned settle, input int unsigned window);
  int unsigned start[NumChans];
  longint unsigned begin_at;
  repeat (settle) @(posedge clk);
  for (int c = 0; c < NumChans; c++) start[c] = delivered(0, c);
  begin_at = cycle;
  repeat (window) @(posedge clk);
  for (int c = 0; c < NumChans; c++) begin
    window_count[c] = delivered(0, c) - start[c];
    window_rate[c] = real'(window_count[c]) / real'(cycle - begin_at);
  end
endtask

function automatic real coh_rate();
  return window_rate[ChReq] + window_rate[ChSnp] + window_rate[ChRsp];
endfunction

// AGENT SETTINGS
// Generate blocks need constant indices, so each agent is named once here.
`define AG_COH_SOURCE(DIE, CLS) \
  begin \
    g_die[DIE].g_coh[CLS].u_src.enable = enable; \
    g_die[DIE].g_coh[CLS].u_src.valid_pct = valid_pct; \
    g_die[DIE].g_coh[CLS].u_src.data_pct = data_pct; \
  end

function automatic void coh_source(input int unsigned die, input int unsigned cls, input bit enable,
                                   input int unsigned valid_pct, input int unsigned data_pct);
  case ({die[0], cls[1:0]})
    3'b000: `AG_COH_SOURCE(0, 0)
    3'b001: `AG_COH_SOURCE(0, 1)
    3'b010: `AG_COH_SOURCE(0, 2)
    3'b100: `AG_COH_SOURCE(1, 0)
    3'b101: `AG_COH_SOURCE(1, 1)
    3'b110: `AG_COH_SOURCE(1, 2)
    default: tb_error($sformatf("no coherence source %0d on die %0d", cls, die));
  endcase
endfunction

`undef AG_COH_SOURCE

function automatic void coh_sink(input int unsigned die, input int unsigned cls, input int unsigned ready_pct);
  case ({die[0], cls[1:0]})
    3'b000: g_die[0].g_coh[0].u_sink.ready_pct = ready_pct;
    3'b001: g_die[0].g_coh[1].u_sink.ready_pct = ready_pct;
    3'b010: g_die[0].g_coh[2].u_sink.ready_pct = ready_pct;
    3'b100: g_die[1].g_coh[0].u_sink.ready_pct = ready_pct;
    3'b101: g_die[1].g_coh[1].u_sink.ready_pct = ready_pct;
    3'b110: g_die[1].g_coh[2].u_sink.ready_pct = ready_pct;
    default: tb_error($sformatf("no coherence sink %0d on die %0d", cls, die));
  endcase
endfunction

// the same classes on both dies, every sink ready
task automatic coh_classes(input logic [2:0] classes, input int unsigned data_pct);
  traffic(0, 0, 100, 100, 0, 0);
  for (int d = 0; d < NumDies; d++)
    for (int c = 0; c < 3; c++) coh_source(d, c, classes[c], 100, data_pct);
endtask

// BRING-UP AT THE LONGEST WIRE
// The least delayed active lane delivers its words exactly LongestWire cycles after they were sent, and the
// other lanes later by their skew.
int unsigned longest_lanes;

task automatic bring_up_longest(input width_e max_width);
  longest_lanes = width_lanes(max_width);
  draw_phy(1'b0, 0, 1'b0);
  wire_delay = u_phy.longest_wire(LongestWire, width_lanes(max_width));
  reset_both(16);
  if (max_width != WIDTH_X16) begin
    reg_write(DieA, RegCtrl, ctrl_value(1'b0, max_width, 1'b0));
    reg_write(DieA, RegCtrl, ctrl_value(1'b1, max_width, 1'b0));
  end
  poll_en = 1;
  wait_link_up(200000, linkup_cycles);
  check_link_shape(width_lanes(max_width));
  for (int d = 0; d < NumDirs; d++)
    if (u_phy.arrival(d, width_lanes(max_width), 1'b0) != LongestWire)
      tb_error($sformatf("%s: least delayed lane arrives after %0d cycles, not %0d", dir_name(d),
                         u_phy.arrival(d, width_lanes(max_width), 1'b0), LongestWire));
endtask

function automatic string longest_figures();
  return $sformatf("wire=%0d latest_lane=%0d,%0d rtt=%0d one_way=%0d", LongestWire,
                   u_phy.arrival(0, longest_lanes, 1'b1), u_phy.arrival(1, longest_lanes, 1'b1), rtt[0][15:0],
                   rtt[0][31:16]);
endfunction

// STORE WATCH
// Samples both stores of both dies through the registers. A count can only be caught while it lasts, so the
// watch reads as often as the APB allows beside the status poller.
bit watch_on;
int unsigned head_limit[NumDies];
int unsigned data_limit[NumDies];
int unsigned head_peak[NumDies];
int unsigned data_peak[NumDies];
int unsigned watch_samples;

task automatic store_watch();
  logic [31:0] value;
  int unsigned used;
  forever begin
    for (int unsigned die = 0; die < NumDies; die++) begin
      if (watch_on && rst_n[die]) begin
        reg_read(die, RegStatus, value);
        used = int'(value[StatusHeadUsedLsb+:9]);
        if (used > head_peak[die]) head_peak[die] = used;
        if (used > head_limit[die])
          tb_error($sformatf("die %s: head store holds %0d entries, limit %0d", die_name(die), used,
                             head_limit[die]));
        reg_read(die, AddrDataUsed, value);
        used = int'(value[8:0]);
        if (used > data_peak[die]) data_peak[die] = used;
        if (used > data_limit[die])
          tb_error($sformatf("die %s: data store holds %0d entries, limit %0d", die_name(die), used,
                             data_limit[die]));
        watch_samples++;
      end
    end
    @(posedge clk);
  end
endtask

task automatic start_store_watch();
  for (int d = 0; d < NumDies; d++) begin
    head_limit[d] = StoreEntries;
    data_limit[d] = StoreEntries;
    head_peak[d] = 0;
    data_peak[d] = 0;
  end
  watch_samples = 0;
  watch_on = 1;
  fork
    store_watch();
  join_none
endtask

function automatic string store_figures();
  return $sformatf("peak heads A=%0d B=%0d data A=%0d B=%0d samples=%0d", head_peak[0], head_peak[1],
                   data_peak[0], data_peak[1], watch_samples);
endfunction

// CREDIT CONFIGURATION
// Written while the link is down and cold, so the next link-up advertises it. Every class gets the same
// values of each kind, except that the response class may be capped at the whole pool.
task automatic write_credits(input int unsigned die, input int unsigned head_reserved, input int unsigned head_cap,
                             input int unsigned data_reserved, input int unsigned data_cap,
                             input int unsigned head_pool, input int unsigned data_pool, input bit response_pool_cap);
  int unsigned head_cap_of;
  int unsigned data_cap_of;
  for (int c = 0; c < NumClasses; c++) begin
    head_cap_of = (response_pool_cap && c == int'(CLS_CRSP)) ? head_pool : head_cap;
    data_cap_of = (response_pool_cap && c == int'(CLS_CRSP)) ? data_pool : data_cap;
    reg_write(die, AddrHeadCredit0 + 12'(16 * c), (32'(head_cap_of) << 16) | 32'(head_reserved));
    if (SpecDataClasses[c])
      reg_write(die, AddrDataCredit0 + 12'(16 * c), (32'(data_cap_of) << 16) | 32'(data_reserved));
  end
  reg_write(die, AddrPool, (32'(data_pool) << 16) | 32'(head_pool));
endtask

// every advertised field against the expected values, classes without data reading zero
task automatic check_active(input int unsigned die, input int unsigned head_reserved, input int unsigned head_cap,
                            input int unsigned data_reserved, input int unsigned data_cap,
                            input int unsigned head_pool, input int unsigned data_pool, input bit response_pool_cap);
  logic [31:0] value;
  logic [31:0] want;
  int unsigned head_cap_of;
  int unsigned data_cap_of;
  for (int c = 0; c < NumClasses; c++) begin
    head_cap_of = (response_pool_cap && c == int'(CLS_CRSP)) ? head_pool : head_cap;
    data_cap_of = (response_pool_cap && c == int'(CLS_CRSP)) ? data_pool : data_cap;
    reg_read(die, AddrHeadActive0 + 12'(16 * c), value);
    want = (32'(head_cap_of) << 16) | 32'(head_reserved);
    if (value !== want)
      tb_error($sformatf("die %s: HEAD_ACTIVE%0d reads %08h, expected %08h", die_name(die), c, value, want));
    reg_read(die, AddrDataActive0 + 12'(16 * c), value);
    want = SpecDataClasses[c] ? (32'(data_cap_of) << 16) | 32'(data_reserved) : 32'h0;
    if (value !== want)
      tb_error($sformatf("die %s: DATA_ACTIVE%0d reads %08h, expected %08h", die_name(die), c, value, want));
  end
  reg_read(die, AddrPoolActive, value);
  want = (32'(data_pool) << 16) | 32'(head_pool);
  if (value !== want)
    tb_error($sformatf("die %s: POOL_ACTIVE reads %08h, expected %08h", die_name(die), value, want));
endtask

// TESTS
// One-slot rate at the longest wire with the default credits: the request class alone, then the three
// coherence classes together. At x16 a five-slot coherence class alone and the stream alone follow.
task automatic test_rate_longest(input width_e max_width);
  real table_rate;
  real alone;
  real three;
  real five;
  real stream;
  table_rate = real'(width_msg_cap(max_width)) / real'(width_cycles(max_width));
  five = 0.0;
  stream = 0.0;
  bring_up_longest(max_width);
  check_active(DieA, 4, 140, 4, 108, 220, 232, 1'b0);
  check_active(DieB, 4, 140, 4, 108, 220, 232, 1'b0);
  start_store_watch();

  coh_classes(3'b001, 0);
  measure_window(1000, 6000);
  alone = window_rate[ChReq];

  coh_classes(3'b111, 0);
  measure_window(1000, 6000);
  three = coh_rate();

  if (max_width == WIDTH_X16) begin
    coh_classes(3'b010, 100);
    measure_window(1000, 6000);
    five = window_rate[ChSnp];
    traffic(1, 0, 100, 100, 0, 1);
    measure_window(1000, 6000);
    stream = window_rate[ChStream];
  end

  figures = $sformatf({"width=x%0d table=%.4f req_alone=%.3f req_snp_rsp=%.3f snp_data_alone=%.3f ",
                       "stream_alone=%.3f %s %s %s"}, width_lanes(max_width), table_rate, alone, three, five,
                      stream, longest_figures(), store_figures(), traffic_figures());
  drain(20000);
  watch_on = 0;
  if (three < 0.95 * table_rate)
    tb_error($sformatf("three coherence classes reach %.3f one-slot messages per cycle, table %.4f", three,
                       table_rate));
  if (max_width == WIDTH_X16) begin
    if (alone < 0.95)
      tb_error($sformatf("request class alone reaches %.3f one-slot messages per cycle, full rate 1.0", alone));
    if (five < 0.95 * 0.75)
      tb_error($sformatf("snoop class alone reaches %.3f five-slot messages per cycle, full rate 0.75", five));
    if (stream < 0.95 * 0.75)
      tb_error($sformatf("stream alone reaches %.3f beats per cycle, full rate 0.75", stream));
  end
  health_check(1);
endtask

// Isolation: a class held not ready at die B, first the response class and then the request class. Each
// other class must keep half of the rate measured just before, in two windows of the stall. At x4 the
// messages carry no data, because one-slot messages there need the most head credits.
task automatic test_coh_stall(input width_e max_width);
  real unstalled[NumChans];
  real during[2][NumChans];
  int unsigned stalled_count[2];
  string text;
  bring_up_longest(max_width);
  start_store_watch();
  traffic(0, 1, 100, 100, (max_width == WIDTH_X4) ? 0 : 30, 0);
  text = $sformatf("x%0d ", width_lanes(max_width));

  for (int round = 0; round < 2; round++) begin
    int unsigned held;
    held = (round == 0) ? ChRsp : ChReq;
    measure_window(2000, 4000);
    unstalled = window_rate;
    coh_sink(DieB, held - ChReq, 0);
    measure_window(1000, 4000);
    during[0] = window_rate;
    stalled_count[0] = window_count[held];
    measure_window(0, 4000);
    during[1] = window_rate;
    stalled_count[1] = window_count[held];
    coh_sink(DieB, held - ChReq, 100);

    text = {text, $sformatf("%s stalled: ", chan_name(held))};
    for (int c = ChReq; c <= ChRsp; c++) begin
      text = {text, $sformatf("%s %.3f/%.3f/%.3f ", chan_name(c), unstalled[c], during[0][c], during[1][c])};
      if (c == held) continue;
      for (int w = 0; w < 2; w++)
        if (2.0 * during[w][c] < unstalled[c])
          tb_error($sformatf("A>B %s at %.3f per cycle in window %0d of a %s stall, %.3f before it", chan_name(c),
                             during[w][c], w, chan_name(held), unstalled[c]));
    end
    if (stalled_count[0] != 0 || stalled_count[1] != 0)
      tb_error($sformatf("A>B %s delivered %0d and %0d messages with its ready held low", chan_name(held),
                         stalled_count[0], stalled_count[1]));
  end

  figures = $sformatf("per cycle before/stall/stall: %s%s %s", text, longest_figures(), store_figures());
  drain(20000);
  watch_on = 0;
  health_check(1);
endtask

// The stream sink of die B stalls while coherence messages with data run beside the stream. Each coherence
// class must keep half of the rate measured just before, in two windows of the stall.
task automatic test_stream_stall(input width_e max_width);
  real unstalled[NumChans];
  real during[2][NumChans];
  int unsigned stalled_count[2];
  string text;
  bring_up_longest(max_width);
  start_store_watch();
  traffic(1, 1, 100, 100, 100, 1);

  measure_window(2000, 4000);
  unstalled = window_rate;
  g_die[1].u_stream_sink.ready_pct = 0;
  measure_window(1000, 4000);
  during[0] = window_rate;
  stalled_count[0] = window_count[ChStream];
  measure_window(0, 4000);
  during[1] = window_rate;
  stalled_count[1] = window_count[ChStream];
  g_die[1].u_stream_sink.ready_pct = 100;

  text = $sformatf("x%0d ", width_lanes(max_width));
  for (int c = 0; c < NumChans; c++) begin
    text = {text, $sformatf("%s %.3f/%.3f/%.3f ", chan_name(c), unstalled[c], during[0][c], during[1][c])};
    if (c == ChStream) continue;
    for (int w = 0; w < 2; w++)
      if (2.0 * during[w][c] < unstalled[c])
        tb_error($sformatf("A>B %s at %.3f per cycle in window %0d of a stream stall, %.3f before it",
                           chan_name(c), during[w][c], w, unstalled[c]));
  end
  if (stalled_count[0] != 0 || stalled_count[1] != 0)
    tb_error($sformatf("A>B stream delivered %0d and %0d beats with TREADY held low", stalled_count[0],
                       stalled_count[1]));
  figures = $sformatf("per cycle before/stall/stall: %s%s %s", text, longest_figures(), store_figures());
  drain(20000);
  watch_on = 0;
  health_check(1);
endtask

// Coherence messages with and without data in all three classes, with slow and stalled sinks so that the
// senders run at their caps. First the default credits, then a small configuration after a cold link-up
// in which the data credits bind and the response class is capped at the pool. Every message is checked by the reference model, and the stores are
// watched against what the receiving die advertised.
localparam int unsigned TightHeadReserved = 2;
localparam int unsigned TightHeadCap = 16;
localparam int unsigned TightDataReserved = 1;
localparam int unsigned TightDataCap = 6;
localparam int unsigned TightHeadPool = 40;
localparam int unsigned TightDataPool = 10;

task automatic coh_mix_phases(input int unsigned phases);
  for (int phase = 0; phase < phases; phase++) begin
    for (int d = 0; d < NumDies; d++)
      for (int c = 0; c < 3; c++) begin
        coh_source(d, c, 1'b1, 60 + $urandom % 41, 20 + $urandom % 71);
        coh_sink(d, c, ($urandom % 4 == 0) ? 0 : 5 + $urandom % 40);
      end
    repeat (2500) @(posedge clk);
    // let every sink run briefly so the stalled classes cycle through their caps
    for (int d = 0; d < NumDies; d++)
      for (int c = 0; c < 3; c++) coh_sink(d, c, 100);
    repeat (300) @(posedge clk);
  end
endtask

// Every coherence sink is held not ready while every source offers messages, all with data or all without.
// The stores of each die must then settle at exactly what the peer may hold of each kind: the reservations of
// the three coherence classes plus the pool. The bubble rule keeps the last shared entry from requests, so the
// response class must not reach its cap first, which the small configuration avoids by capping it at the pool.
// A message with data needs both kinds, so the smaller limit binds both stores.
// messages of a coherence channel on the wire that have not reached the far port
function automatic int unsigned sent_beyond(input int unsigned dir, input int unsigned chan);
  int unsigned sent;
  sent = (dir == 0) ? u_mon_ab.msgs_class[int'(CLS_CREQ) + chan - ChReq] : u_mon_ba.msgs_class[int'(CLS_CREQ) + chan - ChReq];
  return sent - delivered(dir, chan);
endfunction

string outstanding_text;

task automatic saturate(input bit with_data, input int unsigned head_full, input int unsigned data_full);
  logic [31:0] value;
  int unsigned want_heads;
  int unsigned want_data;
  for (int d = 0; d < NumDies; d++)
    for (int c = 0; c < 3; c++) begin
      coh_source(d, c, 1'b1, 100, with_data ? 100 : 0);
      coh_sink(d, c, 100);
    end
  // the transmit queues turn over to the new kind of message first
  repeat (1500) @(posedge clk);
  for (int d = 0; d < NumDies; d++)
    for (int c = 0; c < 3; c++) coh_sink(d, c, 0);
  repeat (2500) @(posedge clk);
  want_heads = with_data ? ((head_full < data_full) ? head_full : data_full) : head_full;
  outstanding_text = "";
  for (int dir = 0; dir < NumDirs; dir++)
    for (int c = ChReq; c <= ChRsp; c++)
      outstanding_text = {outstanding_text, $sformatf(" %s %s %0d", dir_name(dir), chan_name(c), sent_beyond(dir, c))};
  want_data = with_data ? want_heads : 0;
  for (int d = 0; d < NumDies; d++) begin
    reg_read(d, RegStatus, value);
    if (int'(value[StatusHeadUsedLsb+:9]) != want_heads)
      tb_error($sformatf({"die %s: head store holds %0d entries with every coherence port stalled (%s), expected ",
                          "%0d, messages sent and not delivered:%s"}, die_name(d), value[StatusHeadUsedLsb+:9],
                         with_data ? "data" : "no data", want_heads, outstanding_text));
    reg_read(d, AddrDataUsed, value);
    if (int'(value[8:0]) != want_data)
      tb_error($sformatf({"die %s: data store holds %0d entries with every coherence port stalled (%s), expected ",
                          "%0d, messages sent and not delivered:%s"}, die_name(d), value[8:0],
                         with_data ? "data" : "no data", want_data, outstanding_text));
  end
  for (int d = 0; d < NumDies; d++)
    for (int c = 0; c < 3; c++) coh_sink(d, c, 100);
endtask

task automatic test_coh_data_mix();
  int unsigned default_peak[2];
  int unsigned delivered_default;
  logic [31:0] value;
  longint unsigned relink;
  bring_up_longest(WIDTH_X16);
  start_store_watch();

  coh_mix_phases(6);
  saturate(1'b1, 3 * 4 + 220, 3 * 4 + 232);
  saturate(1'b0, 3 * 4 + 220, 3 * 4 + 232);
  coh_mix_phases(2);
  drain(40000);
  default_peak[0] = head_peak[1];
  default_peak[1] = data_peak[1];
  delivered_default = coh_delivered(0) + coh_delivered(1);

  // small credits on both dies, taken up at a cold link-up
  watch_on = 0;
  reg_write(DieA, RegCtrl, ctrl_value(1'b0, WIDTH_X16, 1'b0));
  wait_link_down(DieA, 20000);
  for (int d = 0; d < NumDies; d++)
    write_credits(d, TightHeadReserved, TightHeadCap, TightDataReserved, TightDataCap, TightHeadPool,
                  TightDataPool, 1'b1);
  reg_write(DieA, RegCtrl, ctrl_value(1'b1, WIDTH_X16, 1'b0));
  wait_link_up(200000, relink);
  for (int d = 0; d < NumDies; d++) begin
    check_active(d, TightHeadReserved, TightHeadCap, TightDataReserved, TightDataCap, TightHeadPool,
                 TightDataPool, 1'b1);
    reg_read(d, RegStatus, value);
    if (value[9]) tb_error($sformatf("die %s: credit_pending set after the cold link-up", die_name(d)));
    head_limit[d] = NumClasses * TightHeadReserved + TightHeadPool;
    data_limit[d] = 6 * TightDataReserved + TightDataPool;
    head_peak[d] = 0;
    data_peak[d] = 0;
  end
  watch_on = 1;

  coh_mix_phases(5);
  saturate(1'b1, 3 * TightHeadReserved + TightHeadPool, 3 * TightDataReserved + TightDataPool);
  saturate(1'b0, 3 * TightHeadReserved + TightHeadPool, 3 * TightDataReserved + TightDataPool);
  coh_mix_phases(2);
  drain(40000);
  figures = $sformatf({"default peak heads=%0d data=%0d msgs=%0d, small credits peak heads=%0d/%0d ",
                       "data=%0d/%0d msgs=%0d relink=%0d %s %s"}, default_peak[0], default_peak[1],
                      delivered_default, head_peak[1], head_limit[1], data_peak[1], data_limit[1],
                      coh_delivered(0) + coh_delivered(1) - delivered_default, relink, longest_figures(),
                      traffic_figures());
  watch_on = 0;
  health_check(0);
endtask
