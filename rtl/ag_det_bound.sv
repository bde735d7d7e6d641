// Trained minimum N and transmit drain bound of the deterministic stream.
module ag_det_bound
  import ag_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // LINK
    input logic          link_up_i,
    input width_e        width_i,
    input logic   [15:0] one_way_i,  // RTT.one_way
    input logic          rtt_odd_i,  // RTT.rtt bit 0, the same as that of the lane round trip

    // BOUNDS
    output logic [TrainedMinW-1:0] trained_min_o,
    output logic [  DetDrainW-1:0] tx_drain_o,

    // SENDING PATH, FOR THE DRAIN CHECK
    input logic cold_start_i,
    input logic det_accept_i,  // flagged beat accepted
    input logic [31:0] det_due_i,  // its due time
    input logic [1:0] det_launch_i,  // flagged beats in the new payload flit launched now
    input logic [1:0][31:0] det_due_launch_i,  // their due times in acceptance order
    input logic tx_new_ok_i,  // no replay holds new payload flits back
    input logic nak_sent_i
);

  `include "ag_assert.svh"

  // PIPELINE TERMS
  // From acceptance to the choice of the flit, with the position of the beat in its flit's kept slots.
  localparam int unsigned WindowLat = 32'(DetShareMax) + 1;
  localparam int unsigned NakWords = 1;
  localparam int unsigned MarkerWords = 1;
  // From the choice to the take of beat 0, without the marker.
  localparam int unsigned ChoiceLat = 2;
  // From the last beat of a flit to its first message on rx_msg_o.
  localparam int unsigned ExtractLat = 2;
  localparam int unsigned SumW = 18;

  typedef logic [SumW-1:0] sum_t;

  logic up_q;
  logic load;
  sum_t beat;
  sum_t drain;
  sum_t far_one_way;
  sum_t minimum;
  logic [TrainedMinW-1:0] trained_min_q;
  logic [DetDrainW-1:0] tx_drain_q;

  always_comb begin
    case (width_i)
      WIDTH_X16: beat = sum_t'(1);
      WIDTH_X8:  beat = sum_t'(2);
      default:   beat = sum_t'(4);
    endcase
  end

  // The slave steps by half the round trip rounded down, so on an odd round trip a beat from the slave
  // reaches the master one cycle after D on the master's counter. Kept on both roles, which can change
  // after the bound is loaded.
  assign far_one_way = sum_t'(one_way_i) + sum_t'(rtt_odd_i);
  // The arrival pulse comes with the first word of the flit, one cycle before that word would complete a
  // beat, so the last beat follows 4B - 1 cycles later.
  assign drain = sum_t'(WindowLat + NakWords + ChoiceLat + LaneTxLat + MarkerWords);
  assign minimum = drain + far_one_way + 4 * beat - sum_t'(1) + sum_t'(ExtractLat + DetReleaseLat);
  assign load = link_up_i && !up_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_q          <= 1'b0;
      trained_min_q <= '0;
      tx_drain_q    <= '0;
    end else begin
      up_q <= link_up_i;
      if (load) begin
        trained_min_q <= (minimum > sum_t'({TrainedMinW{1'b1}})) ? '1 : TrainedMinW'(minimum);
        tx_drain_q    <= DetDrainW'(drain);
      end
    end
  end

  assign trained_min_o = trained_min_q;
  assign tx_drain_o    = tx_drain_q;

  // DRAIN CHECK
  // Every flagged beat must launch within the drain bound of its acceptance, with one cycle more for each
  // nak word beyond the first. Each launch finds its own beat by the due time. Beats accepted before a replay
  // or a link drop are forgiven, and they leave the list when a later beat launches, because flagged beats
  // launch in acceptance order or not at all.
`ifndef SYNTHESIS
  localparam int unsigned CheckDepth = 16;

  typedef struct packed {
    logic [31:0] due;
    logic [31:0] accept_at;
    logic [7:0]  naks_at;
    logic        forgiven;
  } entry_t;

  logic [31:0] now_q;
  logic [7:0] naks_q;
  entry_t [CheckDepth-1:0] entry_q;
  entry_t [CheckDepth-1:0] entry_d;
  int unsigned pending_q;
  int unsigned pending_d;
  logic forgive;
  logic launch_unmatched;
  logic launch_late;
  logic oldest_late;
  logic overflow;

  function automatic logic [31:0] allowed(input logic [7:0] naks_at);
    logic [7:0] naks;
    naks = naks_q - naks_at;
    return 32'(tx_drain_q) + ((naks > 8'd1) ? 32'(naks) - 1 : 0);
  endfunction

  assign forgive = !link_up_i || !tx_new_ok_i;

  always_comb begin
    int unsigned match;
    match = CheckDepth;
    entry_d = entry_q;
    pending_d = pending_q;
    launch_unmatched = 1'b0;
    launch_late = 1'b0;
    overflow = 1'b0;

    // launches, oldest first, each removing its beat and the forgiven beats before it
    for (int unsigned j = 0; j < 2; j++) begin
      if (32'(det_launch_i) > j) begin
        match = CheckDepth;
        for (int unsigned i = CheckDepth; i > 0; i--) begin
          if ((i - 1 < pending_d) && (entry_d[i-1].due == det_due_launch_i[j])) begin
            match = i - 1;
          end
        end
        if (match == CheckDepth) begin
          launch_unmatched = 1'b1;
        end else begin
          if (!entry_d[match].forgiven && (now_q - entry_d[match].accept_at > allowed(
                  entry_d[match].naks_at
              ))) begin
            launch_late = 1'b1;
          end
          for (int unsigned i = 0; i < CheckDepth; i++) begin
            entry_d[i] = (i + match + 1 < CheckDepth) ? entry_d[i+match+1] : '0;
          end
          pending_d = pending_d - (match + 1);
        end
      end
    end

    if (forgive) begin
      for (int unsigned i = 0; i < CheckDepth; i++) begin
        entry_d[i].forgiven = 1'b1;
      end
    end

    if (det_accept_i && (pending_d < CheckDepth)) begin
      entry_d[pending_d] = '{
          due: det_due_i,
          accept_at: now_q,
          naks_at: naks_q,
          forgiven: forgive
      };
      pending_d++;
    end else if (det_accept_i) begin
      overflow = 1'b1;
    end

    // a cold link-up drops every beat not yet launched
    if (cold_start_i) begin
      entry_d   = '0;
      pending_d = 0;
    end
  end

  // The forgiven beats come first, so the first one that is not forgiven is the oldest to check.
  always_comb begin
    oldest_late = 1'b0;
    for (int unsigned i = CheckDepth; i > 0; i--) begin
      if ((i - 1 < pending_q) && !entry_q[i-1].forgiven) begin
        oldest_late = (now_q - entry_q[i-1].accept_at > allowed(entry_q[i-1].naks_at));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q     <= '0;
      naks_q    <= '0;
      entry_q   <= '0;
      pending_q <= 0;
    end else begin
      now_q     <= now_q + 1;
      naks_q    <= naks_q + 8'(nak_sent_i);
      entry_q   <= entry_d;
      pending_q <= pending_d;
    end
  end

  `AG_ASSERT(FlaggedLaunchInBound, !oldest_late && !launch_late)
  `AG_ASSERT(FlaggedLaunchHasBeat, !launch_unmatched)
  `AG_ASSERT(CheckNoOverflow, !overflow)
  `AG_COVER(FlaggedLaunchForgiven, det_launch_i != '0 && entry_q[0].forgiven && pending_q != 0)
`endif

endmodule
