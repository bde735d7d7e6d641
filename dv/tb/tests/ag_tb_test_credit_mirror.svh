// CREDIT MIRROR REGISTERS
localparam logic [11:0] MirrorHead0 = 12'h400;  // HEAD_MIRRORc at 0x400 + 8c, DATA_MIRRORc 4 further on
localparam logic [11:0] MirrorPool = 12'h448;

typedef struct {
  int unsigned reserved[2][NumClasses];  // head, data
  int unsigned cap[2][NumClasses];
  int unsigned pool[2];
} credit_advert_t;

// the peer's advertised copy, as its own registers show it
task automatic read_advert(input int unsigned die, output credit_advert_t advert);
  logic [31:0] value;
  for (int c = 0; c < NumClasses; c++)
    for (int k = 0; k < 2; k++) begin
      reg_read(die, RegCredit0 + 12'(16 * c + 8 + 4 * k), value);
      advert.reserved[k][c] = int'(value[8:0]);
      advert.cap[k][c] = int'(value[24:16]);
    end
  reg_read(die, RegPoolActive, value);
  advert.pool[0] = int'(value[8:0]);
  advert.pool[1] = int'(value[24:16]);
endtask

function automatic bit same_advert(input credit_advert_t one, input credit_advert_t other);
  for (int k = 0; k < 2; k++) begin
    if (one.pool[k] != other.pool[k]) return 0;
    for (int c = 0; c < NumClasses; c++)
      if (one.reserved[k][c] != other.reserved[k][c] || one.cap[k][c] != other.cap[k][c]) return 0;
  end
  return 1;
endfunction

function automatic logic [11:0] mirror_addr(input int unsigned kind, input int unsigned cls);
  return MirrorHead0 + 12'(8 * cls + 4 * kind);
endfunction

function automatic string kind_name(input int unsigned kind);
  return kind == 0 ? "HEAD" : "DATA";
endfunction

// Mirror of die's view of the peer's stores: free reserved and shared use per class and kind, and the free
// pools. Every reserved field reads zero.
task automatic check_mirror(input string stage, input int unsigned die, input int unsigned free[2][NumClasses],
                            input int unsigned shared[2][NumClasses], input int unsigned pool[2]);
  logic [31:0] value;
  for (int c = 0; c < NumClasses; c++)
    for (int k = 0; k < 2; k++) begin
      reg_read(die, mirror_addr(k, c), value);
      if (value !== {7'd0, 9'(shared[k][c]), 7'd0, 9'(free[k][c])})
        tb_error($sformatf("%s: die %s %s_MIRROR%0d reads %08h, expected free %0d and shared %0d", stage,
                           die_name(die), kind_name(k), c, value, free[k][c], shared[k][c]));
    end
  reg_read(die, MirrorPool, value);
  if (value !== {7'd0, 9'(pool[1]), 7'd0, 9'(pool[0])})
    tb_error($sformatf("%s: die %s POOL_MIRROR reads %08h, expected head %0d and data %0d free", stage,
                       die_name(die), value, pool[0], pool[1]));
endtask

// at rest every reservation is free, nothing shared is held and the pools are whole
task automatic check_mirror_rest(input string stage, input int unsigned die, input credit_advert_t advert);
  int unsigned shared[2][NumClasses];
  for (int k = 0; k < 2; k++) for (int c = 0; c < NumClasses; c++) shared[k][c] = 0;
  check_mirror(stage, die, advert.reserved, shared, advert.pool);
endtask

// Messages of one response class, each with data, sent into a stalled port until a credit of either kind
// runs out. Reserved credits go first, then shared ones up to the cap and the pool.
function automatic void mirror_fill(input credit_advert_t advert, input int unsigned cls,
                                    output int unsigned free[2][NumClasses], output int unsigned shared[2][NumClasses],
                                    output int unsigned pool[2], output int unsigned sent);
  int unsigned room[2];
  for (int k = 0; k < 2; k++)
    room[k] = advert.reserved[k][cls] + ((advert.cap[k][cls] < advert.pool[k]) ? advert.cap[k][cls] : advert.pool[k]);
  sent = (room[0] < room[1]) ? room[0] : room[1];
  for (int k = 0; k < 2; k++) begin
    for (int c = 0; c < NumClasses; c++) begin
      free[k][c] = advert.reserved[k][c];
      shared[k][c] = 0;
    end
    free[k][cls] = (sent < advert.reserved[k][cls]) ? advert.reserved[k][cls] - sent : 0;
    shared[k][cls] = sent - (advert.reserved[k][cls] - free[k][cls]);
    pool[k] = advert.pool[k] - shared[k][cls];
  end
endfunction

// send coherence responses with data from die A until die B's stalled port takes no more
task automatic mirror_stall_fill(output int unsigned taken);
  int unsigned prior;
  longint unsigned start;
  g_die[0].g_coh[2].u_src.enable = 1;
  g_die[0].g_coh[2].u_src.valid_pct = 100;
  g_die[0].g_coh[2].u_src.data_pct = 100;
  g_die[1].g_coh[2].u_sink.ready_pct = 0;
  prior = g_die[0].g_coh[2].u_src.messages;
  start = cycle;
  while (cycle - start < 40000) begin
    taken = g_die[0].g_coh[2].u_src.messages;
    repeat (2000) @(posedge clk);
    if (g_die[0].g_coh[2].u_src.messages == taken) break;
  end
  taken = g_die[0].g_coh[2].u_src.messages - prior;
  g_die[0].g_coh[2].u_src.enable = 0;
endtask

// Zero from reset and read-only. A cold link-up loads the peer's advertisement, and a warm retrain keeps the
// mirror while the peer's new values stay pending. Under a stalled response port the mirror shows the
// reserved and shared credits taken, and all come back once the port drains.
task automatic test_regs_mirror();
  credit_advert_t advert[NumDies];
  credit_advert_t written;
  int unsigned zero[2][NumClasses];
  int unsigned zero_pool[2];
  int unsigned free[2][NumClasses];
  int unsigned shared[2][NumClasses];
  int unsigned pool[2];
  int unsigned sent;
  int unsigned taken;
  int unsigned left[2];
  logic [31:0] value;
  logic [31:0] data_used;
  int unsigned waits;
  longint unsigned relink;

  draw_phy(1'b0, 0, 1'b0);
  reset_both(16);
  for (int k = 0; k < 2; k++) begin
    for (int c = 0; c < NumClasses; c++) zero[k][c] = 0;
    zero_pool[k] = 0;
  end
  for (int d = 0; d < NumDies; d++) begin
    check_mirror("after reset", d, zero, zero, zero_pool);
    for (int c = 0; c < NumClasses; c++)
      for (int k = 0; k < 2; k++) reg_access(d, 1'b1, mirror_addr(k, c), '1, value, waits);
    reg_access(d, 1'b1, MirrorPool, '1, value, waits);
    check_mirror("after writes of all ones", d, zero, zero, zero_pool);
  end
  poll_en = 1;
  wait_link_up(200000, linkup_cycles);
  repeat (200) @(posedge clk);
  for (int d = 0; d < NumDies; d++) read_advert(d, advert[d]);
  for (int d = 0; d < NumDies; d++) check_mirror_rest("after the first link-up", d, advert[1-d]);

  // a new advertisement of die B, pending through a warm retrain
  for (int k = 0; k < 2; k++) begin
    left[k] = 256;
    for (int c = 0; c < NumClasses; c++) begin
      written.reserved[k][c] = (k == 1 && !DataClasses[c]) ? 0 : 1 + $urandom % 12;
      written.cap[k][c] = (k == 1 && !DataClasses[c]) ? 0 : 20 + $urandom % 200;
      left[k] -= written.reserved[k][c];
    end
    written.pool[k] = left[k] - $urandom % 8;
  end
  for (int c = 0; c < NumClasses; c++)
    for (int k = 0; k < 2; k++)
      reg_write(DieB, RegCredit0 + 12'(16 * c + 4 * k), {7'd0, 9'(written.cap[k][c]), 7'd0, 9'(written.reserved[k][c])});
  reg_write(DieB, RegPool, {7'd0, 9'(written.pool[1]), 7'd0, 9'(written.pool[0])});
  reg_write(DieA, RegCtrl, ctrl_value(1'b1, WIDTH_X16, 1'b1));
  wait_link_down(DieA, 20000);
  wait_link_up(200000, relink);
  repeat (200) @(posedge clk);
  check_mirror_rest("after a warm retrain", DieA, advert[DieB]);

  // a cold link-up loads it
  reg_write(DieB, RegCtrl, ctrl_value(1'b0, WIDTH_X16, 1'b0));
  wait_link_down(DieA, 20000);
  reg_write(DieB, RegCtrl, ctrl_value(1'b1, WIDTH_X16, 1'b0));
  wait_link_up(200000, relink);
  repeat (200) @(posedge clk);
  read_advert(DieB, advert[DieB]);
  if (!same_advert(advert[DieB], written))
    tb_error("die B does not advertise the credits written before its cold link-up");
  check_mirror_rest("after a cold link-up", DieA, advert[DieB]);
  check_mirror_rest("after a cold link-up", DieB, advert[DieA]);

  // taken under a stalled response port, returned once it drains
  // The port's output queue takes a few more messages, whose credits come back, so the far stores show the fill.
  mirror_stall_fill(taken);
  mirror_fill(advert[DieB], int'(CLS_CRSP), free, shared, pool, sent);
  reg_read(DieB, RegStatus, value);
  reg_read(DieB, RegDataUsed, data_used);
  if (int'(value[24:16]) != sent || int'(data_used[8:0]) != sent)
    tb_error($sformatf("die B holds %0d head and %0d data entries behind its stalled response port, expected %0d",
                       value[24:16], data_used[8:0], sent));
  check_mirror("under the stalled response port", DieA, free, shared, pool);
  g_die[1].g_coh[2].u_sink.ready_pct = 100;
  drain(20000);
  check_mirror_rest("after the drain", DieA, advert[DieB]);
  check_mirror_rest("after the drain", DieB, advert[DieA]);
  health_check(1'b0);
  figures = $sformatf("responses into the stall=%0d head shared=%0d data shared=%0d pools free %0d and %0d %s", taken,
                      shared[0][CLS_CRSP], shared[1][CLS_CRSP], pool[0], pool[1], phy_figures());
endtask
