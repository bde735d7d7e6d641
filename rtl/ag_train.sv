// Link training, width choice, round trip and link-up handshake.
module ag_train
  import ag_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic [StampW-1:0] time_i,

    // REGISTERS
    input  train_cfg_t    cfg_i,
    input  credit_adv_t   local_adv_i,  // what this die's receive buffer offers
    output train_status_t status_o,

    // SIDEBAND, THROUGH AG_REGS
    output logic    sb_tx_valid_o,
    output sb_msg_t sb_tx_o,
    input  logic    sb_tx_ready_i,
    input  logic    sb_rx_valid_i,  // training opcodes only
    input  sb_msg_t sb_rx_i,

    // LANE CONTROL
    output lane_mode_e                              lane_mode_o,
    output width_e                                  width_o,
    output lane_map_t                               tx_map_o,
    output lane_map_t                               rx_map_o,
    output logic                                    rx_reverse_o,
    output logic                                    pattern_clear_o,
    input  logic       [NumLanes-1:0]               rx_pattern_good_i,
    input  logic       [NumLanes-1:0][LaneIdxW-1:0] rx_pattern_lane_i,
    input  logic                                    rx_locked_i,
    input  logic                                    rx_flit_mode_i,
    input  logic       [NumLanes-1:0]               rx_marker_err_i,

    // FLIT LAYER
    output logic flit_en_o,  // idle and control flits run
    output logic up_flag_o,  // peer's link-up message held: set the up flag, accept payload
    output logic link_up_o,  // committed: payload flits may be sent
    output logic cold_start_o,  // pulse: drop link state, load peer_adv_o
    output credit_adv_t peer_adv_o,
    output logic ctrl_tx_valid_o,
    output ctrl_msg_t ctrl_tx_o,
    input logic ctrl_tx_ready_i,
    input logic ctrl_rx_valid_i,
    input ctrl_msg_t ctrl_rx_i,  // stamp field holds the peer's launch stamp
    input logic [StampW-1:0] ctrl_rx_stamp_i,  // own arrival stamp
    input logic rx_crc_err_i,
    input logic rx_up_flag_i,  // good flit with the up flag
    input logic [SeqW-1:0] rx_expected_seq_i,
    input logic replay_retrain_i,  // the same flit was replayed too often
    output logic [SeqW-1:0] peer_expected_seq_o
);

  `include "ag_assert.svh"

  localparam int unsigned AttemptW = 8;
  localparam int unsigned ResendCycles = 256;  // period of a step's resend burst
  localparam int unsigned ResendW = $clog2(ResendCycles + 1);
  localparam int unsigned TimerW = 20;
  localparam int unsigned BurstW = 5;
  localparam int unsigned FailW = 4;
  // nine head and nine data credit messages, then link-up
  localparam logic [BurstW-1:0] LinkupLast = BurstW'(2 * NumClasses);

  // STATE
  link_state_e                state_q;
  link_state_e                state_d;
  logic        [AttemptW-1:0] attempt_q;
  logic                       cold_q;
  logic        [   FailW-1:0] fail_count_q;
  logic        [  TimerW-1:0] timer_q;
  logic                       enter_request;
  logic                       fail;
  logic                       self_retrain;
  logic                       retrain_start;
  logic                       commit;
  logic                       step_timeout;
  width_e                     own_max;
  width_e                     own_max_q;  // own cap for this training, sent in the request

  assign own_max = (cfg_i.max_width > WIDTH_X16) ? WIDTH_X16 : cfg_i.max_width;

  // SIDEBAND MESSAGES
  logic                  tx_req;
  logic                  tx_free;
  sb_op_e                tx_op;
  logic   [AttemptW-1:0] tx_attempt;
  logic   [AttemptW-1:0] tx_echo;
  logic                  tx_held;
  logic                  tx_pattern;
  logic   [  ClassW-1:0] tx_class;
  logic                  tx_kind;  // 0 head store, 1 data store
  logic   [   RxBufAw:0] tx_reserved;
  logic   [   RxBufAw:0] tx_cap;
  logic                  rx_valid;
  sb_op_e                rx_op;
  logic   [AttemptW-1:0] rx_attempt;
  logic   [AttemptW-1:0] rx_echo;
  logic                  rx_cold;
  logic                  rx_held;
  logic                  rx_pattern;
  width_e                rx_max_width;
  logic   [NumLanes-1:0] rx_mask;
  logic   [  ClassW-1:0] rx_class;
  logic                  rx_kind;
  logic   [   RxBufAw:0] rx_reserved;
  logic   [   RxBufAw:0] rx_cap;
  logic   [    SeqW-1:0] rx_seq;
  logic   [   RxBufAw:0] rx_head_pool;
  logic   [   RxBufAw:0] rx_data_pool;
  logic                  own_valid;
  logic   [NumLanes-1:0] own_mask;
  logic                  own_reversed;

  assign tx_reserved = tx_kind ? local_adv_i.data.reserved[tx_class] : local_adv_i.head.reserved[tx_class];
  assign tx_cap = tx_kind ? local_adv_i.data.cap[tx_class] : local_adv_i.head.cap[tx_class];

  ag_train_sb #(
      .AttemptW(AttemptW)
  ) u_sb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tx_req_i      (tx_req),
      .tx_free_o     (tx_free),
      .tx_op_i       (tx_op),
      .tx_attempt_i  (tx_attempt),
      .tx_echo_i     (tx_echo),
      .tx_cold_i     (cold_q),
      .tx_held_i     (tx_held),
      .tx_pattern_i  (tx_pattern),
      .tx_max_width_i(own_max_q),
      .tx_mask_i     (own_mask),
      .tx_reversed_i (own_reversed),
      .tx_class_i    (tx_class),
      .tx_kind_i     (tx_kind),
      .tx_reserved_i (tx_reserved),
      .tx_cap_i      (tx_cap),
      .tx_seq_i      (rx_expected_seq_i),
      .tx_head_pool_i(local_adv_i.head.pool),
      .tx_data_pool_i(local_adv_i.data.pool),
      .sb_tx_valid_o (sb_tx_valid_o),
      .sb_tx_o       (sb_tx_o),
      .sb_tx_ready_i (sb_tx_ready_i),
      .sb_rx_valid_i (sb_rx_valid_i),
      .sb_rx_i       (sb_rx_i),
      .rx_valid_o    (rx_valid),
      .rx_op_o       (rx_op),
      .rx_attempt_o  (rx_attempt),
      .rx_echo_o     (rx_echo),
      .rx_cold_o     (rx_cold),
      .rx_held_o     (rx_held),
      .rx_pattern_o  (rx_pattern),
      .rx_max_width_o(rx_max_width),
      .rx_mask_o     (rx_mask),
      .rx_class_o    (rx_class),
      .rx_kind_o     (rx_kind),
      .rx_reserved_o (rx_reserved),
      .rx_cap_o      (rx_cap),
      .rx_seq_o      (rx_seq),
      .rx_head_pool_o(rx_head_pool),
      .rx_data_pool_o(rx_data_pool)
  );

  // PEER MESSAGE QUALIFICATION
  logic                         peer_req_q;  // peer's train request held
  logic        [  AttemptW-1:0] peer_attempt_q;
  logic                         peer_cold_q;
  width_e                       peer_max_q;
  logic                         peer_holds_q;  // peer holds own request
  logic                         peer_pattern_q;  // peer lanes send pattern
  logic                         peer_result_q;
  logic        [  NumLanes-1:0] peer_mask_q;
  logic                         peer_locked_q;
  logic        [NumClasses-1:0] credit_held_q;
  logic        [NumClasses-1:0] data_held_q;
  logic                         peer_linkup_q;
  logic                         peer_up_cold_q;
  logic        [      SeqW-1:0] peer_seq_q;
  credit_adv_t                  adv_q;
  logic                         listening;
  logic                         rx_request;
  logic                         rx_new_request;
  logic                         rx_late_request;
  logic                         rx_current;
  logic                         rx_holds_own;
  logic                         peer_restart;
  logic                         peer_retrain;
  logic                         late_state;

  assign listening = !(state_q inside {LS_DISABLED, LS_RESET, LS_BACKOFF});
  assign late_state = state_q inside {LS_ALIGN, LS_PING, LS_LINKUP, LS_UP};
  assign rx_request = rx_valid && listening && rx_op == SB_TRAIN_REQ;
  assign rx_new_request = rx_request && (!peer_req_q || rx_attempt != peer_attempt_q);

  // A cold request without the held bit cannot be a late copy once both sides are past the pattern test, so
  // it comes from a peer that was reset and happened to restart with the same attempt number. Sideband
  // delays must stay well below the pattern test for this to hold.
  assign rx_late_request = rx_request && peer_req_q && rx_attempt == peer_attempt_q && !rx_held
                           && rx_cold && late_state;

  // every other message must name both attempts of the current training
  assign rx_current = rx_valid && listening && rx_op != SB_TRAIN_REQ && peer_req_q
                      && rx_attempt == peer_attempt_q && rx_echo == attempt_q;
  assign rx_holds_own = rx_current
                        || (rx_request && !rx_new_request && rx_held && rx_echo == attempt_q);

  assign peer_restart = state_q != LS_REQUEST && (rx_new_request || rx_late_request);
  assign peer_retrain = state_q != LS_REQUEST && rx_current && rx_op == SB_RETRAIN;

  // PATTERN WINDOW
  logic        window_on_q;
  logic        window_done_q;
  logic [15:0] window_q;
  logic        sample_q;
  logic [ 1:0] sample_late_q;  // sample_q two and one cycles ago
  logic        pattern_clear_q;
  logic        result_ready;

  assign result_ready = window_done_q && !sample_q && (sample_late_q == '0) && own_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_on_q     <= 1'b0;
      window_done_q   <= 1'b0;
      window_q        <= '0;
      sample_q        <= 1'b0;
      sample_late_q   <= '0;
      pattern_clear_q <= 1'b0;
    end else begin
      sample_q        <= 1'b0;
      sample_late_q   <= {sample_late_q[0], sample_q};
      pattern_clear_q <= 1'b0;
      if (state_q != LS_PATTERN || state_d != LS_PATTERN) begin
        window_on_q   <= 1'b0;
        window_done_q <= 1'b0;
      end else if (!window_on_q) begin
        if (peer_pattern_q) begin
          window_on_q     <= 1'b1;
          window_q        <= '0;
          pattern_clear_q <= 1'b1;
        end
      end else if (!window_done_q) begin
        window_q <= window_q + 16'd1;
        if (window_q >= cfg_i.pattern_words) begin
          window_done_q <= 1'b1;
          sample_q      <= 1'b1;
        end
      end
    end
  end

  // WIDTH AND LANE MAPS
  // The clear reaches the lane checkers two cycles after the window opens (pattern_clear_q, then the lane's
  // own register), so the checkers are sampled two cycles after the window count ends. They then cover
  // PATTERN_WORDS + 1 words.
  logic choose_q;
  logic map_done;
  logic map_ok;

  ag_train_map u_map (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .sample_i         (sample_late_q[1]),
      .rx_pattern_good_i(rx_pattern_good_i),
      .rx_pattern_lane_i(rx_pattern_lane_i),
      .own_valid_o      (own_valid),
      .own_mask_o       (own_mask),
      .own_reversed_o   (own_reversed),
      .choose_i         (choose_q),
      .peer_mask_i      (peer_mask_q),
      .own_max_i        (own_max_q),
      .peer_max_i       (peer_max_q),
      .done_o           (map_done),
      .ok_o             (map_ok),
      .width_o          (width_o),
      .tx_map_o         (tx_map_o),
      .rx_map_o         (rx_map_o),
      .tx_lanes_o       (status_o.tx_lanes),
      .rx_lanes_o       (status_o.rx_lanes)
  );

  // ROUND TRIP
  logic flit_en_q;
  logic rtt_done;

  ag_train_rtt u_rtt (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (flit_en_q),
      .ping_en_i      (state_q == LS_PING && rx_flit_mode_i),
      .clear_i        (state_q != LS_PING),
      .width_i        (width_o),
      .done_o         (rtt_done),
      .rtt_o          (status_o.rtt),
      .one_way_o      (status_o.one_way),
      .ctrl_tx_valid_o(ctrl_tx_valid_o),
      .ctrl_tx_o      (ctrl_tx_o),
      .ctrl_tx_ready_i(ctrl_tx_ready_i),
      .ctrl_rx_valid_i(ctrl_rx_valid_i),
      .ctrl_rx_i      (ctrl_rx_i),
      .ctrl_rx_stamp_i(ctrl_rx_stamp_i)
  );

  // RETRAIN THRESHOLDS
  logic error_retrain;

  ag_train_err u_err (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .active_i       (state_q == LS_UP),
      .window_i       (cfg_i.crc_window),
      .crc_thresh_i   (cfg_i.crc_thresh),
      .marker_thresh_i(cfg_i.marker_thresh),
      .rx_crc_err_i   (rx_crc_err_i),
      .rx_marker_err_i(rx_marker_err_i),
      .retrain_o      (error_retrain)
  );

  // NEXT STATE
  logic up_flag_q;
  logic all_held;
  logic link_cold;

  assign all_held = (&credit_held_q) && (&data_held_q) && peer_linkup_q;
  assign link_cold = cold_q || peer_up_cold_q;
  assign step_timeout = timer_q >= cfg_i.train_timeout;

  always_comb begin
    state_d       = state_q;
    enter_request = 1'b0;
    fail          = 1'b0;
    self_retrain  = 1'b0;
    retrain_start = 1'b0;
    commit        = 1'b0;
    case (state_q)
      LS_RESET, LS_DISABLED: enter_request = 1'b1;
      LS_BACKOFF: enter_request = cfg_i.retrain_req || timer_q >= cfg_i.backoff;
      LS_UP: begin
        if (cfg_i.retrain_req || error_retrain) begin
          enter_request = 1'b1;
          self_retrain  = 1'b1;
          retrain_start = 1'b1;
        end else if (replay_retrain_i) begin
          enter_request = 1'b1;
          self_retrain  = 1'b1;
          retrain_start = 1'b1;
        end else if (peer_restart || peer_retrain) begin
          enter_request = 1'b1;
          retrain_start = 1'b1;
        end else if (!rx_flit_mode_i) begin
          // in up the lanes leave flit mode only at the end of the peer's words
          enter_request = 1'b1;
          self_retrain  = 1'b1;
          retrain_start = 1'b1;
        end
      end
      LS_REQUEST, LS_PATTERN, LS_RESULT, LS_ALIGN, LS_PING, LS_LINKUP: begin
        if (cfg_i.retrain_req || peer_restart || peer_retrain) begin
          enter_request = 1'b1;
        end else if (step_timeout || (state_q == LS_RESULT && map_done && !map_ok)) begin
          fail = 1'b1;
        end else begin
          case (state_q)
            // The receive lanes finish the peer's last flits before they take the pattern.
            LS_REQUEST: begin
              if (peer_req_q && peer_holds_q && !rx_new_request && !rx_flit_mode_i) state_d = LS_PATTERN;
            end
            LS_PATTERN: if (result_ready && peer_result_q) state_d = LS_RESULT;
            LS_RESULT:  if (map_done) state_d = LS_ALIGN;
            LS_ALIGN:   if (rx_locked_i && peer_locked_q) state_d = LS_PING;
            LS_PING:    if (rtt_done) state_d = LS_LINKUP;
            LS_LINKUP: begin
              if (up_flag_q && rx_up_flag_i) begin
                state_d = LS_UP;
                commit  = 1'b1;
              end
            end
            LS_RESET, LS_DISABLED, LS_BACKOFF, LS_UP: ;
            default: ;
          endcase
        end
      end
      default: ;
    endcase
    if (enter_request) begin
      state_d = LS_REQUEST;
    end
    if (fail) begin
      state_d = LS_BACKOFF;
    end
    if (!cfg_i.link_en) begin
      state_d       = LS_DISABLED;
      enter_request = 1'b0;
      fail          = 1'b0;
      self_retrain  = 1'b0;
      retrain_start = 1'b0;
      commit        = 1'b0;
    end
  end

  // STATE, ATTEMPT, COLD FLAG
  logic train_fail_q;
  logic retrain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= LS_RESET;
      attempt_q    <= '0;
      cold_q       <= 1'b1;
      fail_count_q <= '0;
      timer_q      <= '0;
      train_fail_q <= 1'b0;
      retrain_q    <= 1'b0;
    end else begin
      state_q      <= state_d;
      train_fail_q <= fail;
      retrain_q    <= retrain_start;

      if (state_d != state_q || enter_request) begin
        timer_q <= '0;
      end else if (timer_q != '1) begin
        timer_q <= timer_q + TimerW'(1'b1);
      end

      if (enter_request) begin
        attempt_q <= attempt_q + AttemptW'(1'b1);
      end

      if (state_d == LS_DISABLED) begin
        cold_q       <= 1'b1;
        fail_count_q <= '0;
      end else if (commit) begin
        cold_q       <= 1'b0;
        fail_count_q <= '0;
      end else if (fail) begin
        if (fail_count_q != '1) begin
          fail_count_q <= fail_count_q + FailW'(1'b1);
        end
        if (cfg_i.cold_after != '0 && fail_count_q + FailW'(1'b1) >= cfg_i.cold_after) begin
          cold_q <= 1'b1;
        end
      end else if (state_q == LS_REQUEST && state_d == LS_PATTERN && peer_cold_q) begin
        cold_q <= 1'b1;
      end
    end
  end

  // PEER STATE HELD
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peer_req_q     <= 1'b0;
      peer_attempt_q <= '0;
      peer_cold_q    <= 1'b0;
      peer_max_q     <= WIDTH_X16;
      own_max_q      <= WIDTH_X16;
      peer_holds_q   <= 1'b0;
      peer_pattern_q <= 1'b0;
      peer_result_q  <= 1'b0;
      peer_mask_q    <= '0;
      peer_locked_q  <= 1'b0;
      credit_held_q  <= '0;
      data_held_q    <= '0;
      peer_linkup_q  <= 1'b0;
      peer_up_cold_q <= 1'b0;
      peer_seq_q     <= '0;
      adv_q          <= '0;
    end else if (enter_request || !listening || state_d == LS_DISABLED || fail) begin
      peer_holds_q   <= 1'b0;
      peer_pattern_q <= 1'b0;
      peer_result_q  <= 1'b0;
      peer_locked_q  <= 1'b0;
      credit_held_q  <= '0;
      data_held_q    <= '0;
      peer_linkup_q  <= 1'b0;
      peer_up_cold_q <= 1'b0;
      // the request that started a restart is kept, its echo names the old attempt
      peer_req_q     <= enter_request && rx_new_request;
      if (enter_request) begin
        own_max_q <= own_max;
      end
      if (enter_request && rx_new_request) begin
        peer_attempt_q <= rx_attempt;
        peer_cold_q    <= rx_cold;
        peer_max_q     <= (rx_max_width > WIDTH_X16) ? WIDTH_X16 : rx_max_width;
      end
    end else begin
      if (rx_new_request) begin
        peer_req_q     <= 1'b1;
        peer_attempt_q <= rx_attempt;
        peer_cold_q    <= rx_cold;
        peer_max_q     <= (rx_max_width > WIDTH_X16) ? WIDTH_X16 : rx_max_width;
        peer_holds_q   <= rx_held && rx_echo == attempt_q;
        peer_pattern_q <= rx_held && rx_echo == attempt_q && rx_pattern;
      end else if (rx_holds_own) begin
        peer_holds_q <= 1'b1;
        if (rx_op == SB_RESULT || (rx_op == SB_TRAIN_REQ && rx_pattern)) begin
          peer_pattern_q <= 1'b1;
        end
      end

      if (rx_current && rx_op == SB_RESULT && !peer_result_q) begin
        peer_result_q <= 1'b1;
        peer_mask_q   <= rx_mask;
      end

      if (rx_current && rx_op == SB_LOCKED) begin
        peer_locked_q <= 1'b1;
      end

      if (rx_current && rx_op == SB_CREDIT && rx_class < ClassW'(NumClasses) && !rx_kind) begin
        credit_held_q[rx_class] <= 1'b1;
        adv_q.head.reserved[rx_class] <= rx_reserved;
        adv_q.head.cap[rx_class] <= rx_cap;
      end

      if (rx_current && rx_op == SB_CREDIT && rx_class < ClassW'(NumClasses) && rx_kind) begin
        data_held_q[rx_class] <= 1'b1;
        adv_q.data.reserved[rx_class] <= rx_reserved;
        adv_q.data.cap[rx_class] <= rx_cap;
      end

      if (rx_current && rx_op == SB_LINKUP && !peer_linkup_q) begin
        peer_linkup_q   <= 1'b1;
        peer_up_cold_q  <= rx_cold;
        peer_seq_q      <= rx_seq;
        adv_q.head.pool <= rx_head_pool;
        adv_q.data.pool <= rx_data_pool;
      end
    end
  end

  // LINK-UP AND COMMIT
  logic                   cold_start_q;
  logic                   link_up_q;
  logic                   locked_q;
  credit_adv_t            peer_adv_q;
  logic        [SeqW-1:0] peer_expected_q;
  lane_mode_e             lane_mode_q;
  logic                   up_ready;

  assign up_ready = state_q == LS_LINKUP && state_d == LS_LINKUP && all_held && !up_flag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cold_start_q    <= 1'b0;
      up_flag_q       <= 1'b0;
      link_up_q       <= 1'b0;
      flit_en_q       <= 1'b0;
      locked_q        <= 1'b0;
      peer_adv_q      <= '0;
      peer_expected_q <= '0;
      lane_mode_q     <= LANE_OFF;
      choose_q        <= 1'b0;
    end else begin
      cold_start_q <= up_ready && link_cold && !cold_start_q;
      if (up_ready && link_cold && !cold_start_q) begin
        peer_adv_q <= adv_q;
      end

      if (!(state_d inside {LS_LINKUP, LS_UP})) begin
        up_flag_q <= 1'b0;
      end else if (up_ready && (!link_cold || cold_start_q)) begin
        up_flag_q       <= 1'b1;
        peer_expected_q <= link_cold ? '0 : peer_seq_q;
      end

      link_up_q <= state_d == LS_UP;
      flit_en_q <= state_d inside {LS_PING, LS_LINKUP, LS_UP};
      locked_q  <= state_d == LS_ALIGN && (locked_q || rx_locked_i);
      choose_q  <= state_q == LS_PATTERN && state_d == LS_RESULT;

      case (state_d)
        LS_PATTERN, LS_RESULT:                         lane_mode_q <= LANE_PATTERN;
        LS_ALIGN:                                      lane_mode_q <= LANE_ALIGN;
        LS_PING, LS_LINKUP, LS_UP:                     lane_mode_q <= LANE_FLIT;
        LS_DISABLED, LS_RESET, LS_REQUEST, LS_BACKOFF: lane_mode_q <= LANE_OFF;
        default:                                       lane_mode_q <= LANE_OFF;
      endcase
    end
  end

  // RESEND BURSTS
  // Each step sends its messages as one burst on entry, on new content, and again every ResendCycles.
  logic                burst_q;
  logic [  BurstW-1:0] burst_index_q;
  logic [ ResendW-1:0] resend_q;
  logic                retrain_pending_q;
  logic [AttemptW-1:0] retrain_attempt_q;
  logic [AttemptW-1:0] retrain_echo_q;
  logic                entry_valid;
  logic                entry_last;
  logic                kick;
  logic                result_ready_q;
  logic                advance;

  always_comb begin
    entry_valid = 1'b0;
    entry_last  = 1'b1;
    tx_op       = SB_NONE;
    tx_attempt  = attempt_q;
    tx_echo     = peer_attempt_q;
    tx_held     = peer_req_q;
    tx_pattern  = 1'b0;
    tx_class    = '0;
    tx_kind     = 1'b0;
    case (state_q)
      LS_REQUEST: begin
        entry_last = burst_index_q == BurstW'(1'b1);
        if (burst_index_q == '0) begin
          entry_valid = retrain_pending_q;
          tx_op       = SB_RETRAIN;
          tx_attempt  = retrain_attempt_q;
          tx_echo     = retrain_echo_q;
        end else begin
          entry_valid = 1'b1;
          tx_op       = SB_TRAIN_REQ;
          tx_echo     = peer_req_q ? peer_attempt_q : '0;
        end
      end
      LS_PATTERN: begin
        entry_valid = 1'b1;
        tx_op       = result_ready ? SB_RESULT : SB_TRAIN_REQ;
        tx_pattern  = 1'b1;
      end
      LS_RESULT: begin
        entry_valid = 1'b1;
        tx_op       = SB_RESULT;
      end
      LS_ALIGN: begin
        entry_last  = burst_index_q == BurstW'(1'b1);
        entry_valid = burst_index_q == '0 || locked_q;
        tx_op       = (burst_index_q == '0) ? SB_RESULT : SB_LOCKED;
      end
      LS_PING: begin
        entry_valid = !rx_flit_mode_i;
        tx_op       = SB_LOCKED;
      end
      LS_LINKUP: begin
        entry_last  = burst_index_q == LinkupLast;
        entry_valid = 1'b1;
        tx_op       = (burst_index_q == LinkupLast) ? SB_LINKUP : SB_CREDIT;
        tx_kind     = burst_index_q >= BurstW'(NumClasses) && burst_index_q != LinkupLast;
        if (burst_index_q < BurstW'(NumClasses)) begin
          tx_class = ClassW'(burst_index_q);
        end else if (burst_index_q != LinkupLast) begin
          tx_class = ClassW'(burst_index_q - BurstW'(NumClasses));
        end
      end
      LS_DISABLED, LS_RESET, LS_UP, LS_BACKOFF: ;
      default: ;
    endcase
  end

  assign tx_req = burst_q && entry_valid;
  assign advance = burst_q && (tx_free || !entry_valid);
  assign kick = state_d != state_q || enter_request || (result_ready && !result_ready_q)
                || (state_q == LS_ALIGN && rx_locked_i && !locked_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_q           <= 1'b0;
      burst_index_q     <= '0;
      resend_q          <= '0;
      result_ready_q    <= 1'b0;
      retrain_pending_q <= 1'b0;
      retrain_attempt_q <= '0;
      retrain_echo_q    <= '0;
    end else begin
      result_ready_q <= result_ready;

      if (kick) begin
        burst_q       <= 1'b1;
        burst_index_q <= '0;
      end else if (advance) begin
        if (entry_last) begin
          burst_q  <= 1'b0;
          resend_q <= ResendW'(ResendCycles);
        end else begin
          burst_index_q <= burst_index_q + BurstW'(1'b1);
        end
      end else if (!burst_q) begin
        if (resend_q == '0) begin
          burst_q       <= 1'b1;
          burst_index_q <= '0;
        end else begin
          resend_q <= resend_q - ResendW'(1'b1);
        end
      end

      if (self_retrain) begin
        retrain_pending_q <= 1'b1;
        retrain_attempt_q <= attempt_q;
        retrain_echo_q    <= peer_attempt_q;
      end else if (state_q != LS_REQUEST || (tx_req && tx_free && tx_op == SB_RETRAIN)) begin
        retrain_pending_q <= 1'b0;
      end
    end
  end

  // OUTPUTS
  assign lane_mode_o = lane_mode_q;
  assign rx_reverse_o = own_reversed;
  assign pattern_clear_o = pattern_clear_q;
  assign flit_en_o = flit_en_q;
  assign up_flag_o = up_flag_q;
  assign link_up_o = link_up_q;
  assign cold_start_o = cold_start_q;
  assign peer_adv_o = peer_adv_q;
  assign peer_expected_seq_o = peer_expected_q;

  assign status_o.state = state_q;
  assign status_o.width = width_o;
  assign status_o.up = link_up_q;
  assign status_o.cold = cold_q;
  assign status_o.reversed = own_reversed;
  assign status_o.train_fail = train_fail_q;
  assign status_o.retrain = retrain_q;

  // ASSERTIONS
  `AG_ASSERT(LinkUpNeedsUpFlag, link_up_o |-> up_flag_o)
  `AG_ASSERT(UpFlagNeedsFlits, up_flag_o |-> flit_en_o)
  `AG_ASSERT(UpFlagNeedsAll, $rose(up_flag_o) |-> $past(all_held))
  `AG_ASSERT(ColdStartBeforeUpFlag, cold_start_o |-> !up_flag_o && state_q == LS_LINKUP)
  `AG_ASSERT(ColdStartPulse, cold_start_o |=> !cold_start_o)
  `AG_ASSERT(ColdStartThenUpFlag,
             cold_start_o && state_q == LS_LINKUP |=> up_flag_o || state_q != LS_LINKUP)
  `AG_ASSERT(UpNotCold, link_up_o |-> !cold_q)
  `AG_ASSERT(CommitOnUpFlag, $rose(link_up_o) |-> $past(rx_up_flag_i) && $past(up_flag_q))
  `AG_ASSERT(MapsStableInFlits, flit_en_o && $past(flit_en_o) |-> $stable(width_o) && $stable
                                (tx_map_o) && $stable(rx_map_o) && $stable(rx_reverse_o))
  `AG_ASSERT(DisabledLanesOff, state_q == LS_DISABLED |-> lane_mode_o == LANE_OFF && !flit_en_o)
  `AG_ASSERT(PayloadOnlyUp, link_up_o |-> state_q == LS_UP)
  `AG_ASSERT(ResetStateOnce, state_q == LS_RESET |=> state_q != LS_RESET)
  `AG_ASSERT(PatternClearInPattern, pattern_clear_o |-> lane_mode_o == LANE_PATTERN)
  `AG_ASSERT_KNOWN(TimeKnown, time_i)
  `AG_ASSERT_KNOWN(CfgKnown, cfg_i)
  `AG_ASSERT_KNOWN(StateKnown, state_q)
  `AG_ASSERT_KNOWN(LaneModeKnown, lane_mode_o)
  `AG_ASSERT_KNOWN(LinkFlagsKnown, {flit_en_o, up_flag_o, link_up_o, cold_start_o})
  `AG_COVER(ColdLinkUp, cold_start_o)
  `AG_COVER(WarmLinkUp, $rose(up_flag_o) && !$past(link_cold))
  `AG_COVER(TrainFail, status_o.train_fail)
  `AG_COVER(ColdAfterFails, fail && !cold_q && cfg_i.cold_after != '0)
  `AG_COVER(PeerRestart, peer_restart)
  `AG_COVER(LinkupResent, state_q == LS_LINKUP && up_flag_q && kick)

endmodule
