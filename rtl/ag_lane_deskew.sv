// Elastic deskew of the active receive lanes, released together on one marker.
`include "ag_assert.svh"

module ag_lane_deskew
  import ag_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic run_i,  // mode is ALIGN or FLIT
    input logic restart_i,  // lock check failed, start again
    input logic [NumLanes-1:0] lane_active_i,
    input logic [NumLanes-1:0][LaneIdxW-1:0] lane_expect_i,  // logical lane in each lane's markers
    input logic [NumLanes-1:0][LaneW-1:0] word_i,
    input logic [NumLanes-1:0] aligned_i,
    output logic [NumLanes-1:0][LaneW-1:0] word_o,
    output logic valid_o,  // first valid word is the start marker
    output logic [6:0] count_o  // count of the start marker
);

  localparam int unsigned Depth = 8;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned SpreadW = 3;
  // the last lane may start this many cycles after the first one and still fit
  localparam logic [SpreadW-1:0] MaxSpread = SpreadW'(Depth - 1);

  typedef enum logic [1:0] {
    DS_IDLE = 2'd0,
    DS_ARM  = 2'd1,
    DS_FILL = 2'd2,
    DS_RUN  = 2'd3
  } deskew_state_e;

  deskew_state_e state_q, state_d;
  logic [6:0] target_q, target_d;
  logic [NumLanes-1:0] started_q, started_d;
  logic [SpreadW-1:0] spread_q, spread_d;
  logic [NumLanes-1:0] marker;
  logic [NumLanes-1:0] start_now;
  logic [NumLanes-1:0] write;
  logic                read;
  logic                clear;
  logic [         6:0] first_count;
  logic                any_marker;
  logic                all_aligned;

  // MARKER DETECT PER LANE
  always_comb begin
    for (int p = 0; p < NumLanes; p++) begin
      marker[p] = lane_active_i[p] && aligned_i[p] && (word_i[p][31:16] == CodeMarker) &&
                  (word_i[p][15:8] == 8'(lane_expect_i[p]));
    end
  end

  always_comb begin
    logic [NumLanes-1:0] below;
    logic [NumLanes-1:0] pick;
    below = {marker[NumLanes-2:0], 1'b0};
    for (int step = 1; step < NumLanes; step *= 2) begin
      below |= below << step;
    end
    pick        = marker & ~below;
    first_count = '0;
    for (int p = 0; p < NumLanes; p++) begin
      first_count |= {7{pick[p]}} & word_i[p][6:0];
    end
  end

  assign any_marker  = |marker;
  assign all_aligned = (|lane_active_i) && ((aligned_i & lane_active_i) == lane_active_i);

  always_comb begin
    for (int p = 0; p < NumLanes; p++) begin
      start_now[p] = (state_q == DS_FILL) && marker[p] && !started_q[p] &&
                     (word_i[p][6:0] == target_q);
    end
  end

  // START CONTROL
  always_comb begin
    state_d   = state_q;
    target_d  = target_q;
    started_d = started_q;
    spread_d  = spread_q;
    clear     = 1'b0;
    unique case (state_q)
      DS_IDLE: begin
        if (all_aligned) begin
          state_d = DS_ARM;
        end
      end
      DS_ARM: begin
        if (any_marker) begin
          state_d  = DS_FILL;
          target_d = first_count + 1'b1;
        end
      end
      DS_FILL: begin
        started_d = started_q | start_now;
        if ((|started_q) || (|start_now)) begin
          spread_d = spread_q + 1'b1;
        end
        if ((started_d | ~lane_active_i) == '1) begin
          state_d = DS_RUN;
        end else if ((|started_q) && (spread_q == MaxSpread)) begin
          state_d = DS_ARM;
          clear   = 1'b1;
        end else if (!(|started_q) && any_marker && !(|start_now)) begin
          // the start marker was lost on every lane, aim at the next one
          target_d = first_count + 1'b1;
        end
      end
      default: ;
    endcase

    if (!run_i || !all_aligned) begin
      state_d = DS_IDLE;
      clear   = 1'b1;
    end else if (restart_i) begin
      state_d = DS_ARM;
      clear   = 1'b1;
    end
    if (clear) begin
      started_d = '0;
      spread_d  = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= DS_IDLE;
      target_q  <= '0;
      started_q <= '0;
      spread_q  <= '0;
    end else begin
      state_q   <= state_d;
      target_q  <= target_d;
      started_q <= started_d;
      spread_q  <= spread_d;
    end
  end

  // LANE FIFOS
  logic [NumLanes-1:0][Depth-1:0][LaneW-1:0] fifo_q;
  logic [NumLanes-1:0][   PtrW:0]            wr_ptr_q;
  logic [      PtrW:0]                       rd_ptr_q;

  // The read starts in the cycle the last lane starts, so the latest lane is always empty at the read and
  // passes straight through.
  assign read = ((state_q == DS_RUN) && !clear) || ((state_q == DS_FILL) && (state_d == DS_RUN));

  always_comb begin
    for (int p = 0; p < NumLanes; p++) begin
      write[p] = !clear && lane_active_i[p] &&
                 (((state_q == DS_FILL) && (started_q[p] || start_now[p])) || (state_q == DS_RUN));
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumLanes; p++) begin
      if (write[p]) begin
        fifo_q[p][wr_ptr_q[p][PtrW-1:0]] <= word_i[p];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
    end else begin
      for (int p = 0; p < NumLanes; p++) begin
        if (clear) begin
          wr_ptr_q[p] <= '0;
        end else if (write[p]) begin
          wr_ptr_q[p] <= wr_ptr_q[p] + 1'b1;
        end
      end
      if (clear) begin
        rd_ptr_q <= '0;
      end else if (read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
    end
  end

  // The read goes straight into the unmap register of ag_lane_destripe, without a register of its own. An
  // empty lane gives its input word, so the latest lane adds no cycle.
  logic [NumLanes-1:0] empty;

  always_comb begin
    for (int p = 0; p < NumLanes; p++) begin
      empty[p]  = (wr_ptr_q[p] == rd_ptr_q);
      word_o[p] = !lane_active_i[p] ? '0 : (empty[p] ? word_i[p] : fifo_q[p][rd_ptr_q[PtrW-1:0]]);
    end
  end

  assign valid_o = read;
  assign count_o = target_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar p = 0; p < NumLanes; p++) begin : gen_check
    logic [PtrW:0] fill;
    assign fill = wr_ptr_q[p] - rd_ptr_q;
    `AG_ASSERT(DeskewNoOverflow, write[p] && !read |-> fill < (PtrW + 1)'(Depth))
    `AG_ASSERT(DeskewNoUnderflow, read && lane_active_i[p] |-> (fill != '0) || write[p])
    `AG_ASSERT(DeskewFillBound,
               (state_q == DS_RUN) && lane_active_i[p] |-> fill <= (PtrW + 1)'(Depth))
    `AG_ASSERT(DeskewStartsOnMarker,
               valid_o && !$past(
                   valid_o
               ) && lane_active_i[p] |-> (word_o[p][31:16] == CodeMarker) &&
                   (word_o[p][6:0] == count_o))
  end
`endif
  `AG_ASSERT_KNOWN(DeskewValidKnown, valid_o)
  `AG_COVER(DeskewLateLane, (state_q == DS_FILL) && (|start_now) && (spread_q == MaxSpread))
  `AG_COVER(DeskewRestart, restart_i && (state_q == DS_RUN))
  `AG_COVER(DeskewPassThrough, read && ((empty & lane_active_i) != '0))

endmodule
