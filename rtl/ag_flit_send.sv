// Flit choice, header, launch stamp, CRC insertion and beat serializer.
module ag_flit_send
  import ag_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic   [StampW-1:0] time_i,
    input logic                flit_en_i,
    input logic                up_flag_i,  // up flag of the flits sent (ag_replay)
    input logic                link_up_i,
    input width_e              width_i,

    // PACKED FLIT
    input  logic       [         3:0]            pack_count_i,
    input  slot_code_e [NumSlots-1:0]            pack_map_i,
    input  logic       [NumSlots-1:0][SlotW-1:0] pack_slots_i,
    output logic                                 pack_take_o,

    // HEADER FIELDS
    input  logic                    hdr_credit_valid_i,
    input  logic      [ ClassW-1:0] hdr_credit_class_i,
    input  logic      [CreditW-1:0] hdr_credit_count_i,
    output logic                    hdr_credit_take_o,
    input  ack_kind_e               ack_kind_i,
    input  logic      [   SeqW-1:0] ack_seq_i,

    // REPLAY
    input  logic [ SeqW-1:0] tx_next_seq_i,
    input  logic [ SeqW-1:0] tx_idle_seq_i,
    input  logic             tx_new_ok_i,
    output logic [      1:0] tx_new_stream_o,
    output logic [      3:0] tx_new_coh_o,
    input  logic             replay_valid_i,
    input  logic [FlitW-1:0] replay_flit_i,
    output logic             replay_take_o,
    output logic             store_valid_o,
    output logic [      1:0] store_beat_o,
    output logic [BeatW-1:0] store_data_o,

    // CONTROL MESSAGES
    input  logic      ctrl_tx_valid_i,
    input  ctrl_msg_t ctrl_tx_i,
    output logic      ctrl_tx_ready_o,
    output logic      ctrl_tx_launch_o, // first word of a control flit on the lanes

    // LANES
    output logic [BeatW-1:0] tx_beat_o,
    output logic             tx_beat_valid_o,
    output logic             tx_beat_sof_o,
    input  logic             tx_beat_ready_i,
    input  logic             tx_marker_notice_i,
    input  logic             tx_flit_launch_i,
    output logic             tx_nak_hold_o,

    // DETERMINISTIC STREAM
    output logic [4:0] to_choice_o,  // cycles to the next flit choice as known now, 0 when overdue
    output logic choice_due_o,  // a flit may be chosen this cycle, whatever the lane's ready
    output logic choice_paced_o,  // the pacing will hold that choice back
    output logic [1:0] flagged_launch_o,  // flagged stream beats in the new payload flit launched now
    output logic [1:0][31:0] flagged_due_o  // their due times in slot order, for the drain check
);

  `include "ag_assert.svh"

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

  // slots of a stored flit image, the inverse of flit_image
  function automatic slots_t image_slots(input logic [FlitW-1:0] flit);
    slots_t slots;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      for (int unsigned j = 0; j < SlotBytes; j++) begin
        slots[s][8*j+:8] = flit[8*slot_byte(s, j)+:8];
      end
    end
    return slots;
  endfunction

  function automatic logic [3:0] head_count(input slot_code_e [NumSlots-1:0] map);
    logic [3:0] count;
    count = '0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      count = count + 4'(map[s] == SLOT_HEAD);
    end
    return count;
  endfunction

  // cycles from the take of beat 2 to the choice of the next flit, 2B - 2
  function automatic logic [2:0] choice_delay(input width_e lane_width);
    case (lane_width)
      WIDTH_X16: return 3'd0;
      WIDTH_X8:  return 3'd2;
      default:   return 3'd6;
    endcase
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
  logic       [                        2:0] delay;
  logic       [                        2:0] wait_q;
  logic                                     held_at_beat2_q;
  logic                                     staged_q;
  logic                                     first_wait_q;
  logic                                     load_first;
  logic                                     ctrl_go;
  logic                                     payload_go;
  logic                                     replay_go;
  logic                                     take_q;
  logic       [                  PaceW-1:0] pace_q;
  // the ack fields and the up flag of a stored flit are regenerated, so they are not read
  // verilator lint_off UNUSEDSIGNAL
  flit_hdr_t                                replay_hdr;
  slot_map_t                                replay_map;
  // verilator lint_on UNUSEDSIGNAL
  logic       [                        3:0] replay_count;
  logic       [                        2:0] store_left_q;
  logic       [                        1:0] store_beat_q;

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

  logic                             sof_accept;
  logic [LaneTxLat-1:0]             launch_sof_q;
  logic [LaneTxLat-1:0]             launch_ctrl_q;
  logic [LaneTxLat-1:0][StampW-1:0] launch_stamp_q;

  logic [4:0] to_choice_q, to_choice;
  logic [1:0] pack_flagged;
  logic [1:0] stage_flagged_q;
  logic [1:0] beat_flagged_q, beat_flagged_d;
  logic [LaneTxLat-1:0][1:0] launch_flagged_q;

  // DECISION
  // The next flit is chosen 2B - 2 cycles after beat 2 of the current one is taken, which is two cycles
  // before the lanes take its beat 0, one more with a marker. The lanes take exactly one beat per beat time
  // until the next flit starts, plus one cycle when a marker is announced, so only a nak word moves it.
  assign refresh = !flit_en_i || !beat_valid_q;
  assign accept = beat_valid_q && tx_beat_ready_i;
  assign delay = choice_delay(width_i);
  assign decide = !refresh && ((accept && (beat_idx_q == 2'd2) && (delay == '0)) || (wait_q == 3'd1));

  // The choice without the lane's ready, so that the packer can refuse a link message from registers.
  assign choice_due_o = !refresh && (((beat_idx_q == 2'd2) && (delay == '0)) || (wait_q == 3'd1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q          <= '0;
      held_at_beat2_q <= 1'b0;
    end else if (refresh) begin
      wait_q          <= '0;
      held_at_beat2_q <= 1'b0;
    end else if (accept && (beat_idx_q == 2'd2)) begin
      wait_q          <= delay;
      held_at_beat2_q <= hold_q;
    end else if (wait_q != '0) begin
      wait_q <= wait_q - 3'd1;
    end
  end

  // A staged resent flit goes first, then a control flit under the hold, then new payload.
  assign replay_hdr = flit_hdr_t'(replay_flit_i[8*HdrByte+:32]);
  assign replay_map = slot_map_t'(replay_flit_i[8*SlotMapByte+:32]);
  assign replay_count = head_count(replay_map.slot);
  assign replay_go = replay_valid_i && link_up_i && up_flag_i && (pace_q == '0);
  // A control flit needs the hold since beat 2 was taken, because a nak word planned after that moves the
  // launch.
  assign ctrl_go = !replay_go && ctrl_pend_q && hold_q && ((delay == '0) || held_at_beat2_q);
  assign payload_go  = !replay_go && !ctrl_go && link_up_i && up_flag_i && tx_new_ok_i &&
                       ((pack_count_i != '0) || hdr_credit_valid_i) && (pace_q == '0);
  assign pack_take_o = decide && payload_go;
  assign replay_take_o = decide && replay_go;

  // stream and coherence messages of a new flit, for the counts dropped at a cold link-up
  always_comb begin
    tx_new_stream_o = '0;
    tx_new_coh_o    = '0;
    pack_flagged    = '0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      if (pack_map_i[s] == SLOT_HEAD) begin
        if (pack_slots_i[s][ClassW-1:0] == ClassW'(CLS_STREAM)) begin
          tx_new_stream_o = tx_new_stream_o + 2'd1;
          pack_flagged    = pack_flagged + 2'(pack_slots_i[s][StreamDetBit]);
        end
        if ((pack_slots_i[s][ClassW-1:0] >= ClassW'(CLS_CREQ)) &&
            (pack_slots_i[s][ClassW-1:0] <= ClassW'(CLS_CRSP))) begin
          tx_new_coh_o = tx_new_coh_o + 4'd1;
        end
      end
    end
  end

  always_comb begin
    next_hdr           = '0;
    next_hdr.seq       = tx_idle_seq_i;
    next_hdr.ack_kind  = up_flag_i ? ack_kind_i : ACK_NONE;
    next_hdr.ack_seq   = ack_seq_i;
    next_hdr.kind      = FLIT_IDLE;
    next_map           = '0;
    next_map.up        = up_flag_i;
    next_slots         = '0;
    next_stamp         = time_i + StampW'(2 + LaneTxLat) + StampW'(tx_marker_notice_i);
    stamped_ctrl       = ctrl_q;
    stamped_ctrl.stamp = next_stamp;

    if (!refresh && ctrl_go) begin
      next_hdr.kind    = FLIT_CONTROL;
      next_map.slot[0] = SLOT_HEAD;
      next_slots[0]    = stamped_ctrl;
    end else if (!refresh && replay_go) begin
      next_hdr.seq          = replay_hdr.seq;
      next_hdr.kind         = FLIT_PAYLOAD;
      next_hdr.credit_class = replay_hdr.credit_class;
      next_hdr.credit_count = replay_hdr.credit_count;
      next_map.slot         = replay_map.slot;
      next_slots            = image_slots(replay_flit_i);
    end else if (!refresh && payload_go) begin
      next_hdr.seq  = tx_next_seq_i;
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

  // The stage keeps a new flit until its last beat is stored, even when the lanes stop under it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_hdr_q   <= '0;
      stage_map_q   <= '0;
      stage_slots_q <= '0;
      stage_stamp_q <= '0;
    end else if ((refresh && (store_left_q <= 3'd1)) || decide) begin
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
      stage_flagged_q <= '0;
    end else if ((refresh && (store_left_q <= 3'd1)) || decide) begin
      stage_flagged_q <= (!refresh && payload_go) ? pack_flagged : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q       <= 1'b0;
      pace_q       <= '0;
      store_left_q <= '0;
      store_beat_q <= '0;
    end else begin
      take_q <= decide && payload_go;

      // A flit of m messages keeps the next payload flit start m cycles after its own. Decisions are one flit
      // time apart, and the count is read one cycle after it is loaded, so m - 1 is loaded.
      if (refresh) begin
        pace_q <= '0;
      end else if (decide && payload_go) begin
        pace_q <= (pack_count_i != '0) ? pack_count_i - 1'b1 : '0;
      end else if (decide && replay_go) begin
        pace_q <= (replay_count != '0) ? replay_count - 1'b1 : '0;
      end else if (pace_q != '0) begin
        pace_q <= pace_q - 1'b1;
      end

      // store beats 0 to 3 of a new flit in the four cycles after its choice
      if (decide && payload_go) begin
        store_left_q <= 3'd4;
        store_beat_q <= 2'd0;
      end else if (store_left_q != '0) begin
        store_left_q <= store_left_q - 1'b1;
        store_beat_q <= store_beat_q + 2'd1;
      end
    end
  end

  assign hdr_credit_take_o = take_q;
  assign store_valid_o     = (store_left_q != '0);
  assign store_beat_o      = store_beat_q;
  assign store_data_o      = stage_image[BeatW*store_beat_q+:BeatW];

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
  // Beat 0 is loaded as beat 3 is taken when the next flit has been staged by then, else in the cycle after
  // its choice. The lanes take nothing in between.
  assign load_first = !refresh && staged_q && ((accept && (beat_idx_q == 2'd3)) || first_wait_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_q     <= 1'b0;
      first_wait_q <= 1'b0;
    end else if (refresh) begin
      staged_q     <= 1'b0;
      first_wait_q <= 1'b0;
    end else begin
      staged_q     <= decide || (staged_q && !load_first);
      first_wait_q <= (first_wait_q || (accept && (beat_idx_q == 2'd3))) && !load_first;
    end
  end

  always_comb begin
    beat_d         = beat_q;
    beat_idx_d     = beat_idx_q;
    beat_sof_d     = beat_sof_q;
    beat_ctrl_d    = beat_ctrl_q;
    beat_stamp_d   = beat_stamp_q;
    beat_flagged_d = beat_flagged_q;

    if (refresh) begin
      beat_d         = idle_beat;
      beat_idx_d     = 2'd0;
      beat_sof_d     = 1'b1;
      beat_ctrl_d    = 1'b0;
      beat_stamp_d   = '0;
      beat_flagged_d = '0;
    end else if (load_first) begin
      beat_idx_d     = 2'd0;
      beat_d         = stage_image[0+:BeatW];
      beat_sof_d     = 1'b1;
      beat_ctrl_d    = (stage_hdr.kind == FLIT_CONTROL);
      beat_stamp_d   = stage_stamp_q;
      beat_flagged_d = stage_flagged_q;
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
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q         <= '0;
      beat_valid_q   <= 1'b0;
      beat_idx_q     <= '0;
      beat_sof_q     <= 1'b0;
      beat_ctrl_q    <= 1'b0;
      beat_stamp_q   <= '0;
      beat_flagged_q <= '0;
    end else begin
      beat_q         <= beat_d;
      beat_valid_q   <= 1'b1;
      beat_idx_q     <= beat_idx_d;
      beat_sof_q     <= beat_sof_d;
      beat_ctrl_q    <= beat_ctrl_d;
      beat_stamp_q   <= beat_stamp_d;
      beat_flagged_q <= beat_flagged_d;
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
      launch_sof_q     <= '0;
      launch_ctrl_q    <= '0;
      launch_stamp_q   <= '0;
      launch_flagged_q <= '0;
    end else if (refresh) begin
      launch_sof_q     <= '0;
      launch_ctrl_q    <= '0;
      launch_flagged_q <= '0;
    end else begin
      launch_sof_q <= {launch_sof_q[LaneTxLat-2:0], sof_accept};
      launch_ctrl_q <= {launch_ctrl_q[LaneTxLat-2:0], sof_accept && beat_ctrl_q};
      launch_flagged_q <= {launch_flagged_q[LaneTxLat-2:0], sof_accept ? beat_flagged_q : 2'd0};
      launch_stamp_q[0] <= beat_stamp_q;
      for (int unsigned i = 1; i < LaneTxLat; i++) begin
        launch_stamp_q[i] <= launch_stamp_q[i-1];
      end
    end
  end

  assign flagged_launch_o = launch_sof_q[LaneTxLat-1] ? launch_flagged_q[LaneTxLat-1] : '0;

  // DUE TIMES OF FLAGGED BEATS
  // They follow the flagged counts down the same stages. Only the drain check in simulation reads them, so
  // synthesis drives zero.
`ifndef SYNTHESIS
  logic [1:0][31:0] pack_due;
  logic [1:0][31:0] stage_due_q;
  logic [1:0][31:0] beat_due_q;
  logic [LaneTxLat-1:0][1:0][31:0] launch_due_q;

  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    stream_msg_t head;  // the head slot alone
    // verilator lint_on UNUSEDSIGNAL
    int unsigned found;
    pack_due = '0;
    found    = 0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      head = stream_msg_t'(MsgW'(pack_slots_i[s]));
      if ((pack_map_i[s] == SLOT_HEAD) && (head.head.cls == ClassW'(CLS_STREAM)) && head.det) begin
        if (found < 2) begin
          pack_due[found] = head.due;
        end
        found++;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_due_q  <= '0;
      beat_due_q   <= '0;
      launch_due_q <= '0;
    end else begin
      if ((refresh && (store_left_q <= 3'd1)) || decide) begin
        stage_due_q <= pack_due;
      end
      if (load_first) begin
        beat_due_q <= stage_due_q;
      end
      if (!refresh) begin
        launch_due_q <= {launch_due_q[LaneTxLat-2:0], beat_due_q};
      end
    end
  end

  assign flagged_due_o = launch_due_q[LaneTxLat-1];
`else
  assign flagged_due_o = '0;
`endif

  // NEXT CHOICE
  // At a choice the next one is a flit time away, one cycle more when a marker goes ahead of the flit just
  // chosen. Only a nak word can move it later, and the count then waits at zero.
  assign to_choice = decide ? 5'(width_cycles(
      width_i
  )) + 5'(tx_marker_notice_i) : (to_choice_q != '0) ? to_choice_q - 5'd1 : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      to_choice_q <= '0;
    end else if (refresh) begin
      to_choice_q <= '0;
    end else begin
      to_choice_q <= to_choice;
    end
  end

  assign to_choice_o = refresh ? '0 : to_choice;

  // PACED CHOICE
  // A flit with more messages than the flit time has cycles, packed or resent from before a retrain to a
  // wider width, holds the next choice back through its pacing. At a choice the count of the flit that may
  // go is used whether it goes or not, which can only shut the stream window for one choice too many.
  logic [3:0] chosen_count;

  assign chosen_count = replay_go ? replay_count : pack_count_i;
  assign choice_paced_o = (5'(pace_q) > to_choice) || (decide && (5'(chosen_count) > to_choice));

  // CONTROL MESSAGES AND NAK HOLD
  assign ctrl_take = ctrl_tx_valid_i && ctrl_ready_q;
  assign ctrl_pend_d = flit_en_i && ((ctrl_pend_q && !(decide && ctrl_go)) || ctrl_take);
  assign ctrl_flight_d = !flit_en_i ? '0 :
                         ctrl_flight_q + InFlightW'(decide && ctrl_go) - InFlightW'(ctrl_launch);

  // Only a nak word planned in the cycle beat 2 is taken or later moves the launch, because the lane planned
  // the first word of beat 2 the cycle before. The hold therefore rises once beat 1 has been taken, so it is
  // up from beat 2 to every choice a control flit can win, and it lasts until that flit has launched.
  assign hold_d = (ctrl_flight_d != '0) ||
                  (ctrl_pend_d && !refresh && !(decide && ctrl_go) &&
                   ((beat_idx_q == 2'd2) || ((beat_idx_q == 2'd1) && accept) || (wait_q != '0)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_ready_q  <= 1'b0;
      ctrl_pend_q   <= 1'b0;
      ctrl_flight_q <= '0;
      hold_q        <= 1'b0;
    end else begin
      ctrl_ready_q  <= flit_en_i && !ctrl_pend_d;
      ctrl_pend_q   <= ctrl_pend_d;
      ctrl_flight_q <= ctrl_flight_d;
      hold_q        <= hold_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ctrl_take) begin
      ctrl_q <= ctrl_tx_i;
    end
  end

  assign ctrl_tx_ready_o = ctrl_ready_q;
  assign ctrl_tx_launch_o = ctrl_launch;
  assign tx_nak_hold_o = hold_q;

  // ASSERTIONS
  `AG_ASSERT(BeatWhenReady, flit_en_i && tx_beat_ready_i |-> tx_beat_valid_o)
  `AG_ASSERT(LaunchWhenPredicted, flit_en_i && launch_sof_q[LaneTxLat-1] |-> tx_flit_launch_i)
  `AG_ASSERT(LaunchOnlyPredicted, flit_en_i && tx_flit_launch_i |-> launch_sof_q[LaneTxLat-1])
  `AG_ASSERT(StampIsLaunchTime, flit_en_i && ctrl_launch |-> time_i == launch_stamp_q[LaneTxLat-1])
  `AG_ASSERT(HoldUntilLaunch, ctrl_flight_q != '0 |-> tx_nak_hold_o)
  `AG_ASSERT(FlightBounded, ctrl_flight_q != '1)
  `AG_ASSERT(WidthSteady, flit_en_i && $past(flit_en_i) |-> $stable(width_i))
  `AG_ASSERT(PayloadOnlyUp, pack_take_o |-> link_up_i)
  `AG_ASSERT(ReplayOnlyUp, replay_take_o |-> link_up_i)
  `AG_ASSERT(TakeOnlyFlagged, pack_take_o || replay_take_o |-> up_flag_i)
  `AG_ASSERT(OneChoice, !(pack_take_o && replay_take_o))
  `AG_ASSERT(StoreBeforeNextTake, pack_take_o |-> store_left_q <= 3'd1)
  `AG_ASSERT(ControlUnderHold, decide && ctrl_go |-> hold_q)
  `AG_ASSERT(CtrlOneSlot, ctrl_tx_valid_i |-> ctrl_tx_i.head.len == 3'd1)
  `AG_ASSERT(ChoiceOnlyWhenDue, decide |-> choice_due_o)
  `AG_ASSERT(ChoiceNotEarly, decide && $past(!refresh) |-> $past(to_choice) <= 5'd1)
  `AG_ASSERT(PacedChoiceForeseen, decide && $past(!refresh && !decide) && (pace_q != '0) |-> $past
                                  (choice_paced_o))
  `AG_ASSERT(StagedBeforeBeat0, flit_en_i && tx_beat_ready_i && beat_sof_q |-> !first_wait_q)
  `AG_ASSERT(NoTakeWhileWaiting, flit_en_i && first_wait_q |-> !tx_beat_ready_i)
  `AG_ASSERT_KNOWN(ValidKnown, tx_beat_valid_o)
  `AG_ASSERT_KNOWN(SofKnown, tx_beat_sof_o)
  `AG_ASSERT_KNOWN(HoldKnown, tx_nak_hold_o)
  `AG_COVER(ControlWithMarker, decide && ctrl_go && tx_marker_notice_i)
  `AG_COVER(PacedPayload, decide && !ctrl_go && link_up_i && (pack_count_i != '0) && (pace_q != '0))
  `AG_COVER(PacedReplay, decide && replay_valid_i && link_up_i && (pace_q != '0))
  `AG_COVER(ReplayBeforeControl, decide && replay_go && ctrl_pend_q)
  `AG_COVER(StoreCutByRefresh, refresh && (store_left_q > 3'd1))

endmodule
