// MAILBOX DURING TRAINING
// Both dies send mailbox messages back to back while the link trains, so that a message waits behind the
// training messages of a burst. Each message must arrive exactly once, in order and without an overrun, and
// the training must not lose a message or fail.
int unsigned mbox_sent[NumDies];
int unsigned mbox_early[NumDies];

task automatic mbox_stream(input int unsigned from, input int unsigned least);
  int unsigned to;
  logic [51:0] payload;
  logic [31:0] value;
  longint unsigned start;

  to = (from == DieA) ? DieB : DieA;
  while (mbox_sent[from] < least || !(link_up(DieA) && link_up(DieB))) begin
    payload = {20'($urandom), 32'($urandom)};
    reg_write(from, RegMboxTxLo, payload[31:0]);
    reg_write(from, RegMboxTxHi, 32'(payload[51:32]));
    mbox_sent[from]++;
    if (!(link_up(DieA) && link_up(DieB))) mbox_early[from]++;

    // receipt at the far die
    start = cycle;
    value = '0;
    while (!value[0] && cycle - start < 4000) reg_read(to, RegMboxStatus, value);
    if (!value[0]) begin
      tb_error($sformatf("die %s: mailbox message %0d not received after %0d cycles", die_name(to),
                         mbox_sent[from], cycle - start));
      return;
    end
    if (value[1]) tb_error($sformatf("die %s: rx_overrun with one message in flight", die_name(to)));
    reg_read(to, RegMboxRxLo, value);
    if (value !== payload[31:0])
      tb_error($sformatf("die %s: MBOX_RX_LO %08h, sent %08h", die_name(to), value, payload[31:0]));
    reg_read(to, RegMboxRxHi, value);
    if (value !== 32'(payload[51:32]))
      tb_error($sformatf("die %s: MBOX_RX_HI %08h, sent %08h", die_name(to), value, 32'(payload[51:32])));

    // the sender has handed it over
    reg_read(from, RegMboxStatus, value);
    if (value[2]) tb_error($sformatf("die %s: tx_busy after the far die received the message", die_name(from)));
    reg_write(to, RegMboxStatus, 32'h3);
  end
endtask

task automatic test_mailbox_training();
  draw_phy(1'b0, 0, 1'b0);
  reset_both(16);
  poll_en = 1;
  for (int d = 0; d < NumDies; d++) begin
    mbox_sent[d] = 0;
    mbox_early[d] = 0;
  end

  fork
    mbox_stream(DieA, 4);
    mbox_stream(DieB, 4);
    wait_link_up(200000, linkup_cycles);
  join

  for (int d = 0; d < NumDies; d++) begin
    if (mbox_early[d] == 0)
      tb_error($sformatf("die %s: no mailbox message sent before the link came up", die_name(d)));
    expect_reg(d, RegMboxStatus, 32'h0, 32'h7, "MBOX_STATUS after the last message");
  end
  check_link_shape(16);
  health_check(1);
  figures = $sformatf("linkup=%0d sent=%0d,%0d before_up=%0d,%0d %s", linkup_cycles, mbox_sent[DieA],
                      mbox_sent[DieB], mbox_early[DieA], mbox_early[DieB], phy_figures());
endtask
