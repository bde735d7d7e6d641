// Bench of the stream release behind the real receive buffer, with other classes competing for reads.
// The checker keeps its model in blocking order inside one block driven on the falling edge.
// verilator lint_off BLKSEQ
module ag_release_tb;
  import ag_pkg::*;

  localparam int unsigned Depth = 4;
  localparam int unsigned MaxErrors = 10;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned MaxHeld = 200;  // writes pause above this many heads, in place of credits
  localparam logic [31:0] TimeStart = 32'hFFFF_F000;  // due times wrap during every run
  localparam int unsigned CountW = 9;

  logic clk;
  logic rst_n;
  logic flush;

  // RECEIVE BUFFER
  logic                               wr_valid;
  msg_t                               wr_msg;
  logic        [    NumClasses-1:0]   rd_class_ready;
  logic        [    NumClasses-1:0]   rd_first;
  logic                               rd_valid;
  msg_t                               rd_msg;
  logic        [    NumClasses-1:0]   freed_head;
  logic        [    NumClasses-1:0]   freed_data;
  logic        [        CountW-1:0]   head_used;
  logic        [        CountW-1:0]   data_used;
  logic        [NumClasses-1:0][CountW-1:0] class_heads;
  logic        [NumClasses-1:0][CountW-1:0] class_data;
  logic                               overflow;
  logic        [    NumClasses-1:0]   other_ready;

  // RELEASE
  logic        [              31:0]   time_q;
  logic                               det_write;
  logic                               held;
  logic                               release_ready;
  logic                               release_first;
  logic                               stream_valid;
  logic                               m_valid;
  logic                               m_ready;
  logic        [             511:0]   m_data;
  logic        [              63:0]   m_keep;
  logic                               m_last;
  logic        [               7:0]   m_tid;
  logic        [               7:0]   m_tdest;
  logic                               abort;
  logic                               late;
  stream_msg_t                        wr_stream;

  ag_rxbuf u_buf (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .flush_i         (flush),
      .wr_valid_i      (wr_valid),
      .wr_msg_i        (wr_msg),
      .rd_class_ready_i(rd_class_ready),
      .rd_first_i      (rd_first),
      .rd_valid_o      (rd_valid),
      .rd_msg_o        (rd_msg),
      .freed_head_o    (freed_head),
      .freed_data_o    (freed_data),
      .head_used_o     (head_used),
      .data_used_o     (data_used),
      .class_heads_o   (class_heads),
      .class_data_o    (class_data),
      .overflow_o      (overflow)
  );

  assign wr_stream      = stream_msg_t'(wr_msg);
  assign det_write      = wr_valid && !flush && wr_stream.head.cls == CLS_STREAM && wr_stream.det;
  assign held           = class_heads[CLS_STREAM] != '0;
  assign stream_valid   = rd_valid && rd_msg[ClassW-1:0] == ClassW'(CLS_STREAM);
  assign rd_first       = NumClasses'(release_first) << CLS_STREAM;
  assign rd_class_ready = other_ready | (NumClasses'(release_ready) << CLS_STREAM);

  ag_time_release #(
      .Depth(Depth)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cold_start_i   (flush),
      .time_i         (time_q),
      .det_write_i    (det_write),
      .held_i         (held),
      .ready_o        (release_ready),
      .first_o        (release_first),
      .rx_valid_i     (stream_valid),
      .rx_msg_i       (rd_msg),
      .m_axis_tvalid_o(m_valid),
      .m_axis_tready_i(m_ready),
      .m_axis_tdata_o (m_data),
      .m_axis_tkeep_o (m_keep),
      .m_axis_tlast_o (m_last),
      .m_axis_tid_o   (m_tid),
      .m_axis_tdest_o (m_tdest),
      .abort_o        (abort),
      .late_o         (late)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) time_q <= TimeStart;
    else time_q <= time_q + 1'b1;
  end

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

  function automatic int unsigned below(input int unsigned limit);
    return (limit == 0) ? 0 : rand32() % limit;
  endfunction

  // TEST SETTINGS
  int unsigned stream_pct;  // cycles with a stream write
  int unsigned other_pct;  // cycles with a write of another class
  int unsigned other_ready_pct;
  int unsigned det_pct;  // flagged stream beats
  int unsigned slack_max;  // due time beyond the bound
  int unsigned late_pct;  // flagged beats given a due time that cannot be met
  int unsigned burst_max;  // stream writes in a row
  int unsigned sink_pct;  // cycles with m_ready
  bit exact;  // every flagged beat must show exactly at its due cycle

  // REFERENCE QUEUE
  // stream beats in write order
  typedef struct {
    int unsigned serial;
    bit          det;
    logic [31:0] due;
    bit          last;
  } beat_t;

  beat_t           expected[$];
  int unsigned     serial;
  logic     [31:0] last_due;
  int unsigned     burst_left;
  bit              shown_before;  // the port showed a beat in the cycle before without a transfer

  // FIGURES
  longint unsigned cycle;
  longint unsigned stream_writes;
  longint unsigned other_writes;
  longint unsigned delivered;
  longint unsigned on_time;
  longint unsigned late_seen;
  longint unsigned first_cycles;
  int unsigned     errors;
  string           first_error;
  string           test_name;
  bit              writing;

  function automatic void fail(input string text);
    if (errors == 0) first_error = text;
    if (errors < MaxErrors) $display("ERROR cycle %0d: %s", cycle, text);
    errors++;
  endfunction

  // The serial sits in TDATA, TID and TDEST, so a beat that comes out wrong names itself.
  function automatic msg_t make_stream(input bit det, input logic [31:0] due, input bit last);
    stream_msg_t beat;
    beat          = '0;
    beat.head.cls = CLS_STREAM;
    beat.head.len = LenData;
    beat.last     = last;
    beat.det      = det;
    beat.due      = due;
    beat.tid      = serial[7:0];
    beat.tdest    = serial[15:8];
    beat.keep     = {32'hFFFF_FFFF, rand32()} | 64'd1;
    for (int i = 0; i < 16; i++) beat.data[i*32+:32] = rand32();
    beat.data[31:0] = serial;
    return msg_t'(beat);
  endfunction

  function automatic msg_t make_other();
    msg_t      msg;
    msg_head_t head;
    int unsigned cls;
    cls = chance(50) ? 0 : 3;  // a one-slot request class and a five-slot response class
    for (int i = 0; i < MsgW / 32; i++) msg[i*32+:32] = rand32();
    head.rsvd = 1'b0;
    head.len  = (cls == 3) ? LenData : 3'd1;
    head.cls  = ClassW'(cls);
    msg[7:0]  = head;
    return msg;
  endfunction

  // The due time of a flagged beat follows the acceptance rule of the sender: one beat per cycle, so
  // every beat, flagged or not, moves the next due time on by at least one.
  function automatic logic [31:0] next_due(input bit det);
    logic [31:0] due;
    due = time_q + DetReleaseLat + below(slack_max + 1);
    if ($signed(due - (last_due + 1)) < 0) due = last_due + 1;
    if (det && chance(late_pct)) begin
      due = chance(50) ? time_q - below(64) : time_q + below(DetReleaseLat);
      return due;
    end
    last_due = due;
    return due;
  endfunction

  // WRITE SIDE
  task automatic drive_writes();
    bit          det;
    bit          last;
    logic [31:0] due;
    wr_valid = 1'b0;
    wr_msg   = '0;
    if (!writing || head_used >= CountW'(MaxHeld)) return;
    if (burst_left == 0 && chance(stream_pct)) burst_left = 1 + below(burst_max);
    if (burst_left != 0) begin
      burst_left--;
      det  = chance(det_pct);
      last = chance(25);
      due  = next_due(det);
      wr_valid = 1'b1;
      wr_msg = make_stream(det, det ? due : '0, last);
      expected.push_back('{serial: serial, det: det, due: due, last: last});
      serial++;
      stream_writes++;
    end else if (chance(other_pct)) begin
      wr_valid = 1'b1;
      wr_msg   = make_other();
      other_writes++;
    end
  endtask

  // OUTPUT CHECK
  task automatic check_output();
    beat_t       beat;
    int signed   slack;
    bit          first_show;
    bit          late_expected;
    first_show    = m_valid && !shown_before;
    late_expected = 1'b0;

    if (first_show) begin
      if (expected.size() == 0) begin
        fail($sformatf("beat %0d shown, none expected", m_data[31:0]));
      end else begin
        beat = expected[0];
        if (beat.serial != m_data[31:0] || m_tid != beat.serial[7:0] || m_tdest != beat.serial[15:8]
            || m_last != beat.last) begin
          fail($sformatf("beat %0d shown, expected %0d", m_data[31:0], beat.serial));
        end
        if (beat.det) begin
          slack = $signed(time_q - beat.due);
          if (slack < 0) fail($sformatf("beat %0d shown %0d cycles early", beat.serial, -slack));
          if (slack > 0) begin
            late_expected = 1'b1;
            late_seen++;
            if (exact) fail($sformatf("beat %0d shown %0d cycles late", beat.serial, slack));
          end
          if (slack == 0) on_time++;
        end
      end
    end
    if (late != late_expected) fail($sformatf("late pulse %0b, expected %0b", late, late_expected));

    if (abort) fail("abort beat without a cold link-up");
    if (m_valid && m_ready && expected.size() > 0) begin
      void'(expected.pop_front());
      delivered++;
    end
    shown_before = m_valid && !m_ready;
  endtask

  // One cycle: outputs are read before this cycle's inputs are driven, which none of them depends on.
  task automatic step();
    m_ready = chance(sink_pct);
    check_output();
    if (release_first) first_cycles++;
    if (release_first && det_pct == 0) fail("stream read ahead without a flagged beat");

    for (int c = 0; c < NumClasses; c++) other_ready[c] = (c != 32'(CLS_STREAM)) && chance(other_ready_pct);
    drive_writes();
    if (overflow) fail("receive buffer overflow");
    cycle++;
  endtask

  // TESTS
  task automatic set_test(input string name);
    stream_pct      = 40;
    other_pct       = 80;
    other_ready_pct = 90;
    det_pct         = 100;
    slack_max       = 0;
    late_pct        = 0;
    burst_max       = 4;
    sink_pct        = 100;
    exact           = 1'b1;
    case (name)
      "tight": ;
      "wait": slack_max = 60;
      "burst": begin
        stream_pct = 15;
        burst_max  = 24;
        slack_max  = 2;
      end
      "mix": begin
        det_pct   = 70;
        slack_max = 20;
      end
      "late": begin
        late_pct  = 10;
        slack_max = 30;
        exact     = 1'b0;
      end
      "stall": begin
        sink_pct  = 70;
        slack_max = 10;
        exact     = 1'b0;
      end
      "reliable": begin
        det_pct         = 0;
        sink_pct        = 80;
        other_ready_pct = 60;
      end
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask

  initial begin
    int unsigned seed;
    longint unsigned beats;
    string       figures;
    if (!$value$plusargs("test=%s", test_name)) test_name = "tight";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed);
    beats = 4000;
    set_test(test_name);

    rst_n       = 1'b0;
    flush       = 1'b0;
    wr_valid    = 1'b0;
    wr_msg      = '0;
    m_ready     = 1'b0;
    other_ready = '0;
    serial      = 0;
    last_due    = TimeStart;
    writing     = 1'b0;
    repeat (ResetCycles) @(negedge clk);
    rst_n   = 1'b1;
    writing = 1'b1;
    @(negedge clk);

    while (stream_writes < beats && errors < MaxErrors) begin
      step();
      @(negedge clk);
    end
    writing = 1'b0;
    for (int i = 0; i < 400 && errors < MaxErrors; i++) begin
      step();
      @(negedge clk);
    end
    if (expected.size() != 0) fail($sformatf("%0d beats not delivered", expected.size()));

    figures = $sformatf(
        "beats=%0d delivered=%0d on_time=%0d late=%0d other=%0d first_cycles=%0d", stream_writes,
        delivered, on_time, late_seen, other_writes, first_cycles);
    if (errors == 0) $display("PASS release_%s seed=%0d cycles=%0d %s", test_name, seed, cycle, figures);
    else
      $display("FAIL release_%s seed=%0d cycles=%0d errors=%0d first: %s", test_name, seed, cycle, errors,
               first_error);
    $finish;
  end

  // cycle watchdog
  initial begin
    #(2 * 500_000);
    $display("FAIL release_%s watchdog: 500000 cycles", test_name);
    $finish;
  end

endmodule
