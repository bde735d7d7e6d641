// The checker below keeps its model in blocking order inside one clocked block.
// verilator lint_off BLKSEQ
module ag_rxbuf_tb;
  import ag_pkg::*;

  // a message written in cycle w must be eligible for a pick from cycle w + VisibleLat on
  localparam int unsigned VisibleLat = 3;
  localparam int unsigned HistAw = 3;
  localparam int unsigned HistDepth = 1 << HistAw;
  localparam int unsigned MaxErrors = 10;

  logic                             clk_i;
  logic                             rst_ni;
  logic                             flush_i;
  logic                             wr_valid_i;
  msg_t                             wr_msg_i;
  logic                             full_o;
  logic [NumClasses-1:0]            rd_class_ready_i;
  logic                             rd_valid_o;
  msg_t                             rd_msg_o;
  logic [NumClasses-1:0]            freed_o;
  logic [     RxBufAw:0]            used_o;
  logic [NumClasses-1:0][RxBufAw:0] class_used_o;

  ag_rxbuf dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush_i),
      .wr_valid_i      (wr_valid_i),
      .wr_msg_i        (wr_msg_i),
      .full_o          (full_o),
      .rd_class_ready_i(rd_class_ready_i),
      .rd_valid_o      (rd_valid_o),
      .rd_msg_o        (rd_msg_o),
      .freed_o         (freed_o),
      .used_o          (used_o),
      .class_used_o    (class_used_o)
  );

  initial clk_i = 1'b0;
  always #1 clk_i = ~clk_i;

  // RANDOM SOURCE
  longint unsigned rng_state;

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[47:16];
  endfunction

  function automatic bit chance(input int unsigned percent);
    return (rand32() % 100) < percent;
  endfunction

  // TRAFFIC SETTINGS
  int unsigned write_pct;
  int unsigned ready_pct[NumClasses];
  int unsigned class_weight[NumClasses];
  logic [NumClasses-1:0] stall;
  bit flush_req;
  bit reset_req;
  int unsigned reset_left;
  longint unsigned first_cycle;  // first cycle after the last reset
  bit running;

  // REFERENCE MODEL
  // The model runs RxBufRdLat cycles behind the ports, because a pick is seen only when its message is
  // delivered. Inputs and counts of each cycle wait in a short history until then.
  msg_t held_msg[NumClasses][$];
  longint unsigned held_at[NumClasses][$];
  int unsigned model_used;
  int unsigned model_class_used[NumClasses];
  int unsigned waited[NumClasses];
  logic [NumClasses-1:0] hist_ready[HistDepth];
  logic hist_wr[HistDepth];
  msg_t hist_msg[HistDepth];
  logic hist_flush[HistDepth];
  logic [RxBufAw:0] hist_used[HistDepth];
  logic [NumClasses-1:0][RxBufAw:0] hist_class_used[HistDepth];
  logic hist_full[HistDepth];
  longint unsigned pick_cycle[$];
  int unsigned pick_class[$];
  longint unsigned pulse_cycle[$];
  int unsigned pulse_class[$];

  // sender side: one credit per entry, returned by freed_o
  int unsigned credits;
  longint unsigned ignore_pulses_until;

  // FIGURES
  longint unsigned cycle;
  longint unsigned writes;
  longint unsigned reads;
  longint unsigned flushes;
  longint unsigned same_cycle;  // write and pick of one class in one cycle
  longint unsigned same_cycle_last;  // the same, on the class's last entry
  longint unsigned refill_at_full;  // write into the entry freed last
  int unsigned max_used;
  int unsigned resets;
  int unsigned first_cycle_writes;
  int unsigned min_pick_lat;
  int unsigned max_freed_lat;
  int unsigned errors;
  longint unsigned trace_cycles;
  int unsigned serial;
  string first_error;
  string test_name;

  function automatic void fail(input string text);
    if (errors == 0) first_error = text;
    if (errors < MaxErrors) $display("ERROR cycle %0d: %s", cycle, text);
    errors++;
  endfunction

  function automatic msg_t make_msg(input logic [ClassW-1:0] cls);
    msg_t      msg;
    msg_head_t head;
    for (int i = 0; i < MsgW / 32; i++) msg[i*32+:32] = rand32();
    head.rsvd = 1'b0;
    head.len  = 3'(1 + rand32() % MaxMsgSlots);
    head.cls  = cls;
    msg[7:0]  = head;
    msg[39:8] = serial;
    serial++;
    return msg;
  endfunction

  function automatic int unsigned draw_class();
    int unsigned total = 0;
    int unsigned draw;
    for (int c = 0; c < NumClasses; c++) total += class_weight[c];
    if (total == 0) return NumClasses;
    draw = rand32() % total;
    for (int c = 0; c < NumClasses; c++) begin
      if (draw < class_weight[c]) return c;
      draw -= class_weight[c];
    end
    return NumClasses;
  endfunction

  // MODEL STEP
  // Takes cycle p, whose pick (if any) is delivered in cycle p + RxBufRdLat, the current cycle.
  function automatic void model_cycle(input longint unsigned p);
    logic        [    HistAw-1:0] slot = p[HistAw-1:0];
    logic        [NumClasses-1:0] eligible;
    int                           picked = -1;
    logic        [    ClassW-1:0] cls;
    int unsigned                  used_start = model_used;
    int unsigned                  class_start             [NumClasses] = model_class_used;

    for (int c = 0; c < NumClasses; c++)
    eligible[c] = hist_ready[slot][c] && held_msg[c].size() != 0 &&
          held_at[c][0] + 64'(VisibleLat) <= p;

    // pick, seen through its delivery
    if (rd_valid_o) begin
      cls = rd_msg_o[ClassW-1:0];
      if (int'(cls) >= NumClasses) begin
        fail($sformatf("delivered message has class %0d", cls));
      end else if (!hist_ready[slot][cls]) begin
        fail($sformatf("class %0d delivered, but not ready %0d cycles before", cls, RxBufRdLat));
      end else if (held_msg[cls].size() == 0) begin
        fail($sformatf("class %0d delivered with nothing held", cls));
      end else begin
        picked = int'(cls);
        if (rd_msg_o !== held_msg[picked][0])
          fail($sformatf(
               "class %0d delivered serial %0d, expected serial %0d",
               picked,
               rd_msg_o[39:8],
               held_msg[picked][0][39:8]
               ));
        if (p - held_at[picked][0] < 64'(min_pick_lat)) min_pick_lat = int'(p - held_at[picked][0]);
        if (hist_wr[slot] && int'(hist_msg[slot][3:0]) == picked) begin
          same_cycle++;
          if (held_msg[picked].size() == 1) same_cycle_last++;
        end
        void'(held_msg[picked].pop_front());
        void'(held_at[picked].pop_front());
        model_used--;
        model_class_used[picked]--;
        reads++;
        pick_cycle.push_back(p);
        pick_class.push_back(picked);
      end
    end

    // round robin over ready classes, one pick per cycle
    if (eligible != '0 && picked < 0)
      fail($sformatf(
           "cycle %0d: no pick although classes %b were ready and held messages", p, eligible));
    for (int c = 0; c < NumClasses; c++) begin
      if (eligible[c] && picked != c) waited[c]++;
      else waited[c] = 0;
      if (waited[c] > NumClasses - 1)
        fail($sformatf("class %0d passed over for %0d cycles while ready", c, waited[c]));
    end

    // one freed_o pulse per pick, in order, at most RxBufRdLat cycles after it
    while (pick_cycle.size() != 0 && pulse_cycle.size() != 0) begin
      if (pulse_class[0] != pick_class[0] || pulse_cycle[0] < pick_cycle[0] ||
          pulse_cycle[0] > pick_cycle[0] + 64'(RxBufRdLat))
        fail($sformatf(
             "freed_o for class %0d in cycle %0d, pick of class %0d in cycle %0d",
             pulse_class[0],
             pulse_cycle[0],
             pick_class[0],
             pick_cycle[0]
             ));
      else if (int'(pulse_cycle[0] - pick_cycle[0]) > max_freed_lat)
        max_freed_lat = int'(pulse_cycle[0] - pick_cycle[0]);
      void'(pick_cycle.pop_front());
      void'(pick_class.pop_front());
      void'(pulse_cycle.pop_front());
      void'(pulse_class.pop_front());
    end
    if (pick_cycle.size() != 0 && pick_cycle[0] + 64'(RxBufRdLat) <= cycle)
      fail($sformatf(
           "no freed_o for the pick of class %0d in cycle %0d", pick_class[0], pick_cycle[0]));
    if (pulse_cycle.size() != 0 && pulse_cycle[0] <= p) begin
      fail($sformatf(
           "freed_o for class %0d in cycle %0d, but no delivery %0d cycles after a pick",
           pulse_class[0],
           pulse_cycle[0],
           RxBufRdLat
           ));
      void'(pulse_cycle.pop_front());
      void'(pulse_class.pop_front());
    end

    // counts held at the start of cycle p
    if (int'(hist_used[slot]) != used_start)
      fail($sformatf("cycle %0d: used_o %0d, expected %0d", p, hist_used[slot], used_start));
    for (int c = 0; c < NumClasses; c++)
    if (int'(hist_class_used[slot][c]) != class_start[c])
      fail($sformatf(
           "cycle %0d: class_used_o[%0d] %0d, expected %0d",
           p,
           c,
           hist_class_used[slot][c],
           class_start[c]
           ));
    if (hist_full[slot] !== (used_start == RxBufDepth))
      fail($sformatf("cycle %0d: full_o %b with %0d entries held", p, hist_full[slot], used_start));

    // write
    if (hist_wr[slot]) begin
      cls = hist_msg[slot][ClassW-1:0];
      held_msg[cls].push_back(hist_msg[slot]);
      held_at[cls].push_back(p);
      model_used++;
      model_class_used[cls]++;
      writes++;
    end

    if (hist_flush[slot]) begin
      for (int c = 0; c < NumClasses; c++) begin
        held_msg[c].delete();
        held_at[c].delete();
        model_class_used[c] = 0;
      end
      model_used = 0;
      flushes++;
    end
    if (model_used > max_used) max_used = model_used;
  endfunction

  // STIMULUS
  task automatic drive_next();
    int unsigned                  cls;
    logic        [NumClasses-1:0] ready;
    wr_valid_i <= 1'b0;
    flush_i <= 1'b0;
    if (flush_req) begin
      flush_req = 1'b0;
      flush_i <= 1'b1;
      rd_class_ready_i <= '0;
      credits = RxBufDepth;
      // pulses of picks before the flush may follow it
      ignore_pulses_until = cycle + 64'(RxBufRdLat);
    end else begin
      if (credits != 0 && chance(write_pct)) begin
        cls = draw_class();
        if (cls < NumClasses) begin
          if (credits == 1) refill_at_full++;
          if (cycle + 1 == first_cycle) first_cycle_writes++;
          wr_valid_i <= 1'b1;
          wr_msg_i   <= make_msg(ClassW'(cls));
          credits--;
        end
      end
      for (int c = 0; c < NumClasses; c++) ready[c] = !stall[c] && chance(ready_pct[c]);
      rd_class_ready_i <= ready;
    end
  endtask

  function automatic void model_reset();
    for (int c = 0; c < NumClasses; c++) begin
      held_msg[c].delete();
      held_at[c].delete();
      model_class_used[c] = 0;
      waited[c] = 0;
    end
    pick_cycle.delete();
    pick_class.delete();
    pulse_cycle.delete();
    pulse_class.delete();
    model_used = 0;
    credits = RxBufDepth;
    ignore_pulses_until = 0;
  endfunction

  // CYCLE CHECK
  // Outputs are sampled just after the edge, so they belong to the cycle that ends at it, together with the
  // inputs driven at the edge before. Reset is driven from here too, so that the first cycle after its release
  // can carry traffic.
  always @(posedge clk_i) begin
    if (reset_req) begin
      reset_req  = 1'b0;
      reset_left = 4;
      rst_ni <= 1'b0;
      wr_valid_i <= 1'b0;
      flush_i <= 1'b0;
      rd_class_ready_i <= '0;
    end else if (reset_left != 0) begin
      if (cycle > 0 && (rd_valid_o || freed_o != '0 || used_o != '0 || class_used_o != '0 || full_o))
        fail("outputs not idle in reset");
      reset_left--;
      if (reset_left == 0) begin
        model_reset();
        first_cycle = cycle + 1;
        resets++;
        rst_ni <= 1'b1;
        drive_next();
      end
    end else if (running) begin : check
      automatic logic [HistAw-1:0] slot = cycle[HistAw-1:0];

      if (trace_cycles > cycle)
        $display(
            "TRACE %0d wr=%b cls=%0d ser=%0d ready=%b freed=%b rdv=%b rcls=%0d rser=%0d used=%0d full=%b",
            cycle,
            wr_valid_i,
            wr_msg_i[3:0],
            wr_msg_i[39:8],
            rd_class_ready_i,
            freed_o,
            rd_valid_o,
            rd_msg_o[3:0],
            rd_msg_o[39:8],
            used_o,
            full_o
        );

      hist_ready[slot] = rd_class_ready_i;
      hist_wr[slot] = wr_valid_i;
      hist_msg[slot] = wr_msg_i;
      hist_flush[slot] = flush_i;
      hist_used[slot] = used_o;
      hist_class_used[slot] = class_used_o;
      hist_full[slot] = full_o;

      if ($countones(freed_o) > 1) fail($sformatf("freed_o %b has more than one bit", freed_o));
      for (int c = 0; c < NumClasses; c++) begin
        if (!freed_o[c]) continue;
        pulse_cycle.push_back(cycle);
        pulse_class.push_back(c);
        if (cycle > ignore_pulses_until) credits++;
      end
      if (credits > RxBufDepth)
        fail($sformatf("%0d credits returned, more than the entries", credits));

      if (cycle >= first_cycle + 64'(RxBufRdLat)) model_cycle(cycle - 64'(RxBufRdLat));
      else if (rd_valid_o) fail("rd_valid_o before any pick could be delivered");
      drive_next();
    end
    cycle <= cycle + 1;
  end

  // TEST STEPS
  task automatic run(input int unsigned cycles);
    repeat (cycles) @(posedge clk_i);
  endtask

  // read everything out with every class ready
  task automatic drain(input int unsigned limit);
    int unsigned spent = 0;
    write_pct = 0;
    stall = '0;
    for (int c = 0; c < NumClasses; c++) ready_pct[c] = 100;
    while ((model_used != 0 || credits != RxBufDepth) && spent < limit) begin
      @(posedge clk_i);
      spent++;
    end
    run(RxBufRdLat + 2);
    if (model_used != 0 || credits != RxBufDepth)
      fail($sformatf(
           "watchdog: %0d entries held and %0d credits back after %0d cycles of draining",
           model_used,
           credits,
           limit
           ));
  endtask

  // fill every entry with no class ready, check full_o, then read all back
  task automatic fill_and_drain(output int unsigned fill_cycles, output int unsigned drain_cycles);
    longint unsigned start;
    drain(4 * RxBufDepth);
    stall = '1;
    write_pct = 100;
    for (int c = 0; c < NumClasses; c++) class_weight[c] = 1;
    start = cycle;
    while (credits != 0 && cycle - start < 4 * RxBufDepth) @(posedge clk_i);
    fill_cycles = int'(cycle - start);
    run(20);
    if (model_used != RxBufDepth) fail($sformatf("fill stopped at %0d entries", model_used));
    start = cycle;
    drain(4 * RxBufDepth);
    drain_cycles = int'(cycle - start);
  endtask

  function automatic void set_random_traffic(input int unsigned write_percent);
    write_pct = write_percent;
    stall = '0;
    for (int c = 0; c < NumClasses; c++) begin
      ready_pct[c] = 10 + rand32() % 91;
      class_weight[c] = 1 + rand32() % 8;
    end
  endfunction

  // TESTS
  task automatic test_random(output string figures);
    for (int phase = 0; phase < 8; phase++) begin
      set_random_traffic(30 + rand32() % 71);
      run(5000);
    end
    drain(4 * RxBufDepth);
    figures = $sformatf(
        "writes=%0d reads=%0d max_used=%0d min_pick_latency=%0d freed_latency=%0d",
        writes,
        reads,
        max_used,
        min_pick_lat,
        max_freed_lat
    );
  endtask

  task automatic test_fill(output string figures);
    int unsigned fill_cycles [2];
    int unsigned drain_cycles[2];
    set_random_traffic(80);
    run(3000);
    for (int round = 0; round < 2; round++) fill_and_drain(fill_cycles[round], drain_cycles[round]);
    // one read per cycle with every class ready
    if (drain_cycles[1] > RxBufDepth + 16)
      fail($sformatf("128 entries took %0d cycles to read with every class ready", drain_cycles[1]
           ));
    figures = $sformatf(
        "fill_cycles=%0d,%0d drain_cycles=%0d,%0d max_used=%0d",
        fill_cycles[0],
        fill_cycles[1],
        drain_cycles[0],
        drain_cycles[1],
        max_used
    );
  endtask

  task automatic test_stall(output string figures);
    longint unsigned reads_before;
    int unsigned     held_stalled;
    // class 8 builds up while its consumer is stalled
    write_pct = 100;
    stall = 9'h100;
    for (int c = 0; c < NumClasses; c++) begin
      class_weight[c] = (c == 8) ? 1 : 0;
      ready_pct[c] = 100;
    end
    while (model_class_used[8] < 100) @(posedge clk_i);
    write_pct = 0;
    run(RxBufRdLat + 2);
    held_stalled = model_class_used[8];
    reads_before = reads;
    for (int phase = 0; phase < 4; phase++) begin
      set_random_traffic(40 + rand32() % 61);
      stall = 9'h100;
      class_weight[8] = 0;
      run(5000);
    end
    if (model_class_used[8] != held_stalled)
      fail($sformatf("stalled class went from %0d to %0d entries", held_stalled, model_class_used[8]
           ));
    if (reads - reads_before < 5000)
      fail($sformatf("only %0d reads beside the stalled class", reads - reads_before));
    figures = $sformatf(
        "stalled_entries=%0d other_reads=%0d max_used=%0d",
        held_stalled,
        reads - reads_before,
        max_used
    );
    drain(4 * RxBufDepth);
  endtask

  task automatic test_same_cycle(output string figures);
    // near full, every freed entry is written again as soon as its credit is back
    write_pct = 100;
    stall = '0;
    for (int c = 0; c < NumClasses; c++) begin
      class_weight[c] = 1;
      ready_pct[c] = 15;
    end
    run(20000);
    // one class holding zero to two entries, so reads and writes meet on the head and tail
    for (int c = 0; c < NumClasses; c++) begin
      class_weight[c] = (c == 3) ? 1 : 0;
      ready_pct[c] = 60;
    end
    write_pct = 50;
    run(20000);
    drain(4 * RxBufDepth);
    if (refill_at_full < 100)
      fail($sformatf("only %0d writes with the last credit", refill_at_full));
    if (same_cycle_last < 100)
      fail($sformatf("only %0d same-cycle reads and writes on a last entry", same_cycle_last));
    figures = $sformatf(
        "writes=%0d reads=%0d same_cycle=%0d on_last_entry=%0d last_credit_writes=%0d",
        writes,
        reads,
        same_cycle,
        same_cycle_last,
        refill_at_full
    );
  endtask

  task automatic test_flush(output string figures);
    int unsigned fill_cycles;
    int unsigned drain_cycles;
    int unsigned flushed_full = 0;
    for (int round = 0; round < 40; round++) begin
      set_random_traffic(50 + rand32() % 51);
      run(200 + rand32() % 1800);
      if (model_used > 96) flushed_full++;
      flush_req = 1'b1;
      run(1);
    end
    fill_and_drain(fill_cycles, drain_cycles);
    figures = $sformatf(
        "flushes=%0d at_high_use=%0d refill=%0d drain=%0d writes=%0d reads=%0d",
        flushes,
        flushed_full,
        fill_cycles,
        drain_cycles,
        writes,
        reads
    );
  endtask

  task automatic test_free_list(output string figures);
    int unsigned fill_cycles [3];
    int unsigned drain_cycles[3];
    for (int round = 0; round < 3; round++) begin
      for (int phase = 0; phase < 20; phase++) begin
        set_random_traffic(20 + rand32() % 81);
        if (chance(30)) stall[rand32()%NumClasses] = 1'b1;
        run(2000 + rand32() % 3000);
      end
      fill_and_drain(fill_cycles[round], drain_cycles[round]);
    end
    figures = $sformatf(
        "writes=%0d reads=%0d fills=%0d,%0d,%0d drains=%0d,%0d,%0d max_used=%0d",
        writes,
        reads,
        fill_cycles[0],
        fill_cycles[1],
        fill_cycles[2],
        drain_cycles[0],
        drain_cycles[1],
        drain_cycles[2],
        max_used
    );
  endtask

  task automatic test_reset(output string figures);
    int unsigned fill_cycles;
    int unsigned drain_cycles;
    for (int round = 0; round < 30; round++) begin
      set_random_traffic(50 + rand32() % 51);
      run(200 + rand32() % 1800);
      // the first cycle after release always writes
      write_pct = 100;
      reset_req = 1'b1;
      run(8);
    end
    fill_and_drain(fill_cycles, drain_cycles);
    if (first_cycle_writes < 30)
      fail($sformatf("only %0d writes in a first cycle after reset", first_cycle_writes));
    figures = $sformatf(
        "resets=%0d first_cycle_writes=%0d refill=%0d drain=%0d writes=%0d reads=%0d",
        resets,
        first_cycle_writes,
        fill_cycles,
        drain_cycles,
        writes,
        reads
    );
  endtask

  // MAIN
  initial begin
    string       figures;
    int unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("trace=%d", trace_cycles)) trace_cycles = 0;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed);
    running = 1'b0;
    cycle = 0;
    writes = 0;
    reads = 0;
    flushes = 0;
    same_cycle = 0;
    same_cycle_last = 0;
    refill_at_full = 0;
    max_used = 0;
    min_pick_lat = '1;
    max_freed_lat = 0;
    errors = 0;
    serial = 0;
    model_used = 0;
    credits = RxBufDepth;
    ignore_pulses_until = 0;
    flush_req = 1'b0;
    for (int c = 0; c < NumClasses; c++) begin
      model_class_used[c] = 0;
      waited[c] = 0;
    end
    set_random_traffic(50);

    rst_ni = 1'b0;
    flush_i = 1'b0;
    wr_valid_i = 1'b0;
    wr_msg_i = '0;
    rd_class_ready_i = '0;
    reset_req = 1'b0;
    reset_left = 4;
    first_cycle = 0;
    resets = 0;
    first_cycle_writes = 0;
    running = 1'b1;
    while (resets == 0) @(posedge clk_i);

    case (test_name)
      "random": test_random(figures);
      "fill": test_fill(figures);
      "stall": test_stall(figures);
      "same_cycle": test_same_cycle(figures);
      "flush": test_flush(figures);
      "free_list": test_free_list(figures);
      "reset": test_reset(figures);
      default: begin
        fail($sformatf("unknown test %s", test_name));
        figures = "";
      end
    endcase
    if (errors == 0)
      $display("PASS rxbuf_%s seed=%0d cycles=%0d %s", test_name, seed, cycle, figures);
    else
      $display(
          "FAIL rxbuf_%s seed=%0d cycles=%0d errors=%0d first: %s",
          test_name,
          seed,
          cycle,
          errors,
          first_error
      );
    $finish;
  end

  // cycle watchdog
  initial begin
    #(2 * 2_000_000);
    $display("FAIL rxbuf_%s watchdog: 2000000 cycles", test_name);
    $finish;
  end

endmodule
