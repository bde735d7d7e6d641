// Flit choice, header, launch stamp, CRC insertion and beat serializer.
module ag_flit_send
  import ag_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic   [StampW-1:0] time_i,
    input logic                flit_en_i,
    input logic                up_flag_i,
    input logic                link_up_i,
    input logic                cold_start_i,
    input width_e              width_i,

    // PACKED FLIT
    input  logic       [         3:0]            pack_count_i,
    input  slot_code_e [NumSlots-1:0]            pack_map_i,
    input  logic       [NumSlots-1:0][SlotW-1:0] pack_slots_i,
    output logic                                 pack_take_o,

    // HEADER FIELDS
    input  logic                     hdr_credit_valid_i,
    input  logic       [ ClassW-1:0] hdr_credit_class_i,
    input  logic       [CreditW-1:0] hdr_credit_count_i,
    output logic                     hdr_credit_take_o,
    input  logic                     ack_valid_i,
    input  logic       [   SeqW-1:0] ack_seq_i,

    // CONTROL MESSAGES
    input  logic      ctrl_tx_valid_i,
    input  ctrl_msg_t ctrl_tx_i,
    output logic      ctrl_tx_ready_o,

    // LANES
    output logic [BeatW-1:0] tx_beat_o,
    output logic             tx_beat_valid_o,
    output logic             tx_beat_sof_o,
    input  logic             tx_beat_ready_i,
    input  logic             tx_marker_notice_i,
    input  logic             tx_flit_launch_i,
    output logic             tx_nak_hold_o
);

  `include "ag_assert.svh"

  // A nak word let through just before the hold rises can still stall the lane a few cycles later, so a
  // control flit is stamped only once the hold has been up this long.
  localparam int unsigned HoldLead = 4;
  localparam int unsigned HoldAgeW = 3;
  localparam int unsigned PaceW = 4;
  localparam int unsigned CrcW = 32;
  localparam int unsigned HalfBytes = Crc0Byte;  // bytes under each CRC
  localparam int unsigned CrcOffset = BeatW - CrcW;  // CRC field inside beats 1 and 3
  localparam int unsigned InFlightW = 2;

  typedef logic [NumSlots-1:0][SlotW-1:0] slots_t;

  typedef enum logic [1:0] {
    CRC_NONE = 2'd0,
    CRC_LOW  = 2'd1,  // CRC0 from beats 0 and 1
    CRC_HIGH = 2'd2   // CRC1 from beats 2 and 3
  } crc_phase_e;

  // FLIT IMAGE
  function automatic logic [FlitW-1:0] flit_image(input flit_hdr_t hdr, input slot_map_t map,
                                                  input slots_t slots);
    logic [FlitW-1:0] flit;
    flit = '0;
    flit[8*HdrByte+:32] = hdr;
    flit[8*SlotMapByte+:32] = map;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      for (int unsigned j = 0; j < SlotBytes; j++) begin
        flit[8*slot_byte(s, j)+:8] = slots[s][8*j+:8];
      end
    end
    return flit;
  endfunction

  // cycles from the decision to the first word on the lanes
  function automatic logic [StampW-1:0] launch_offset(input width_e width, input logic marker);
    logic [StampW-1:0] beat_cycles;
    case (width)
      WIDTH_X16: beat_cycles = 1;
      WIDTH_X8:  beat_cycles = 2;
      WIDTH_X4:  beat_cycles = 4;
      default:   beat_cycles = 4;
    endcase
    return (beat_cycles << 1) + StampW'(LaneTxLat) + StampW'(marker);
  endfunction

  // SIGNALS
  logic [BeatW-1:0] beat_q, beat_d;
  logic beat_valid_q;
  logic beat_sof_q, beat_sof_d;
  logic [1:0] beat_idx_q, beat_idx_d;
  logic beat_ctrl_q, beat_ctrl_d;
  logic [StampW-1:0] beat_stamp_q, beat_stamp_d;

  flit_hdr_t stage_hdr_q, stage_hdr;
  slot_map_t                                stage_map_q;
  slots_t                                   stage_slots_q;
  logic       [                 StampW-1:0] stage_stamp_q;
  logic       [                  FlitW-1:0] stage_image;

  flit_hdr_t                                next_hdr;
  slot_map_t                                next_map;
  slots_t                                   next_slots;
  logic       [                 StampW-1:0] next_stamp;
  ctrl_msg_t                                stamped_ctrl;
  logic       [                  BeatW-1:0] idle_beat;

  logic                                     refresh;
  logic                                     accept;
  logic                                     decide;
  logic                                     ctrl_go;
  logic                                     payload_go;
  logic                                     take_q;
  logic       [                   SeqW-1:0] next_seq_q;
  logic       [                  PaceW-1:0] pace_q;

  crc_phase_e                               phase_q;
  logic       [            8*BeatBytes-1:0] crc_low_data;
  logic       [8*(HalfBytes-BeatBytes)-1:0] crc_high_data;
  logic       [                   CrcW-1:0] crc_low_part;
  logic       [                   CrcW-1:0] crc_high_part;
  logic       [                   CrcW-1:0] preset_shifted;
  logic       [                   CrcW-1:0] crc_sum;
  logic       [                   CrcW-1:0] crc0_q;
  logic       [                   CrcW-1:0] crc1_q;

  logic                                     ctrl_ready_q;
  logic                                     ctrl_take;
  logic ctrl_pend_q, ctrl_pend_d;
  ctrl_msg_t ctrl_q;
  logic [InFlightW-1:0] ctrl_flight_q, ctrl_flight_d;
  logic ctrl_launch;
  logic hold_q, hold_d;
  logic [ HoldAgeW-1:0]             hold_age_q;

  logic                             sof_accept;
  logic [LaneTxLat-1:0]             launch_sof_q;
  logic [LaneTxLat-1:0]             launch_ctrl_q;
  logic [LaneTxLat-1:0][StampW-1:0] launch_stamp_q;

  // DECISION
  // The next flit is chosen as beat 2 of the current one is taken. The lanes then take exactly one beat per
  // beat time until the next flit starts, plus one cycle when a marker is announced.
  assign refresh = !flit_en_i || !beat_valid_q;
  assign accept = beat_valid_q && tx_beat_ready_i;
  assign decide = !refresh && accept && (beat_idx_q == 2'd2);
  assign ctrl_go = ctrl_pend_q && (hold_age_q >= HoldAgeW'(HoldLead));
  assign payload_go  = !ctrl_go && link_up_i && ((pack_count_i != '0) || hdr_credit_valid_i) &&
                       (pace_q == '0);
  assign pack_take_o = decide && payload_go;

  always_comb begin
    next_hdr           = '0;
    next_hdr.seq       = next_seq_q;
    next_hdr.ack_kind  = ack_valid_i ? ACK_ACK : ACK_NONE;
    next_hdr.ack_seq   = ack_seq_i;
    next_hdr.kind      = FLIT_IDLE;
    next_map           = '0;
    next_map.up        = up_flag_i;
    next_slots         = '0;
    next_stamp         = time_i + launch_offset(width_i, tx_marker_notice_i);
    stamped_ctrl       = ctrl_q;
    stamped_ctrl.stamp = next_stamp;

    if (!refresh && ctrl_go) begin
      next_hdr.kind    = FLIT_CONTROL;
      next_map.slot[0] = SLOT_HEAD;
      next_slots[0]    = stamped_ctrl;
    end else if (!refresh && payload_go) begin
      next_hdr.kind = FLIT_PAYLOAD;
      next_map.slot = pack_map_i;
      next_slots    = pack_slots_i;
    end
  end

  // idle flits carry only the header and the up flag
  assign idle_beat = {{(BeatW - 64) {1'b0}}, next_map, next_hdr};

  // STAGED FLIT
  // The header credit is taken the cycle after the decision and patched into the staged header.
  always_comb begin
    stage_hdr = stage_hdr_q;
    if (take_q && hdr_credit_valid_i) begin
      stage_hdr.credit_class = hdr_credit_class_i;
      stage_hdr.credit_count = hdr_credit_count_i;
    end
  end

  assign stage_image = flit_image(stage_hdr, stage_map_q, stage_slots_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_hdr_q   <= '0;
      stage_map_q   <= '0;
      stage_slots_q <= '0;
      stage_stamp_q <= '0;
    end else if (refresh || decide) begin
      stage_hdr_q   <= next_hdr;
      stage_map_q   <= next_map;
      stage_slots_q <= next_slots;
      stage_stamp_q <= next_stamp;
    end else if (take_q) begin
      stage_hdr_q <= stage_hdr;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q     <= 1'b0;
      next_seq_q <= '0;
      pace_q     <= '0;
    end else begin
      take_q <= decide && payload_go;

      if (cold_start_i) begin
        next_seq_q <= '0;
      end else if (decide && payload_go) begin
        next_seq_q <= next_seq_q + 1'b1;
      end

      // A flit of m messages keeps the next payload flit start m cycles after its own. Decisions are one flit
      // time apart, and the count is read one cycle after it is loaded, so m - 1 is loaded.
      if (refresh) begin
        pace_q <= '0;
      end else if (decide && payload_go) begin
        pace_q <= (pack_count_i != '0) ? pack_count_i - 1'b1 : '0;
      end else if (pace_q != '0) begin
        pace_q <= pace_q - 1'b1;
      end
    end
  end

  assign hdr_credit_take_o = take_q;

  // CRC
  // Two trees serve both halves, CRC0 the cycle after the decision and CRC1 the cycle after that. While the
  // lanes are not taking flits the idle flit is rebuilt every cycle and CRC0 comes straight from it.
  always_comb begin
    if (refresh) begin
      crc_low_data  = idle_beat;
      crc_high_data = '0;
    end else if (phase_q == CRC_LOW) begin
      crc_low_data  = stage_image[0+:8*BeatBytes];
      crc_high_data = stage_image[8*BeatBytes+:8*(HalfBytes-BeatBytes)];
    end else begin
      crc_low_data  = stage_image[8*Half1Byte+:8*BeatBytes];
      crc_high_data = stage_image[8*(Half1Byte+BeatBytes)+:8*(HalfBytes-BeatBytes)];
    end
  end

  ag_crc32_part #(
      .RangeBytes(HalfBytes),
      .FirstByte (0),
      .Bytes     (BeatBytes)
  ) u_crc_low (
      .data_i(crc_low_data),
      .part_o(crc_low_part)
  );

  ag_crc32_part #(
      .RangeBytes(HalfBytes),
      .FirstByte (BeatBytes),
      .Bytes     (HalfBytes - BeatBytes)
  ) u_crc_high (
      .data_i(crc_high_data),
      .part_o(crc_high_part)
  );

  // all-ones preset run over the half, then inverted
  ag_crc32_shift #(
      .Shift(8 * HalfBytes)
  ) u_crc_preset (
      .state_i('1),
      .state_o(preset_shifted)
  );

  assign crc_sum = crc_low_part ^ crc_high_part ^ ~preset_shifted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= CRC_NONE;
      crc0_q  <= '0;
      crc1_q  <= '0;
    end else begin
      if (refresh) begin
        phase_q <= CRC_HIGH;
      end else if (decide) begin
        phase_q <= CRC_LOW;
      end else if (phase_q == CRC_LOW) begin
        phase_q <= CRC_HIGH;
      end else begin
        phase_q <= CRC_NONE;
      end

      if (refresh || (phase_q == CRC_LOW)) begin
        crc0_q <= crc_sum;
      end
      if (!refresh && (phase_q == CRC_HIGH)) begin
        crc1_q <= crc_sum;
      end
    end
  end

  // SERIALIZER
  always_comb begin
    beat_d       = beat_q;
    beat_idx_d   = beat_idx_q;
    beat_sof_d   = beat_sof_q;
    beat_ctrl_d  = beat_ctrl_q;
    beat_stamp_d = beat_stamp_q;

    if (refresh) begin
      beat_d       = idle_beat;
      beat_idx_d   = 2'd0;
      beat_sof_d   = 1'b1;
      beat_ctrl_d  = 1'b0;
      beat_stamp_d = '0;
    end else if (accept) begin
      beat_idx_d = beat_idx_q + 2'd1;
      beat_sof_d = 1'b0;
      case (beat_idx_q)
        2'd0: begin
          beat_d = stage_image[BeatW+:BeatW];
          beat_d[CrcOffset+:CrcW] = crc0_q;
        end
        2'd1: beat_d = stage_image[2*BeatW+:BeatW];
        2'd2: begin
          beat_d = stage_image[3*BeatW+:BeatW];
          beat_d[CrcOffset+:CrcW] = crc1_q;
        end
        default: begin
          beat_d       = stage_image[0+:BeatW];
          beat_sof_d   = 1'b1;
          beat_ctrl_d  = (stage_hdr.kind == FLIT_CONTROL);
          beat_stamp_d = stage_stamp_q;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q       <= '0;
      beat_valid_q <= 1'b0;
      beat_idx_q   <= '0;
      beat_sof_q   <= 1'b0;
      beat_ctrl_q  <= 1'b0;
      beat_stamp_q <= '0;
    end else begin
      beat_q       <= beat_d;
      beat_valid_q <= 1'b1;
      beat_idx_q   <= beat_idx_d;
      beat_sof_q   <= beat_sof_d;
      beat_ctrl_q  <= beat_ctrl_d;
      beat_stamp_q <= beat_stamp_d;
    end
  end

  assign tx_beat_o       = beat_q;
  assign tx_beat_valid_o = beat_valid_q;
  assign tx_beat_sof_o   = beat_sof_q;

  // LAUNCH TRACKING
  assign sof_accept      = !refresh && accept && beat_sof_q;
  assign ctrl_launch     = launch_sof_q[LaneTxLat-1] && launch_ctrl_q[LaneTxLat-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      launch_sof_q   <= '0;
      launch_ctrl_q  <= '0;
      launch_stamp_q <= '0;
    end else if (refresh) begin
      launch_sof_q  <= '0;
      launch_ctrl_q <= '0;
    end else begin
      launch_sof_q <= {launch_sof_q[LaneTxLat-2:0], sof_accept};
      launch_ctrl_q <= {launch_ctrl_q[LaneTxLat-2:0], sof_accept && beat_ctrl_q};
      launch_stamp_q[0] <= beat_stamp_q;
      for (int unsigned i = 1; i < LaneTxLat; i++) begin
        launch_stamp_q[i] <= launch_stamp_q[i-1];
      end
    end
  end

  // CONTROL MESSAGES AND NAK HOLD
  assign ctrl_take = ctrl_tx_valid_i && ctrl_ready_q;
  assign ctrl_pend_d = flit_en_i && ((ctrl_pend_q && !(decide && ctrl_go)) || ctrl_take);
  assign ctrl_flight_d = !flit_en_i ? '0 :
                         ctrl_flight_q + InFlightW'(decide && ctrl_go) - InFlightW'(ctrl_launch);
  assign hold_d = ctrl_pend_d || (ctrl_flight_d != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_ready_q  <= 1'b0;
      ctrl_pend_q   <= 1'b0;
      ctrl_flight_q <= '0;
      hold_q        <= 1'b0;
      hold_age_q    <= '0;
    end else begin
      ctrl_ready_q  <= flit_en_i && !ctrl_pend_d;
      ctrl_pend_q   <= ctrl_pend_d;
      ctrl_flight_q <= ctrl_flight_d;
      hold_q        <= hold_d;
      if (!(hold_q && hold_d)) begin
        hold_age_q <= '0;
      end else if (hold_age_q != '1) begin
        hold_age_q <= hold_age_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ctrl_take) begin
      ctrl_q <= ctrl_tx_i;
    end
  end

  assign ctrl_tx_ready_o = ctrl_ready_q;
  assign tx_nak_hold_o   = hold_q;

  // ASSERTIONS
  `AG_ASSERT(BeatWhenReady, flit_en_i && tx_beat_ready_i |-> tx_beat_valid_o)
  `AG_ASSERT(LaunchWhenPredicted, flit_en_i && launch_sof_q[LaneTxLat-1] |-> tx_flit_launch_i)
  `AG_ASSERT(LaunchOnlyPredicted, flit_en_i && tx_flit_launch_i |-> launch_sof_q[LaneTxLat-1])
  `AG_ASSERT(StampIsLaunchTime, flit_en_i && ctrl_launch |-> time_i == launch_stamp_q[LaneTxLat-1])
  `AG_ASSERT(HoldUntilLaunch, ctrl_flight_q != '0 |-> tx_nak_hold_o)
  `AG_ASSERT(FlightBounded, ctrl_flight_q != '1)
  `AG_ASSERT(WidthSteady, flit_en_i && $past(flit_en_i) |-> $stable(width_i))
  `AG_ASSERT(PayloadOnlyUp, pack_take_o |-> link_up_i)
  `AG_ASSERT(CtrlOneSlot, ctrl_tx_valid_i |-> ctrl_tx_i.head.len == 3'd1)
  `AG_ASSERT_KNOWN(ValidKnown, tx_beat_valid_o)
  `AG_ASSERT_KNOWN(SofKnown, tx_beat_sof_o)
  `AG_ASSERT_KNOWN(HoldKnown, tx_nak_hold_o)
  `AG_COVER(ControlWithMarker, decide && ctrl_go && tx_marker_notice_i)
  `AG_COVER(PacedPayload, decide && !ctrl_go && link_up_i && (pack_count_i != '0) && (pace_q != '0))

endmodule
