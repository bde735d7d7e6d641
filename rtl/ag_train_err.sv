// CRC and marker error thresholds that start a retrain.
module ag_train_err
  import ag_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                active_i,         // link up, counting
    input  logic [        15:0] window_i,         // cycles per window
    input  logic [         7:0] crc_thresh_i,     // zero disables
    input  logic [         7:0] marker_thresh_i,  // zero disables
    input  logic                rx_crc_err_i,
    input  logic [NumLanes-1:0] rx_marker_err_i,
    output logic                retrain_o
);

  `include "ag_assert.svh"

  localparam int unsigned CountW = 8;

  // WINDOW
  // The window restarts every window_i cycles and clears the counts, so errors are counted in fixed,
  // non-overlapping windows.
  logic [15:0] window_q;
  logic        window_end;

  assign window_end = window_q >= window_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q <= '0;
    end else if (!active_i || window_end) begin
      window_q <= 16'd1;
    end else begin
      window_q <= window_q + 16'd1;
    end
  end

  // COUNTS
  logic [  CountW-1:0]             crc_count_q;
  logic [NumLanes-1:0][CountW-1:0] marker_count_q;
  logic [  CountW-1:0]             crc_count;
  logic [NumLanes-1:0][CountW-1:0] marker_count;

  always_comb begin
    crc_count = crc_count_q + CountW'(rx_crc_err_i && crc_count_q != '1);
    for (int unsigned p = 0; p < NumLanes; p++) begin
      marker_count[p] = marker_count_q[p] + CountW'(rx_marker_err_i[p] && marker_count_q[p] != '1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_count_q    <= '0;
      marker_count_q <= '0;
    end else if (!active_i) begin
      crc_count_q    <= '0;
      marker_count_q <= '0;
    end else if (window_end) begin
      crc_count_q <= CountW'(rx_crc_err_i);
      for (int unsigned p = 0; p < NumLanes; p++) begin
        marker_count_q[p] <= CountW'(rx_marker_err_i[p]);
      end
    end else begin
      crc_count_q    <= crc_count;
      marker_count_q <= marker_count;
    end
  end

  // THRESHOLDS
  logic [NumLanes-1:0] marker_over;
  logic                retrain_q;

  always_comb begin
    for (int unsigned p = 0; p < NumLanes; p++) begin
      marker_over[p] = marker_count_q[p] >= marker_thresh_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retrain_q <= 1'b0;
    end else begin
      retrain_q <= active_i && !retrain_q
                   && ((crc_thresh_i != '0 && crc_count_q >= crc_thresh_i)
                       || (marker_thresh_i != '0 && |marker_over));
    end
  end

  assign retrain_o = retrain_q;

  // ASSERTIONS
  `AG_ASSERT(RetrainOnlyActive, retrain_o |-> $past(active_i))
  `AG_ASSERT(CountsIdle, !$past(active_i) |-> crc_count_q == '0 && marker_count_q == '0)
  `AG_ASSERT_KNOWN(RetrainKnown, retrain_o)

endmodule
