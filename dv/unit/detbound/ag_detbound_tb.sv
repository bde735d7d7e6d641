// Bench of the trained minimum at link-up, on delays from the shortest wire to the full RTT.one_way field.
module ag_detbound_tb;
  import ag_pkg::*;

  localparam int unsigned MaxErrors = 10;
  localparam int unsigned SaturatedMin = (1 << TrainedMinW) - 1;

  logic                         clk;
  logic                         rst_n;
  logic                         link_up;
  width_e                       width;
  logic        [          15:0] one_way;
  logic                         rtt_odd;
  logic        [TrainedMinW-1:0] trained_min;
  logic        [  DetDrainW-1:0] tx_drain;
  logic        [1:0][31:0]       due_launch;

  int unsigned errors;
  int unsigned checks;
  longint unsigned cycle;
  string test_name;
  string first_error;

  assign due_launch = '0;

  ag_det_bound u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .link_up_i       (link_up),
      .width_i         (width),
      .one_way_i       (one_way),
      .rtt_odd_i       (rtt_odd),
      .trained_min_o   (trained_min),
      .tx_drain_o      (tx_drain),
      .cold_start_i    (1'b0),
      .det_accept_i    (1'b0),
      .det_due_i       (32'd0),
      .det_launch_i    (2'd0),
      .det_due_launch_i(due_launch),
      .tx_new_ok_i     (1'b1),
      .nak_sent_i      (1'b0)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string text);
    if (errors == 0) first_error = text;
    errors++;
    $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // LINK-UP
  // The link drops for a few cycles and comes up on the new width and delay. The bound is read while the
  // link is up and again after it drops, where it must keep the value of the last link-up.
  task automatic link_cycle(input width_e new_width, input int unsigned delay, input logic odd,
                            output logic [TrainedMinW-1:0] seen);
    link_up = 1'b0;
    repeat (3) @(negedge clk);
    width   = new_width;
    one_way = 16'(delay);
    rtt_odd = odd;
    link_up = 1'b1;
    repeat (3) @(negedge clk);
    seen = trained_min;
    link_up = 1'b0;
    one_way = 16'd1;
    width   = WIDTH_X16;
    repeat (3) @(negedge clk);
    if (trained_min !== seen)
      fail($sformatf("TRAINED_MIN %0d changed to %0d when the link dropped", seen, trained_min));
  endtask

  // TESTS
  // Every delay at or above the saturation value gives 255 whatever the formula's other terms, because they
  // only add to D. Below it the bound must cover at least D + r and stay under 255.
  task automatic test_saturate();
    width_e widths[3] = '{WIDTH_X16, WIDTH_X8, WIDTH_X4};
    int unsigned long_delays[4] = '{SaturatedMin, 300, 4095, 65535};
    int unsigned short_delays[3] = '{1, 40, 120};
    logic [TrainedMinW-1:0] seen;

    if (trained_min !== '0) fail($sformatf("TRAINED_MIN %0d before the first link-up", trained_min));
    foreach (widths[w]) begin
      for (int odd = 0; odd < 2; odd++) begin
        foreach (long_delays[i]) begin
          link_cycle(widths[w], long_delays[i], 1'(odd), seen);
          checks++;
          if (seen !== TrainedMinW'(SaturatedMin))
            fail($sformatf("x%0d one_way %0d odd %0d: TRAINED_MIN %0d, expected %0d", width_lanes(widths[w]),
                           long_delays[i], odd, seen, SaturatedMin));
        end
        foreach (short_delays[i]) begin
          link_cycle(widths[w], short_delays[i], 1'(odd), seen);
          checks++;
          if (32'(seen) < short_delays[i] + odd || seen === TrainedMinW'(SaturatedMin))
            fail($sformatf("x%0d one_way %0d odd %0d: TRAINED_MIN %0d outside %0d to %0d", width_lanes(widths[w]),
                           short_delays[i], odd, seen, short_delays[i] + odd, SaturatedMin - 1));
        end
      end
    end
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "saturate";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    cycle   = 0;
    errors  = 0;
    checks  = 0;
    rst_n   = 1'b0;
    link_up = 1'b0;
    width   = WIDTH_X16;
    one_way = 16'd1;
    rtt_odd = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    case (test_name)
      "saturate": test_saturate();
      default:    fail($sformatf("unknown test %s", test_name));
    endcase

    if (errors == 0) $display("PASS detbound_%s seed=%0d cycles=%0d checks=%0d", test_name, seed, cycle, checks);
    else
      $display("FAIL detbound_%s seed=%0d cycles=%0d errors=%0d first: %s", test_name, seed, cycle, errors,
               first_error);
    $finish;
  end

  // cycle watchdog
  initial begin
    #(2 * 100_000);
    $display("FAIL detbound_%s watchdog: 100000 cycles", test_name);
    $finish;
  end

endmodule
