// BUBBLE RULE WITH EVERY CLASS STOPPED
// Die B advertises no reservations, caps the response classes at zero and gives the stream a small head pool.
// With die B's stream port held, die A's stream must fill the head store to one entry short of the pool and
// then stop, with no class left that may send. The held beats must all arrive once the port is released.
localparam int unsigned BubbleHeadPool = 16;
localparam int unsigned BubbleDataPool = 236;

task automatic test_bubble_stop();
  logic [31:0] value;
  logic [31:0] want;
  int unsigned used;
  int unsigned settled;
  int unsigned beats_before;

  draw_phy(1'b0, 0, 1'b0);
  reset_both(16);
  reg_write(DieA, RegCtrl, ctrl_value(1'b0, WIDTH_X16, 1'b0));
  for (int c = 0; c < NumClasses; c++) begin
    want = ResponseClasses[c] ? 32'h0 : 32'(BubbleHeadPool) << 16;
    reg_write(DieB, AddrHeadCredit0 + 12'(16 * c), want);
    want = ResponseClasses[c] ? 32'h0 : 32'(BubbleDataPool) << 16;
    if (SpecDataClasses[c]) reg_write(DieB, AddrDataCredit0 + 12'(16 * c), want);
  end
  reg_write(DieB, AddrPool, (32'(BubbleDataPool) << 16) | 32'(BubbleHeadPool));
  reg_write(DieA, RegCtrl, ctrl_value(1'b1, WIDTH_X16, 1'b0));
  poll_en = 1;
  wait_link_up(200000, linkup_cycles);
  reg_read(DieB, AddrPoolActive, value);
  want = (32'(BubbleDataPool) << 16) | 32'(BubbleHeadPool);
  if (value !== want) tb_error($sformatf("die B: POOL_ACTIVE reads %08h, expected %08h", value, want));

  // stream A to B into a held port
  start_store_watch();
  head_limit[DieB] = BubbleHeadPool - 1;
  traffic(1, 0, 100, 100, 0, 0);
  g_die[1].u_stream_src.enable = 0;
  g_die[1].u_stream_sink.ready_pct = 0;
  repeat (3000) @(posedge clk);

  // the store stays one short of the pool
  settled = 0;
  repeat (8) begin
    reg_read(DieB, RegStatus, value);
    used = int'(value[StatusHeadUsedLsb+:9]);
    if (used == BubbleHeadPool - 1) settled++;
    repeat (50) @(posedge clk);
  end
  if (settled != 8)
    tb_error($sformatf("die B: head store at %0d entries under a held stream port, expected %0d in every read",
                       used, BubbleHeadPool - 1));
  beats_before = delivered(0, ChStream);

  // release and deliver every held beat
  g_die[1].u_stream_sink.ready_pct = 100;
  drain(20000);
  watch_on = 0;
  if (delivered(0, ChStream) <= beats_before)
    tb_error($sformatf("no stream beat delivered after the release (%0d before)", beats_before));
  reg_read(DieB, RegStatus, value);
  if (value[StatusHeadUsedLsb+:9] != 0)
    tb_error($sformatf("die B: head store at %0d entries after the drain", value[StatusHeadUsedLsb+:9]));
  health_check(1);
  figures = $sformatf("linkup=%0d held=%0d %s %s", linkup_cycles, used, store_figures(), traffic_figures());
endtask
