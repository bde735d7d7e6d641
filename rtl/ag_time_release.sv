// Stream receive side: output FIFO, deterministic release at the due cycle and the abort beat.
module ag_time_release
  import ag_pkg::*;
#(
    parameter int unsigned Depth = 4
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        cold_start_i,
    input logic [31:0] time_i,

    // RECEIVE BUFFER
    input  logic det_write_i,  // flagged stream message written into the buffer
    input  logic held_i,       // the buffer holds a stream message
    output logic ready_o,      // room for every read in flight and one more
    output logic first_o,      // read the stream ahead of the other classes
    input  logic rx_valid_i,
    input  msg_t rx_msg_i,

    // AXI4-STREAM OUT
    output logic         m_axis_tvalid_o,
    input  logic         m_axis_tready_i,
    output logic [511:0] m_axis_tdata_o,
    output logic [ 63:0] m_axis_tkeep_o,
    output logic         m_axis_tlast_o,
    output logic [  7:0] m_axis_tid_o,
    output logic [  7:0] m_axis_tdest_o,

    // EVENTS
    output logic abort_o,  // output packet ended by an abort beat
    output logic late_o    // flagged beat presented after its due cycle
);

  `include "ag_assert.svh"

  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned CommitW = $clog2(Depth + RxBufRdLat + 1);
  localparam int unsigned PendingW = $clog2(RxBufDepth + RxBufRdLat + 1);
  localparam int unsigned SettleW = $clog2(RxBufRdLat + 1);
  localparam int unsigned PickW = RxBufRdLat - 1;  // reads picked before this cycle still in flight

  typedef struct packed {
    logic [511:0] data;
    logic [63:0]  keep;
    logic         last;
    logic [7:0]   tid;
    logic [7:0]   tdest;
    logic         det;
    logic [31:0]  due;
  } beat_t;

  // INPUT
  // verilator lint_off UNUSEDSIGNAL
  stream_msg_t rx_in;  // head and reserved bits unused
  // verilator lint_on UNUSEDSIGNAL
  beat_t       rx_beat;

  assign rx_in         = stream_msg_t'(rx_msg_i);
  assign rx_beat.data  = rx_in.data;
  assign rx_beat.keep  = rx_in.keep;
  assign rx_beat.last  = rx_in.last;
  assign rx_beat.tid   = rx_in.tid;
  assign rx_beat.tdest = rx_in.tdest;
  assign rx_beat.det   = rx_in.det;
  assign rx_beat.due   = rx_in.due;

  // RELEASE FIFO
  beat_t              head;
  logic               head_valid;
  logic  [CountW-1:0] count;
  logic  [CountW-1:0] count_next;
  logic               pop;
  logic               push;
  logic               pass;  // read arriving at an empty FIFO, presented at once
  logic               present;
  logic               taken;
  beat_t              shown;

  ag_msg_fifo #(
      .Width($bits(beat_t)),
      .Depth(Depth)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_i      (push),
      .push_data_i (rx_beat),
      .pop_i       (pop),
      .valid_o     (head_valid),
      .head_o      (head),
      .count_o     (count),
      .count_next_o(count_next)
  );

  // COLD LINK-UP STATE
  logic               rx_open_q;
  logic [        7:0] rx_tid_q;
  logic [        7:0] rx_tdest_q;
  logic [SettleW-1:0] settle_q;
  logic               check_q;
  logic               check_d;
  logic               abort_q;
  logic               abort_d;
  logic               abort_taken;

  // READS IN FLIGHT
  // Every cycle with ready and a stream message in the buffer is counted as a read. While first_o is
  // set the buffer must grant it, so the count is exact for deterministic traffic. Otherwise the round
  // robin may pass the stream over, and the count is one too high for a cycle.
  logic               ready_q;
  logic               first_q;
  logic               pick;
  logic [  PickW-1:0] pick_q;  // bit 0 is the cycle before
  logic [CommitW-1:0] committed;

  assign pick      = ready_q && held_i;
  assign committed = CommitW'(count_next) + CommitW'($countones({pick_q, pick}));

  // RELEASE
  logic signed [31:0] slack;  // time minus due
  logic               head_due;
  logic               head_seen_q;
  logic               head_shown_q;

  // A read that finds the FIFO empty is presented in its arrival cycle and pushed only if it is not taken.
  // The select is the FIFO count, a register, so the read data passes only a multiplexer and the compare.
  assign pass     = !head_valid && rx_valid_i;
  assign present  = head_valid || rx_valid_i;
  assign shown    = head_valid ? head : rx_beat;
  assign slack    = $signed(time_i - shown.due);
  assign head_due = !shown.det || !slack[31];

  // A slave step can move time_i backwards while a flagged beat is on the port. The beat then stays
  // valid, because it may not be withdrawn before it is taken.
  always_comb begin
    if (present) begin
      m_axis_tvalid_o = head_due || (head_valid && head_shown_q);
    end else begin
      m_axis_tvalid_o = abort_q;
    end
  end

  assign taken = m_axis_tvalid_o && m_axis_tready_i;
  assign pop = head_valid && taken;
  assign push = rx_valid_i && !(pass && taken);
  assign late_o = present && !(head_valid && head_seen_q) && shown.det && !slack[31] && (slack != 0);

  // COLD LINK-UP
  assign abort_taken = !present && abort_q && m_axis_tready_i;

  // Messages picked before the cold link-up arrive up to RxBufRdLat cycles later. The class is closed
  // from then until the open packet, if any, has been ended, so the abort beat always follows every old
  // beat and precedes every new one.
  always_comb begin
    check_d = check_q;
    abort_d = abort_q && !abort_taken;
    if (cold_start_i) begin
      check_d = 1'b1;
    end else if (check_q && settle_q == '0) begin
      check_d = 1'b0;
      abort_d = rx_open_q;
    end
  end

  // DETERMINISTIC PRIORITY
  // Flagged messages are counted from their write into the buffer to their arrival here. Reads that
  // arrive while the settle count runs were picked before the flush and are not counted.
  logic [PendingW-1:0] pending_q;
  logic [PendingW-1:0] pending_d;
  logic                det_read;

  assign det_read = rx_valid_i && rx_in.det && settle_q == '0;

  always_comb begin
    pending_d = pending_q;
    if (cold_start_i) begin
      pending_d = '0;
    end else begin
      pending_d = pending_q + PendingW'(det_write_i) - PendingW'(det_read);
    end
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q      <= 1'b0;
      first_q      <= 1'b0;
      pick_q       <= '0;
      pending_q    <= '0;
      head_seen_q  <= 1'b0;
      head_shown_q <= 1'b0;
      rx_open_q    <= 1'b0;
      rx_tid_q     <= '0;
      rx_tdest_q   <= '0;
      settle_q     <= '0;
      check_q      <= 1'b0;
      abort_q      <= 1'b0;
    end else begin
      ready_q      <= (committed < CommitW'(Depth)) && !check_d && !abort_d;
      first_q      <= pending_d != '0;
      pick_q       <= PickW'({pick_q, pick});
      pending_q    <= pending_d;
      head_seen_q  <= present && !taken;
      head_shown_q <= m_axis_tvalid_o && !m_axis_tready_i;

      if (rx_valid_i) begin
        rx_open_q  <= !rx_in.last;
        rx_tid_q   <= rx_in.tid;
        rx_tdest_q <= rx_in.tdest;
      end else if (abort_taken) begin
        rx_open_q <= 1'b0;
      end
      if (cold_start_i) begin
        settle_q <= SettleW'(RxBufRdLat);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
      check_q <= check_d;
      abort_q <= abort_d;
    end
  end

  assign ready_o = ready_q;
  assign first_o = first_q;
  assign abort_o = abort_taken;

  // OUTPUT MUX
  // The abort beat follows once the FIFO has drained.
  assign m_axis_tdata_o  = present ? shown.data : '0;
  assign m_axis_tkeep_o  = present ? shown.keep : '0;
  assign m_axis_tlast_o  = present ? shown.last : 1'b1;
  assign m_axis_tid_o    = present ? shown.tid : rx_tid_q;
  assign m_axis_tdest_o  = present ? shown.tdest : rx_tdest_q;

  // ASSERTIONS
  `AG_ASSERT(OutValidHeld, m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o)
  `AG_ASSERT(OutDataHeld, m_axis_tvalid_o && !m_axis_tready_i |=> $stable
                          ({m_axis_tdata_o, m_axis_tkeep_o, m_axis_tlast_o, m_axis_tid_o,
                            m_axis_tdest_o}))
  `AG_ASSERT(CommittedInRange, 32'(committed) <= Depth)
  `AG_ASSERT(ReadWasCounted, rx_valid_i |-> $past(pick, RxBufRdLat))
  `AG_ASSERT(RxRoomKept, rx_valid_i |-> 32'(count) < Depth || pop)
  `AG_ASSERT(AbortOnlyWhenOpen, abort_q |-> rx_open_q)
  `AG_ASSERT(RxClassRight, rx_valid_i |-> rx_in.head.cls == CLS_STREAM)
  `AG_ASSERT(FirstOnlyWithPending, first_o |-> pending_q != '0)
  `AG_ASSERT(PendingNoWrap, !cold_start_i && det_read && !det_write_i |-> pending_q != '0)

  // never before the due cycle, unless the counter stepped back under a beat already shown
  `AG_ASSERT(
      NotEarly,
      m_axis_tvalid_o && present && shown.det && !(head_valid && head_shown_q) |-> !slack[31])
  // a flagged beat one cycle before its due is shown in its due cycle while time runs on by one
  `AG_ASSERT(OnTime, $past(head_valid && head.det && !m_axis_tvalid_o && slack == -32'sd1)
                     && time_i == $past(time_i) + 32'd1 |-> m_axis_tvalid_o)
  `AG_ASSERT(LateShownAtOnce, late_o |-> m_axis_tvalid_o)
  `AG_ASSERT(LateOncePerBeat, late_o |=> !late_o || $past(taken))
  `AG_ASSERT_KNOWN(OutValidKnown, m_axis_tvalid_o)
  `AG_ASSERT_KNOWN(FirstKnown, first_o)
  `AG_COVER(FlaggedWaits, head_valid && head.det && !m_axis_tvalid_o)
  `AG_COVER(FlaggedLate, late_o)
  `AG_COVER(FifoFullOfFlagged, 32'(count) == Depth && head.det)
  `AG_COVER(AbortBeat, abort_taken)
  `AG_COVER(FlaggedPassedAtOnce, pass && rx_beat.det && taken)

endmodule
