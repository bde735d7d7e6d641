// AXI4-Stream in and out over the stream class.
module ag_stream
  import ag_pkg::*;
#(
    parameter  int unsigned TxDepth = 4,
    parameter  int unsigned RxDepth = 4,
    localparam int unsigned DropW   = $clog2(TxDepth + 2)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic link_up_i,
    input logic cold_start_i,
    input logic enable_i,

    // AXI4-STREAM IN
    input  logic         s_axis_tvalid_i,
    output logic         s_axis_tready_o,
    input  logic [511:0] s_axis_tdata_i,
    input  logic [ 63:0] s_axis_tkeep_i,
    input  logic         s_axis_tlast_i,
    input  logic [  7:0] s_axis_tid_i,
    input  logic [  7:0] s_axis_tdest_i,

    // AXI4-STREAM OUT
    output logic         m_axis_tvalid_o,
    input  logic         m_axis_tready_i,
    output logic [511:0] m_axis_tdata_o,
    output logic [ 63:0] m_axis_tkeep_o,
    output logic         m_axis_tlast_o,
    output logic [  7:0] m_axis_tid_o,
    output logic [  7:0] m_axis_tdest_o,

    // CLASS QUEUE
    output logic tx_valid_o,
    output msg_t tx_msg_o,
    input  logic tx_ready_i,
    output logic rx_ready_o,  // room for every message that can be in flight
    input  logic rx_valid_i,
    input  msg_t rx_msg_i,

    // TIME
    input logic [31:0] time_i,

    // DETERMINISTIC SENDING
    // verilator lint_off UNUSEDSIGNAL
    input det_cfg_t det_cfg_i,  // mode and N
    // verilator lint_on UNUSEDSIGNAL
    input logic det_open_i,
    input logic det_write_i,  // a write to the mode, N or share completes now
    input logic det_slot_i,  // a beat accepted next cycle makes its flit
    input logic [StreamBankW-1:0] det_bank_i,  // stream credits held by the arbiter
    input logic det_plain_i,  // an unflagged beat is past the queue
    output logic det_accept_o,  // flagged beat accepted

    // EVENTS
    output logic [DropW-1:0] drop_o,  // input beats dropped this cycle
    output logic             abort_o  // output packet ended by an abort beat
);

  `include "ag_assert.svh"

  localparam int unsigned TxCountW = $clog2(TxDepth + 1);
  localparam int unsigned RxCountW = $clog2(RxDepth + 1);
  localparam int unsigned SettleW = $clog2(RxBufRdLat + 1);
  localparam int unsigned RxRoom = RxBufRdLat + 1;

  // beat as held in the output FIFO
  typedef struct packed {
    logic [511:0] data;
    logic [63:0]  keep;
    logic         last;
    logic [7:0]   tid;
    logic [7:0]   tdest;
  } beat_t;

  // TRANSMIT
  logic                       tx_accept;
  logic                       tx_push;
  logic                       tx_fifo_valid;
  logic        [TxCountW-1:0] tx_count;
  logic        [TxCountW-1:0] tx_count_next;
  logic                       tx_ready_q;
  logic                       in_open_q;
  logic                       in_open_d;
  logic                       drain_q;
  logic                       drain_d;
  logic                       tx_room;
  logic                       tx_pop;
  stream_msg_t                tx_new;
  stream_msg_t                tx_head;

  assign tx_accept = s_axis_tvalid_i && tx_ready_q;
  assign tx_push   = tx_accept && !drain_q && !cold_start_i;
  assign tx_pop    = tx_valid_o && tx_ready_i;

  // The mode and N of the acceptance cycle decide the flag and the due time.
  always_comb begin
    tx_new          = '0;
    tx_new.head.cls = CLS_STREAM;
    tx_new.head.len = LenData;
    tx_new.data     = s_axis_tdata_i;
    tx_new.keep     = s_axis_tkeep_i;
    tx_new.tdest    = s_axis_tdest_i;
    tx_new.tid      = s_axis_tid_i;
    tx_new.last     = s_axis_tlast_i;
    tx_new.det      = det_cfg_i.det_mode;
    tx_new.due      = det_cfg_i.det_mode ? time_i + 32'(det_cfg_i.n) : '0;
  end

  assign det_accept_o = tx_push && det_cfg_i.det_mode;

  ag_msg_fifo #(
      .Width(MsgW),
      .Depth(TxDepth)
  ) u_tx_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (cold_start_i),
      .push_i      (tx_push),
      .push_data_i (tx_new),
      .pop_i       (tx_pop),
      .valid_o     (tx_fifo_valid),
      .head_o      (tx_head),
      .count_o     (tx_count),
      .count_next_o(tx_count_next)
  );

  assign tx_valid_o = tx_fifo_valid;
  assign tx_msg_o   = tx_head;

  // A packet open at a cold link-up is accepted and dropped through its TLAST so that its
  // tail never joins a later packet.
  always_comb begin
    in_open_d = tx_accept ? !s_axis_tlast_i : in_open_q;
    if (cold_start_i) begin
      drain_d = in_open_d;
    end else begin
      drain_d = drain_q && !(tx_accept && s_axis_tlast_i);
    end
  end

  assign tx_room = tx_count_next < TxCountW'(TxDepth);

  // DETERMINISTIC ACCEPTANCE
  // A flagged beat is taken into a flit straight from the queue head in the cycle after its acceptance, so
  // it is accepted only when nothing older is left in the queue, a held stream credit waits for it and its
  // acceptance cycle lies in the window of the flit it will join. The window also sets the share.
  logic det_clear;
  logic det_bank_ok;
  logic det_ok;
  logic mode_ok;

  assign det_clear = tx_count == TxCountW'(tx_pop);
  assign det_bank_ok = (StreamBankW + 1)'(det_bank_i) >=
                       (StreamBankW + 1)'(tx_pop) + (StreamBankW + 1)'(tx_push) + 1'b1;
  assign det_ok = det_open_i && det_slot_i && det_clear && det_bank_ok && !det_plain_i
                  && !(tx_pop && !tx_head.det);
  assign mode_ok = !det_write_i && (!det_cfg_i.det_mode || det_ok);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_open_q  <= 1'b0;
      drain_q    <= 1'b0;
      tx_ready_q <= 1'b0;
    end else begin
      in_open_q  <= in_open_d;
      drain_q    <= drain_d;
      tx_ready_q <= drain_d || (tx_room && link_up_i && enable_i && !cold_start_i && mode_ok);
    end
  end

  assign s_axis_tready_o = tx_ready_q;

  always_comb begin
    drop_o = '0;
    if (cold_start_i) begin
      drop_o = tx_count;
    end
    if (tx_accept && (drain_q || cold_start_i)) begin
      drop_o = drop_o + 1'b1;
    end
  end

  // RECEIVE
  // verilator lint_off UNUSEDSIGNAL
  stream_msg_t                rx_in;  // due time and flag belong to the release path
  // verilator lint_on UNUSEDSIGNAL
  beat_t                      rx_beat;
  beat_t                      rx_head;
  logic                       rx_fifo_valid;
  logic        [RxCountW-1:0] rx_count;
  logic        [RxCountW-1:0] rx_count_next;
  logic                       rx_pop;
  logic                       rx_ready_q;
  logic                       rx_open_q;
  logic        [         7:0] rx_tid_q;
  logic        [         7:0] rx_tdest_q;
  logic        [ SettleW-1:0] settle_q;
  logic                       check_q;
  logic                       check_d;
  logic                       abort_q;
  logic                       abort_d;
  logic                       abort_taken;
  logic                       rx_room;

  assign rx_in         = stream_msg_t'(rx_msg_i);
  assign rx_beat.data  = rx_in.data;
  assign rx_beat.keep  = rx_in.keep;
  assign rx_beat.last  = rx_in.last;
  assign rx_beat.tid   = rx_in.tid;
  assign rx_beat.tdest = rx_in.tdest;

  ag_msg_fifo #(
      .Width($bits(beat_t)),
      .Depth(RxDepth)
  ) u_rx_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_i      (rx_valid_i),
      .push_data_i (rx_beat),
      .pop_i       (rx_pop),
      .valid_o     (rx_fifo_valid),
      .head_o      (rx_head),
      .count_o     (rx_count),
      .count_next_o(rx_count_next)
  );

  // output mux, abort beat after the FIFO has drained
  assign m_axis_tvalid_o = rx_fifo_valid || abort_q;
  assign m_axis_tdata_o  = rx_fifo_valid ? rx_head.data : '0;
  assign m_axis_tkeep_o  = rx_fifo_valid ? rx_head.keep : '0;
  assign m_axis_tlast_o  = rx_fifo_valid ? rx_head.last : 1'b1;
  assign m_axis_tid_o    = rx_fifo_valid ? rx_head.tid : rx_tid_q;
  assign m_axis_tdest_o  = rx_fifo_valid ? rx_head.tdest : rx_tdest_q;

  assign rx_pop          = rx_fifo_valid && m_axis_tready_i;
  assign rx_room         = RxCountW'(RxDepth) - rx_count_next >= RxCountW'(RxRoom);
  assign abort_taken     = !rx_fifo_valid && abort_q && m_axis_tready_i;

  // Messages picked before the cold link-up arrive up to RxBufRdLat cycles later. The class is
  // closed from then until the open packet, if any, has been ended, so the abort beat always
  // follows every old beat and precedes every new one.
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_open_q  <= 1'b0;
      rx_tid_q   <= '0;
      rx_tdest_q <= '0;
      settle_q   <= '0;
      check_q    <= 1'b0;
      abort_q    <= 1'b0;
      rx_ready_q <= 1'b0;
    end else begin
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
      rx_ready_q <= rx_room && !check_d && !abort_d;
    end
  end

  assign rx_ready_o = rx_ready_q;
  assign abort_o    = abort_taken;

  // ASSERTIONS
  `AG_ASSERT(InStable, s_axis_tvalid_i && !s_axis_tready_o |=> s_axis_tvalid_i || !$past
                       (s_axis_tvalid_i))
  `AG_ASSERT(OutValidHeld, m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o)
  `AG_ASSERT(OutDataHeld, m_axis_tvalid_o && !m_axis_tready_i |=> $stable
                          ({m_axis_tdata_o, m_axis_tkeep_o, m_axis_tlast_o, m_axis_tid_o,
                            m_axis_tdest_o}))
  `AG_ASSERT(TxOfferHeld, tx_valid_o && !tx_ready_i && !cold_start_i |=> tx_valid_o)
  `AG_ASSERT(TxOfferStable, tx_valid_o && !tx_ready_i && !cold_start_i |=> $stable(tx_msg_o))
  // the whole queue is counted as dropped, so the arbiter must not take from it in that cycle
  `AG_ASSERT(NoTakeAtCold, !(tx_valid_o && tx_ready_i && cold_start_i))
  `AG_ASSERT(RxRoomKept, rx_valid_i |-> rx_count < RxCountW'(RxDepth) || rx_pop)
  `AG_ASSERT(AbortOnlyWhenOpen, abort_q |-> rx_open_q)
  `AG_ASSERT(NoAcceptWhileClosed, s_axis_tready_o && !drain_q |-> $past(link_up_i && enable_i))
  `AG_ASSERT(FlaggedOnlyWhenOpen, det_accept_o |-> $past
                                  (det_cfg_i.det_mode && det_ok && !det_write_i))
  `AG_ASSERT(FlaggedNeverQueued, det_accept_o && link_up_i |-> det_clear)
  `AG_ASSERT(RxClassRight, rx_valid_i |-> rx_in.head.cls == CLS_STREAM)
  `AG_ASSERT_KNOWN(OutValidKnown, m_axis_tvalid_o)
  `AG_ASSERT_KNOWN(TxValidKnown, tx_valid_o)
  `AG_COVER(ColdWithOpenInput, cold_start_i && in_open_q)
  `AG_COVER(AbortBeat, abort_taken)

endmodule
