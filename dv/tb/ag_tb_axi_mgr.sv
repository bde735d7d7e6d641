module ag_tb_axi_mgr
  import ag_pkg::*;
  import ag_tb_pkg::*;
#(
  parameter int unsigned Dir = 0  // also the die whose subordinate port this drives
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  output logic         awvalid_o,
  input  logic         awready_i,
  output logic [7:0]   awid_o,
  output logic [63:0]  awaddr_o,
  output logic [7:0]   awlen_o,
  output logic [2:0]   awsize_o,
  output logic [1:0]   awburst_o,
  output logic         awlock_o,
  output logic [3:0]   awcache_o,
  output logic [2:0]   awprot_o,
  output logic [3:0]   awqos_o,
  output logic [3:0]   awregion_o,
  output logic         wvalid_o,
  input  logic         wready_i,
  output logic [511:0] wdata_o,
  output logic [63:0]  wstrb_o,
  output logic         wlast_o,
  input  logic         bvalid_i,
  output logic         bready_o,
  input  logic [7:0]   bid_i,
  input  logic [1:0]   bresp_i,
  output logic         arvalid_o,
  input  logic         arready_i,
  output logic [7:0]   arid_o,
  output logic [63:0]  araddr_o,
  output logic [7:0]   arlen_o,
  output logic [2:0]   arsize_o,
  output logic [1:0]   arburst_o,
  output logic         arlock_o,
  output logic [3:0]   arcache_o,
  output logic [2:0]   arprot_o,
  output logic [3:0]   arqos_o,
  output logic [3:0]   arregion_o,
  input  logic         rvalid_i,
  output logic         rready_o,
  input  logic [7:0]   rid_i,
  input  logic [511:0] rdata_i,
  input  logic [1:0]   rresp_i,
  input  logic         rlast_i
);

  // KNOBS
  bit enable;
  int unsigned issue_pct;        // chance of a new transaction per cycle
  int unsigned read_pct;         // share of reads among new transactions
  int unsigned max_reads;        // live reads, the bridge takes 32
  int unsigned max_writes;
  int unsigned valid_pct;
  int unsigned bready_pct;
  int unsigned rready_pct;
  int unsigned id_count;
  int unsigned min_len;          // INCR beats, min_len to max_len
  int unsigned max_len;
  bit page_aligned;              // INCR bursts start on a 4 KB page
  int unsigned window;           // bytes per address window, small so reads meet written data
  int unsigned long_pct;         // INCR bursts of up to 64 beats
  int unsigned narrow_pct;
  int beat_size;                 // AxSIZE of every transaction, below 0 for a random size
  int unsigned fixed_pct;
  int unsigned wrap_pct;
  int unsigned err_pct;          // addresses the memory answers with DECERR
  int unsigned lock_pct;
  int unsigned full_strb_pct;
  bit w_early;                   // show W before its AW is accepted

  // FIGURES
  int unsigned issued_reads;
  int unsigned issued_writes;
  int unsigned aw_accepted;
  int unsigned w_accepted;
  int unsigned ar_accepted;
  int unsigned r_taken;
  int unsigned b_taken;
  int unsigned reads_open_max;
  int unsigned writes_open_max;
  int unsigned first_offers;     // reads and writes shown in the first cycle after a reset

  longint unsigned now;
  tb_axi_txn live[$];            // made and not yet completed, for address conflicts
  tb_axi_txn aw_pend[$];
  tb_axi_txn w_pend[$];
  tb_axi_txn ar_pend[$];
  int unsigned w_beat;
  bit was_in_reset;
  bit r_held;
  bit b_held;
  logic [522:0] r_last_seen;
  logic [9:0] b_last_seen;

  initial begin
    enable = 0;
    issue_pct = 30;
    read_pct = 50;
    max_reads = AxiTrackers + 4;
    max_writes = AxiTrackers + 4;
    valid_pct = 80;
    bready_pct = 80;
    rready_pct = 80;
    id_count = 16;
    min_len = 1;
    max_len = 8;
    page_aligned = 0;
    window = 16384;
    long_pct = 5;
    narrow_pct = 30;
    beat_size = -1;
    fixed_pct = 10;
    wrap_pct = 15;
    err_pct = 3;
    lock_pct = 3;
    full_strb_pct = 70;
    w_early = 1;
    issued_reads = 0;
    issued_writes = 0;
    aw_accepted = 0;
    w_accepted = 0;
    ar_accepted = 0;
    r_taken = 0;
    b_taken = 0;
    reads_open_max = 0;
    writes_open_max = 0;
    first_offers = 0;
    now = 0;
    w_beat = 0;
    was_in_reset = 0;
    r_held = 0;
    b_held = 0;
    r_last_seen = '0;
    b_last_seen = '0;
    awvalid_o = 1'b0;
    awid_o = '0;
    awaddr_o = '0;
    awlen_o = '0;
    awsize_o = '0;
    awburst_o = '0;
    awlock_o = 1'b0;
    awcache_o = '0;
    awprot_o = '0;
    awqos_o = '0;
    awregion_o = '0;
    wvalid_o = 1'b0;
    wdata_o = '0;
    wstrb_o = '0;
    wlast_o = 1'b0;
    bready_o = 1'b0;
    arvalid_o = 1'b0;
    arid_o = '0;
    araddr_o = '0;
    arlen_o = '0;
    arsize_o = '0;
    arburst_o = '0;
    arlock_o = 1'b0;
    arcache_o = '0;
    arprot_o = '0;
    arqos_o = '0;
    arregion_o = '0;
    rready_o = 1'b0;
  end

  // the die's reset ends its own transactions and opens a cold link-up for the far die
  always @(negedge rst_ni) if (axi_model != null) axi_model.die_reset(Dir);

  function automatic int unsigned live_count(input bit write);
    int unsigned count;
    count = 0;
    foreach (live[k]) if (live[k].write == write) count++;
    return count;
  endfunction

  function automatic bit idle();
    return live.size() == 0 && aw_pend.size() == 0 && w_pend.size() == 0 && ar_pend.size() == 0;
  endfunction

  // a write may not meet any live transaction, a read no live write
  function automatic bit conflicts(input bit write, input logic [63:0] low, input logic [63:0] high);
    logic [63:0] other_low;
    logic [63:0] other_high;
    foreach (live[k]) begin
      if (!write && !live[k].write) continue;
      axi_footprint(live[k].addr, live[k].size, live[k].len, live[k].burst, other_low, other_high);
      if (low <= other_high && other_low <= high) return 1;
    end
    return 0;
  endfunction

  function automatic tb_axi_txn make_txn(input bit write);
    tb_axi_txn txn;
    logic [63:0] bytes;
    logic [63:0] base;
    logic [63:0] low;
    logic [63:0] high;
    int unsigned room;
    int unsigned pick;
    logic [63:0] lanes;
    logic [511:0] data;
    logic [63:0] strb;

    txn = new();
    txn.dir = Dir;
    txn.write = write;
    txn.id = 8'(($urandom % id_count) * 37 + Dir * 11);
    if (beat_size >= 0) txn.size = 3'(beat_size);
    else txn.size = ($urandom % 100 < narrow_pct) ? 3'($urandom % 7) : 3'd6;
    bytes = 64'd1 << txn.size;
    pick = $urandom % 100;
    txn.burst = (pick < fixed_pct) ? AxiFixed : (pick < fixed_pct + wrap_pct) ? AxiWrap : AxiIncr;

    // address: one of four windows, or the error region
    base = (64'(Dir + 1) << 44) | (64'($urandom % 4) << 33);
    if ($urandom % 100 < err_pct) base = {AxiErrRegion, 56'h0} | base;
    txn.addr = base + 64'($urandom % window);

    case (txn.burst)
      AxiFixed: txn.len = 8'($urandom % 16);
      AxiWrap: begin
        txn.len = 8'((2 << ($urandom % 4)) - 1);
        txn.addr = txn.addr & ~(bytes - 1);
      end
      default: begin
        if (page_aligned) txn.addr = txn.addr & ~64'hFFF;
        txn.len = ($urandom % 100 < long_pct) ? 8'($urandom % 64) :
                                                8'(min_len - 1 + $urandom % (max_len - min_len + 1));
        // stay inside one 4 KB page
        room = int'((4096 - ((txn.addr & ~(bytes - 1)) % 4096)) / bytes);
        if (int'(txn.len) + 1 > room) txn.len = 8'(room - 1);
      end
    endcase
    txn.lock = ($urandom % 100 < lock_pct);
    txn.cache = 4'($urandom);
    txn.prot = 3'($urandom);
    txn.qos = 4'($urandom);
    txn.region = 4'($urandom);

    axi_footprint(txn.addr, txn.size, txn.len, txn.burst, low, high);
    if (conflicts(write, low, high)) return null;

    if (write) begin
      for (int b = 0; b <= int'(txn.len); b++) begin
        lanes = axi_beat_lanes(txn.addr, txn.size, txn.len, txn.burst, b);
        for (int i = 0; i < 16; i++) data[32*i+:32] = $urandom;
        strb = ($urandom % 100 < full_strb_pct) ? lanes : (lanes & {$urandom, $urandom});
        // a beat with no strobe would look like a fill at a cold link-up
        if (strb == '0) strb = lanes;
        txn.wdata.push_back(data);
        txn.wstrb.push_back(strb);
      end
    end
    return txn;
  endfunction

  always @(posedge clk_i) begin
    tb_axi_txn txn;
    int unsigned open;
    bit first_cycle;
    now++;

    if (!rst_ni) begin
      was_in_reset = 1;
      live.delete();
      aw_pend.delete();
      w_pend.delete();
      ar_pend.delete();
      w_beat = 0;
      r_held = 0;
      b_held = 0;
      awvalid_o <= 1'b0;
      wvalid_o <= 1'b0;
      arvalid_o <= 1'b0;
      bready_o <= 1'b0;
      rready_o <= 1'b0;
    end else begin
      // RESPONSE STABILITY
      if (r_held && (rvalid_i !== 1'b1 || {rid_i, rdata_i, rresp_i, rlast_i} !== r_last_seen))
        tb_error($sformatf("%s axi: RVALID or R payload changed before RREADY", dir_name(Dir)));
      if (b_held && (bvalid_i !== 1'b1 || {bid_i, bresp_i} !== b_last_seen))
        tb_error($sformatf("%s axi: BVALID or B payload changed before BREADY", dir_name(Dir)));
      r_held = rvalid_i === 1'b1 && !rready_o;
      b_held = bvalid_i === 1'b1 && !bready_o;
      r_last_seen = {rid_i, rdata_i, rresp_i, rlast_i};
      b_last_seen = {bid_i, bresp_i};

      // HANDSHAKES
      if (bvalid_i === 1'b1) axi_model.end_seen(1, Dir, bid_i);
      if (rvalid_i === 1'b1 && rlast_i === 1'b1) axi_model.end_seen(0, Dir, rid_i);
      if (awvalid_o && awready_i) begin
        axi_model.sub_aw(Dir, aw_pend[0], now);
        void'(aw_pend.pop_front());
        aw_accepted++;
      end
      if (wvalid_o && wready_i) begin
        axi_model.sub_w(Dir, w_pend[0], wlast_o, now);
        w_accepted++;
        w_beat++;
        if (wlast_o) begin
          void'(w_pend.pop_front());
          w_beat = 0;
        end
      end
      if (arvalid_o && arready_i) begin
        axi_model.sub_ar(Dir, ar_pend[0], now);
        void'(ar_pend.pop_front());
        ar_accepted++;
      end
      if (bvalid_i === 1'b1 && bready_o) begin
        axi_model.b_resp(Dir, bid_i, bresp_i);
        b_taken++;
      end
      if (rvalid_i === 1'b1 && rready_o) begin
        axi_model.r_beat(Dir, rid_i, rdata_i, rresp_i, rlast_i);
        r_taken++;
      end

      // TRACKERS: a read frees its tracker when its last beat appears, a write when its B appears
      open = axi_model.rd_out[Dir].size();
      if (open > reads_open_max) reads_open_max = open;
      if (open > AxiTrackers + ((rvalid_i === 1'b1 && rlast_i === 1'b1 && !rready_o) ? 1 : 0))
        tb_error($sformatf("%s axi: %0d reads accepted and not completed, %0d trackers", dir_name(Dir), open,
                           AxiTrackers));
      open = axi_model.wr_out[Dir].size();
      if (open > writes_open_max) writes_open_max = open;
      if (open > AxiTrackers + ((bvalid_i === 1'b1 && !bready_o) ? 1 : 0))
        tb_error($sformatf("%s axi: %0d writes accepted and not completed, %0d trackers", dir_name(Dir), open,
                           AxiTrackers));

      // NEW TRANSACTIONS
      for (int k = live.size() - 1; k >= 0; k--) if (live[k].done) live.delete(k);
      first_cycle = !was_in_reset ? 0 : enable;
      was_in_reset = 0;
      if (first_cycle) begin
        // one read and one write shown in the first cycle after reset
        txn = make_txn(0);
        if (txn != null) begin
          live.push_back(txn);
          ar_pend.push_back(txn);
          issued_reads++;
          first_offers++;
        end
        txn = make_txn(1);
        if (txn != null) begin
          live.push_back(txn);
          aw_pend.push_back(txn);
          w_pend.push_back(txn);
          issued_writes++;
          first_offers++;
        end
      end else if (enable && $urandom % 100 < issue_pct) begin
        if ($urandom % 100 < read_pct) begin
          if (live_count(0) < max_reads) begin
            txn = make_txn(0);
            if (txn != null) begin
              live.push_back(txn);
              ar_pend.push_back(txn);
              issued_reads++;
            end
          end
        end else if (live_count(1) < max_writes) begin
          txn = make_txn(1);
          if (txn != null) begin
            live.push_back(txn);
            aw_pend.push_back(txn);
            w_pend.push_back(txn);
            issued_writes++;
          end
        end
      end

      // DRIVE
      if (!awvalid_o || awready_i) begin
        if (aw_pend.size() != 0 && (first_cycle || $urandom % 100 < valid_pct)) begin
          txn = aw_pend[0];
          awvalid_o <= 1'b1;
          awid_o <= txn.id;
          awaddr_o <= txn.addr;
          awlen_o <= txn.len;
          awsize_o <= txn.size;
          awburst_o <= txn.burst;
          awlock_o <= txn.lock;
          awcache_o <= txn.cache;
          awprot_o <= txn.prot;
          awqos_o <= txn.qos;
          awregion_o <= txn.region;
        end else begin
          awvalid_o <= 1'b0;
        end
      end
      if (!wvalid_o || wready_i) begin
        if (w_pend.size() != 0 && (w_early || w_pend[0].accepted) && (first_cycle || $urandom % 100 < valid_pct)) begin
          txn = w_pend[0];
          wvalid_o <= 1'b1;
          wdata_o <= txn.wdata[w_beat];
          wstrb_o <= txn.wstrb[w_beat];
          wlast_o <= w_beat == int'(txn.len);
        end else begin
          wvalid_o <= 1'b0;
        end
      end
      if (!arvalid_o || arready_i) begin
        if (ar_pend.size() != 0 && (first_cycle || $urandom % 100 < valid_pct)) begin
          txn = ar_pend[0];
          arvalid_o <= 1'b1;
          arid_o <= txn.id;
          araddr_o <= txn.addr;
          arlen_o <= txn.len;
          arsize_o <= txn.size;
          arburst_o <= txn.burst;
          arlock_o <= txn.lock;
          arcache_o <= txn.cache;
          arprot_o <= txn.prot;
          arqos_o <= txn.qos;
          arregion_o <= txn.region;
        end else begin
          arvalid_o <= 1'b0;
        end
      end
      bready_o <= $urandom % 100 < bready_pct;
      rready_o <= $urandom % 100 < rready_pct;
    end
  end

endmodule
