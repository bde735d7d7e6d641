// Pattern result, reversal, width and lane map choice.
module ag_train_map
  import ag_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // OWN PATTERN RESULT
    input logic sample_i,  // pulse: take the lane checkers' verdict
    input logic [NumLanes-1:0] rx_pattern_good_i,
    input logic [NumLanes-1:0][LaneIdxW-1:0] rx_pattern_lane_i,
    output logic own_valid_o,
    output logic [NumLanes-1:0] own_mask_o,  // peer TX lanes heard good
    output logic own_reversed_o,

    // WIDTH AND MAPS
    input  logic                     choose_i,     // pulse: both results held
    input  logic      [NumLanes-1:0] peer_mask_i,  // own TX lanes the peer heard good
    input  width_e                   own_max_i,
    input  width_e                   peer_max_i,
    output logic                     done_o,       // pulse, results below valid
    output logic                     ok_o,         // at least four lanes each way
    output width_e                   width_o,
    output lane_map_t                tx_map_o,
    output lane_map_t                rx_map_o,
    output logic      [NumLanes-1:0] tx_lanes_o,
    output logic      [NumLanes-1:0] rx_lanes_o
);

  `include "ag_assert.svh"

  localparam int unsigned CountW = $clog2(NumLanes + 1);
  localparam int unsigned Top = NumLanes - 1;
  localparam logic [CountW-1:0] LanesX16 = CountW'(16);
  localparam logic [CountW-1:0] LanesX8 = CountW'(8);
  localparam logic [CountW-1:0] LanesX4 = CountW'(4);

  typedef logic [NumLanes-1:0][CountW-1:0] lane_count_t;

  // CHECKER SAMPLE
  logic [NumLanes-1:0] straight_q;
  logic [NumLanes-1:0] cross_q;
  logic                sampled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      straight_q <= '0;
      cross_q    <= '0;
      sampled_q  <= 1'b0;
    end else begin
      sampled_q <= sample_i;
      if (sample_i) begin
        for (int unsigned p = 0; p < NumLanes; p++) begin
          straight_q[p] <= rx_pattern_good_i[p] && (rx_pattern_lane_i[p] == LaneIdxW'(p));
          cross_q[p]    <= rx_pattern_good_i[p] && (rx_pattern_lane_i[p] == LaneIdxW'(Top - p));
        end
      end
    end
  end

  // REVERSAL
  // A lane that hears neither its own number nor the mirrored one is left out of the result.
  logic [  CountW-1:0] straight_count;
  logic [  CountW-1:0] cross_count;
  logic [NumLanes-1:0] cross_unmirrored;

  always_comb begin
    straight_count = '0;
    cross_count    = '0;
    for (int unsigned p = 0; p < NumLanes; p++) begin
      straight_count += CountW'(straight_q[p]);
      cross_count += CountW'(cross_q[p]);
      cross_unmirrored[p] = cross_q[Top-p];
    end
  end

  logic                own_valid_q;
  logic [NumLanes-1:0] own_mask_q;
  logic                own_reversed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_valid_q    <= 1'b0;
      own_mask_q     <= '0;
      own_reversed_q <= 1'b0;
    end else begin
      if (sample_i) begin
        own_valid_q <= 1'b0;
      end else if (sampled_q) begin
        own_valid_q    <= 1'b1;
        own_reversed_q <= cross_count > straight_count;
        own_mask_q     <= (cross_count > straight_count) ? cross_unmirrored : straight_q;
      end
    end
  end

  assign own_valid_o = own_valid_q;
  assign own_mask_o = own_mask_q;
  assign own_reversed_o = own_reversed_q;

  // LANE POSITIONS
  lane_count_t              tx_position_q;
  lane_count_t              rx_position_q;
  logic        [CountW-1:0] tx_count_q;
  logic        [CountW-1:0] rx_count_q;
  width_e                   cap_q;
  logic                     positioned_q;
  lane_count_t              tx_position;
  lane_count_t              rx_position;

  logic        [CountW-1:0] tx_total;
  logic        [CountW-1:0] rx_total;

  always_comb begin
    tx_total = '0;
    rx_total = '0;
    for (int unsigned n = 0; n < NumLanes; n++) begin
      tx_position[n] = tx_total;
      rx_position[n] = rx_total;
      tx_total += CountW'(peer_mask_i[n]);
      rx_total += CountW'(own_mask_q[n]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_position_q <= '0;
      rx_position_q <= '0;
      tx_count_q    <= '0;
      rx_count_q    <= '0;
      cap_q         <= WIDTH_X4;
      positioned_q  <= 1'b0;
    end else begin
      positioned_q <= choose_i;
      if (choose_i) begin
        tx_position_q <= tx_position;
        rx_position_q <= rx_position;
        tx_count_q    <= tx_total;
        rx_count_q    <= rx_total;
        cap_q         <= (own_max_i < peer_max_i) ? own_max_i : peer_max_i;
      end
    end
  end

  // WIDTH
  logic   [CountW-1:0] good_count;
  width_e              width;
  logic                width_ok;
  logic   [CountW-1:0] lanes;

  always_comb begin
    good_count = (tx_count_q < rx_count_q) ? tx_count_q : rx_count_q;
    width_ok   = 1'b1;
    if (good_count >= LanesX16 && cap_q == WIDTH_X16) begin
      width = WIDTH_X16;
    end else if (good_count >= LanesX8 && cap_q != WIDTH_X4) begin
      width = WIDTH_X8;
    end else begin
      width    = WIDTH_X4;
      width_ok = good_count >= LanesX4;
    end
    lanes = CountW'(width_lanes(width));
  end

  // MAPS
  lane_map_t                tx_map;
  lane_map_t                rx_map;
  logic      [NumLanes-1:0] tx_lanes;
  logic      [NumLanes-1:0] rx_lanes;

  always_comb begin
    tx_map   = '0;
    rx_map   = '0;
    tx_lanes = '0;
    rx_lanes = '0;
    for (int unsigned n = 0; n < NumLanes; n++) begin
      if (peer_mask_i[n] && tx_position_q[n] < lanes) begin
        tx_lanes[n] = 1'b1;
        tx_map[tx_position_q[n][LaneIdxW-2:0]] = LaneIdxW'(n);
      end
      if (own_mask_q[n] && rx_position_q[n] < lanes) begin
        rx_lanes[own_reversed_q?Top-n : n] = 1'b1;
        rx_map[rx_position_q[n][LaneIdxW-2:0]] = LaneIdxW'(n);
      end
    end
  end

  logic                     done_q;
  logic                     ok_q;
  width_e                   width_q;
  lane_map_t                tx_map_q;
  lane_map_t                rx_map_q;
  logic      [NumLanes-1:0] tx_lanes_q;
  logic      [NumLanes-1:0] rx_lanes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q     <= 1'b0;
      ok_q       <= 1'b0;
      width_q    <= WIDTH_X4;
      tx_map_q   <= '0;
      rx_map_q   <= '0;
      tx_lanes_q <= '0;
      rx_lanes_q <= '0;
    end else begin
      done_q <= positioned_q;
      if (positioned_q) begin
        ok_q       <= width_ok;
        width_q    <= width;
        tx_map_q   <= tx_map;
        rx_map_q   <= rx_map;
        tx_lanes_q <= tx_lanes;
        rx_lanes_q <= rx_lanes;
      end
    end
  end

  assign done_o = done_q;
  assign ok_o = ok_q;
  assign width_o = width_q;
  assign tx_map_o = tx_map_q;
  assign rx_map_o = rx_map_q;
  assign tx_lanes_o = tx_lanes_q;
  assign rx_lanes_o = rx_lanes_q;

  // ASSERTIONS
  `AG_ASSERT(ChooseAfterResult, choose_i |-> own_valid_q)
  `AG_ASSERT(ChooseStable, positioned_q |-> $stable(peer_mask_i) && $stable(own_mask_q))
  `AG_ASSERT(LaneCountOk, done_q && ok_q |-> unsigned'($countones(tx_lanes_q)) == width_lanes(
                          width_q) && unsigned'($countones(rx_lanes_q)) == width_lanes(width_q))

endmodule
