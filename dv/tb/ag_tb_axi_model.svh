// AXI REFERENCE MODEL
// Direction d carries the requests of die d's subordinate port to the memory behind the far manager port,
// and the responses back.

localparam logic [1:0] AxiOkay = 2'd0;
localparam logic [1:0] AxiSlvErr = 2'd2;
localparam logic [1:0] AxiDecErr = 2'd3;
localparam logic [1:0] AxiFixed = 2'd0;
localparam logic [1:0] AxiIncr = 2'd1;
localparam logic [1:0] AxiWrap = 2'd2;
localparam int unsigned AxiTrackers = 32;
localparam int unsigned AxiMaxOpenBursts = 8;   // manager port bursts with AW shown and W still owed
localparam logic [7:0] AxiErrRegion = 8'hDE;    // address bits 63:56 the memory answers with DECERR

// ADDRESS RULES
function automatic logic [63:0] axi_beat_addr(input logic [63:0] addr, input logic [2:0] size,
                                              input logic [7:0] len, input logic [1:0] burst,
                                              input int unsigned beat);
  logic [63:0] bytes;
  logic [63:0] aligned;
  logic [63:0] total;
  logic [63:0] lower;
  logic [63:0] next;
  bytes = 64'd1 << size;
  aligned = addr & ~(bytes - 1);
  if (burst == AxiFixed || beat == 0) return addr;
  next = aligned + 64'(beat) * bytes;
  if (burst == AxiWrap) begin
    total = bytes * (64'(len) + 1);
    lower = addr & ~(total - 1);
    if (next >= lower + total) next = next - total;
  end
  return next;
endfunction

function automatic logic [63:0] axi_beat_lanes(input logic [63:0] addr, input logic [2:0] size,
                                               input logic [7:0] len, input logic [1:0] burst,
                                               input int unsigned beat);
  logic [63:0] lanes;
  logic [63:0] at;
  int unsigned low;
  int unsigned high;
  at = axi_beat_addr(addr, size, len, burst, beat);
  low = int'(at[5:0]);
  high = int'(at[5:0]) - (int'(at[5:0]) % (1 << size)) + (1 << size) - 1;
  lanes = '0;
  for (int l = low; l <= high; l++) lanes[l] = 1'b1;
  return lanes;
endfunction

// bytes a burst can touch, inclusive
function automatic void axi_footprint(input logic [63:0] addr, input logic [2:0] size, input logic [7:0] len,
                                      input logic [1:0] burst, output logic [63:0] low,
                                      output logic [63:0] high);
  logic [63:0] bytes;
  logic [63:0] total;
  bytes = 64'd1 << size;
  total = bytes * (64'(len) + 1);
  case (burst)
    AxiFixed: begin
      low = addr;
      high = (addr & ~(bytes - 1)) + bytes - 1;
    end
    AxiWrap: begin
      low = addr & ~(total - 1);
      high = low + total - 1;
    end
    default: begin
      low = addr;
      high = (addr & ~(bytes - 1)) + total - 1;
    end
  endcase
endfunction

// contents of memory never written, the same for the memory model and the model
function automatic logic [7:0] axi_init_byte(input logic [63:0] addr);
  logic [63:0] mix;
  mix = addr * 64'h9E37_79B9_7F4A_7C15;
  return mix[47:40] ^ addr[7:0];
endfunction

function automatic logic [1:0] axi_mem_resp(input logic [63:0] addr);
  return (addr[63:56] == AxiErrRegion) ? AxiDecErr : AxiOkay;
endfunction

// BYTE IMAGES
class tb_axi_image;
  logic [7:0] bytes[longint unsigned];
  bit unknown[longint unsigned];

  function logic [7:0] get(input logic [63:0] addr);
    if (bytes.exists(addr)) return bytes[addr];
    return axi_init_byte(addr);
  endfunction

  function bit known(input logic [63:0] addr);
    return !unknown.exists(addr);
  endfunction

  function void put(input logic [63:0] addr, input logic [7:0] value);
    bytes[addr] = value;
    if (unknown.exists(addr)) unknown.delete(addr);
  endfunction

  function void forget(input logic [63:0] addr);
    unknown[addr] = 1;
  endfunction
endclass

// TRANSACTIONS
class tb_axi_txn;
  int unsigned serial;
  int unsigned dir;
  bit write;
  logic [7:0] id;
  logic [63:0] addr;
  logic [7:0] len;
  logic [2:0] size;
  logic [1:0] burst;
  logic lock;
  logic [3:0] cache;
  logic [2:0] prot;
  logic [3:0] qos;
  logic [3:0] region;
  logic [511:0] wdata[$];
  logic [63:0] wstrb[$];
  logic [511:0] rdata[$];          // expected bytes, where rknown is set
  logic [63:0] rknown[$];
  logic [1:0] resp;                // the memory's answer
  int unsigned w_accepted;         // beats taken by the subordinate port
  int unsigned w_shown;            // beats given to the far memory
  int unsigned beats_done;
  bit accepted;
  bit done;
  bit cold;                        // a cold link-up may end it with SLVERR
  bit dropped;                     // its own die was reset, it never completes
  bit failed;                      // SLVERR seen
  bit tracked_at_reset;            // outstanding when the far die was reset
  bit end_shown;                   // its B, or its last R beat, has appeared on the subordinate port
  longint unsigned accepted_at;
  longint unsigned aw_at;          // cycle of the AW transfer on the subordinate port

  function string show();
    return $sformatf("%s serial=%0d id=%02h addr=%016h len=%0d size=%0d burst=%0d", write ? "write" : "read",
                     serial, id, addr, len, size, burst);
  endfunction

  function bit same_request(input logic [7:0] id_seen, input logic [63:0] addr_seen, input logic [7:0] len_seen,
                            input logic [2:0] size_seen, input logic [1:0] burst_seen, input logic lock_seen,
                            input logic [3:0] cache_seen, input logic [2:0] prot_seen,
                            input logic [3:0] qos_seen, input logic [3:0] region_seen);
    return id === id_seen && addr === addr_seen && len === len_seen && size === size_seen &&
           burst === burst_seen && lock === lock_seen && cache === cache_seen && prot === prot_seen &&
           qos === qos_seen && region === region_seen;
  endfunction
endclass

class tb_axi_model;
  tb_axi_txn aw_q[NumDirs][$];       // accepted, not yet shown on the far manager port
  tb_axi_txn ar_q[NumDirs][$];
  tb_axi_txn w_pair[NumDirs][$];     // AWs shown on the far manager port, W bursts pair in this order
  tb_axi_txn rd_out[NumDirs][$];     // tracked on the subordinate port, in acceptance order
  tb_axi_txn wr_out[NumDirs][$];
  tb_axi_txn r_slverr_open[NumDirs]; // read whose SLVERR beats are running
  tb_axi_image shadow[NumDirs];
  int unsigned next_serial;
  bit trace;
  bit force_cold[NumDirs];           // the link is down for good, so every new request ends with SLVERR
  bit r_slverr_seen[NumDirs];        // SLVERR completions have begun since the last far reset
  bit b_slverr_seen[NumDirs];

  // figures per direction
  int unsigned reads_ok[NumDirs];
  int unsigned writes_ok[NumDirs];
  int unsigned reads_err[NumDirs];     // DECERR from memory
  int unsigned writes_err[NumDirs];
  int unsigned reads_slverr[NumDirs];
  int unsigned writes_slverr[NumDirs];
  int unsigned r_beats[NumDirs];
  int unsigned w_far[NumDirs];         // W beats shown to the far memory, fills included
  int unsigned w_fill[NumDirs];
  int unsigned lost_txns[NumDirs];     // dropped with their own die's reset

  function new();
    next_serial = 0;
    trace = $test$plusargs("axi_trace");
    for (int d = 0; d < NumDirs; d++) begin
      shadow[d] = new();
      r_slverr_open[d] = null;
      r_slverr_seen[d] = 0;
      b_slverr_seen[d] = 0;
      force_cold[d] = 0;
      reads_ok[d] = 0;
      writes_ok[d] = 0;
      reads_err[d] = 0;
      writes_err[d] = 0;
      reads_slverr[d] = 0;
      writes_slverr[d] = 0;
      r_beats[d] = 0;
      w_far[d] = 0;
      w_fill[d] = 0;
      lost_txns[d] = 0;
    end
  endfunction

  function string tag(input int unsigned dir);
    return $sformatf("%s axi", dir_name(dir));
  endfunction

  // SUBORDINATE PORT, REQUESTS
  function void sub_aw(input int unsigned dir, input tb_axi_txn txn, input longint unsigned now);
    if (b_slverr_seen[dir])
      foreach (wr_out[dir][k])
        if (wr_out[dir][k].tracked_at_reset && !wr_out[dir][k].end_shown) begin
          tb_error($sformatf("%s: AW accepted before write %0d, tracked at the cold link-up, got its B", tag(dir),
                             wr_out[dir][k].serial));
          break;
        end
    txn.serial = next_serial++;
    txn.accepted = 1;
    txn.accepted_at = now;
    txn.aw_at = now;
    txn.cold = model.drop_accepts[dir] || force_cold[dir];
    txn.resp = txn.lock ? AxiOkay : axi_mem_resp(txn.addr);
    aw_q[dir].push_back(txn);
    wr_out[dir].push_back(txn);
    if (trace) $display("%0t %s: AW accepted %s cold=%0b", $time, tag(dir), txn.show(), txn.cold);
  endfunction

  function void sub_w(input int unsigned dir, input tb_axi_txn txn, input logic last, input longint unsigned now);
    if (txn == null || !txn.accepted || txn.aw_at >= now) begin
      tb_error($sformatf("%s: W beat accepted before its AW was accepted%s", tag(dir),
                         txn == null ? "" : {", ", txn.show()}));
      return;
    end
    if (last !== (txn.w_accepted == int'(txn.len)))
      tb_error($sformatf("%s: agent gave WLAST %0b on beat %0d of %s", tag(dir), last, txn.w_accepted, txn.show()));
    txn.w_accepted++;
    if (trace) $display("%0t %s: W beat %0d of %s accepted", $time, tag(dir), txn.w_accepted - 1, txn.show());
  endfunction

  function void sub_ar(input int unsigned dir, input tb_axi_txn txn, input longint unsigned now);
    logic [63:0] lanes;
    logic [63:0] at;
    logic [511:0] data;
    logic [63:0] known;
    if (r_slverr_seen[dir])
      foreach (rd_out[dir][k])
        if (rd_out[dir][k].tracked_at_reset && !rd_out[dir][k].end_shown) begin
          tb_error($sformatf("%s: AR accepted before read %0d, tracked at the cold link-up, got its last beat",
                             tag(dir), rd_out[dir][k].serial));
          break;
        end
    txn.serial = next_serial++;
    txn.accepted = 1;
    txn.accepted_at = now;
    txn.cold = model.drop_accepts[dir] || force_cold[dir];
    txn.resp = txn.lock ? AxiOkay : axi_mem_resp(txn.addr);
    for (int b = 0; b <= int'(txn.len); b++) begin
      lanes = axi_beat_lanes(txn.addr, txn.size, txn.len, txn.burst, b);
      at = axi_beat_addr(txn.addr, txn.size, txn.len, txn.burst, b) & ~64'd63;
      data = '0;
      known = '0;
      for (int l = 0; l < 64; l++) begin
        if (lanes[l] && shadow[dir].known(at + 64'(l))) begin
          data[8*l+:8] = shadow[dir].get(at + 64'(l));
          known[l] = 1'b1;
        end
      end
      txn.rdata.push_back(data);
      txn.rknown.push_back(known);
    end
    ar_q[dir].push_back(txn);
    rd_out[dir].push_back(txn);
    if (trace) $display("%0t %s: AR accepted %s cold=%0b", $time, tag(dir), txn.show(), txn.cold);
  endfunction

  // SUBORDINATE PORT, RESPONSES
  function tb_axi_txn oldest(input bit write, input int unsigned dir, input logic [7:0] id);
    if (write) begin
      foreach (wr_out[dir][k]) if (wr_out[dir][k].id === id && !wr_out[dir][k].done) return wr_out[dir][k];
    end else begin
      foreach (rd_out[dir][k]) if (rd_out[dir][k].id === id && !rd_out[dir][k].done) return rd_out[dir][k];
    end
    return null;
  endfunction

  function void retire(input bit write, input int unsigned dir, input tb_axi_txn txn);
    if (write) begin
      foreach (wr_out[dir][k])
        if (wr_out[dir][k] == txn) begin
          wr_out[dir].delete(k);
          return;
        end
    end else begin
      foreach (rd_out[dir][k])
        if (rd_out[dir][k] == txn) begin
          rd_out[dir].delete(k);
          return;
        end
    end
  endfunction

  // A response on BVALID, or a last beat on RVALID, ends its transaction's hold on new requests before its
  // transfer, as it frees the tracker.
  function void end_seen(input bit write, input int unsigned dir, input logic [7:0] id);
    tb_axi_txn txn;
    txn = oldest(write, dir, id);
    if (txn != null) txn.end_shown = 1;
  endfunction

  // a read ended with SLVERR must be the oldest still tracked, and no read may run alongside it
  function void r_beat(input int unsigned dir, input logic [7:0] id, input logic [511:0] data,
                       input logic [1:0] resp, input logic last);
    tb_axi_txn txn;
    int unsigned beat;
    txn = oldest(0, dir, id);
    if (txn == null) begin
      tb_error($sformatf("%s: R beat id=%02h resp=%0d with no read of that ID outstanding", tag(dir), id, resp));
      return;
    end
    if (r_slverr_open[dir] != null && r_slverr_open[dir] != txn)
      tb_error($sformatf("%s: R beat of %s in the middle of the SLVERR beats of read %0d", tag(dir), txn.show(),
                         r_slverr_open[dir].serial));
    beat = txn.beats_done;
    if (resp === AxiSlvErr) begin
      if (!txn.cold)
        tb_error($sformatf("%s: SLVERR beat %0d for %s outside a cold link-up", tag(dir), beat, txn.show()));
      if (!txn.failed) begin
        foreach (rd_out[dir][k])
          if (rd_out[dir][k].serial < txn.serial && !rd_out[dir][k].done) begin
            tb_error($sformatf("%s: SLVERR completion of read %0d ahead of older read %0d", tag(dir), txn.serial,
                               rd_out[dir][k].serial));
            break;
          end
        txn.failed = 1;
      end
      if (data !== '0) tb_error($sformatf("%s: SLVERR beat of %s with RDATA not zero", tag(dir), txn.show()));
      r_slverr_open[dir] = last ? null : txn;
      r_slverr_seen[dir] = 1;
    end else begin
      if (txn.failed)
        tb_error($sformatf("%s: resp %0d after SLVERR beats in %s", tag(dir), resp, txn.show()));
      if (resp !== txn.resp)
        tb_error($sformatf("%s: RRESP %0d on beat %0d of %s, memory gives %0d", tag(dir), resp, beat, txn.show(),
                           txn.resp));
      else if (resp === AxiOkay && beat <= int'(txn.len)) begin
        for (int l = 0; l < 64; l++)
          if (txn.rknown[beat][l] && data[8*l+:8] !== txn.rdata[beat][8*l+:8]) begin
            tb_error($sformatf("%s: RDATA byte lane %0d of beat %0d reads %02h, expected %02h, %s", tag(dir), l,
                               beat, data[8*l+:8], txn.rdata[beat][8*l+:8], txn.show()));
            break;
          end
      end
    end
    if (last !== (beat == int'(txn.len)))
      tb_error($sformatf("%s: RLAST %0b on beat %0d of %s", tag(dir), last, beat, txn.show()));
    r_beats[dir]++;
    txn.beats_done++;
    if (last === 1'b1 || txn.beats_done > int'(txn.len)) begin
      txn.done = 1;
      if (txn.failed) reads_slverr[dir]++;
      else if (txn.resp == AxiOkay) reads_ok[dir]++;
      else reads_err[dir]++;
      retire(0, dir, txn);
    end
  endfunction

  function void b_resp(input int unsigned dir, input logic [7:0] id, input logic [1:0] resp);
    tb_axi_txn txn;
    logic [63:0] lanes;
    logic [63:0] at;
    txn = oldest(1, dir, id);
    if (txn == null) begin
      tb_error($sformatf("%s: B id=%02h resp=%0d with no write of that ID outstanding", tag(dir), id, resp));
      return;
    end
    if (trace) $display("%0t %s: B resp=%0d for %s", $time, tag(dir), resp, txn.show());
    if (txn.w_accepted <= int'(txn.len))
      tb_error($sformatf("%s: B for %s after %0d of its W beats", tag(dir), txn.show(), txn.w_accepted));
    if (resp === AxiSlvErr) begin
      if (!txn.cold) tb_error($sformatf("%s: SLVERR B for %s outside a cold link-up", tag(dir), txn.show()));
      foreach (wr_out[dir][k])
        if (wr_out[dir][k].serial < txn.serial) begin
          tb_error($sformatf("%s: SLVERR completion of write %0d ahead of older write %0d", tag(dir), txn.serial,
                             wr_out[dir][k].serial));
          break;
        end
      txn.failed = 1;
      b_slverr_seen[dir] = 1;
      writes_slverr[dir]++;
    end else if (resp !== txn.resp) begin
      tb_error($sformatf("%s: BRESP %0d for %s, memory gives %0d", tag(dir), resp, txn.show(), txn.resp));
    end else if (resp === AxiOkay) begin
      writes_ok[dir]++;
    end else begin
      writes_err[dir]++;
    end

    // the memory holds the write once it answered OKAY, and may hold part of one ended with SLVERR
    if (resp === AxiOkay || resp === AxiSlvErr) begin
      for (int b = 0; b <= int'(txn.len); b++) begin
        lanes = axi_beat_lanes(txn.addr, txn.size, txn.len, txn.burst, b) & txn.wstrb[b];
        at = axi_beat_addr(txn.addr, txn.size, txn.len, txn.burst, b) & ~64'd63;
        for (int l = 0; l < 64; l++)
          if (lanes[l]) begin
            if (resp === AxiOkay) shadow[dir].put(at + 64'(l), txn.wdata[b][8*l+:8]);
            else shadow[dir].forget(at + 64'(l));
          end
      end
    end
    txn.done = 1;
    retire(1, dir, txn);
  endfunction

  // FAR MANAGER PORT
  // A request may go missing only when a cold link-up or a die reset may have taken it.
  function tb_axi_txn match_request(input bit write, input int unsigned dir, input logic [7:0] id,
                                    input logic [63:0] addr, input logic [7:0] len, input logic [2:0] size,
                                    input logic [1:0] burst, input logic lock, input logic [3:0] cache,
                                    input logic [2:0] prot, input logic [3:0] qos, input logic [3:0] region);
    tb_axi_txn pending[$];
    int found;
    tb_axi_txn txn;
    if (trace)
      $display("%0t %s: %s shown id=%02h addr=%016h len=%0d size=%0d burst=%0d", $time, tag(dir), write ? "AW" : "AR",
               id, addr, len, size, burst);
    pending = write ? aw_q[dir] : ar_q[dir];
    found = -1;
    foreach (pending[k]) begin
      if (pending[k].same_request(id, addr, len, size, burst, lock, cache, prot, qos, region)) begin
        found = k;
        break;
      end
      if (!(pending[k].cold || pending[k].dropped)) break;
    end
    if (found < 0) begin
      tb_error($sformatf("%s: %s id=%02h addr=%016h len=%0d size=%0d burst=%0d shown on the manager port, expected %s",
                         tag(dir), write ? "AW" : "AR", id, addr, len, size, burst,
                         pending.size() == 0 ? "nothing" : pending[0].show()));
      return null;
    end
    txn = pending[found];
    for (int k = 0; k <= found; k++) begin
      if (write) void'(aw_q[dir].pop_front());
      else void'(ar_q[dir].pop_front());
    end
    return txn;
  endfunction

  function void mgr_aw(input int unsigned dir, input logic [7:0] id, input logic [63:0] addr,
                       input logic [7:0] len, input logic [2:0] size, input logic [1:0] burst, input logic lock,
                       input logic [3:0] cache, input logic [2:0] prot, input logic [3:0] qos,
                       input logic [3:0] region);
    tb_axi_txn txn;
    txn = match_request(1, dir, id, addr, len, size, burst, lock, cache, prot, qos, region);
    w_pair[dir].push_back(txn);
  endfunction

  function void mgr_ar(input int unsigned dir, input logic [7:0] id, input logic [63:0] addr,
                       input logic [7:0] len, input logic [2:0] size, input logic [1:0] burst, input logic lock,
                       input logic [3:0] cache, input logic [2:0] prot, input logic [3:0] qos,
                       input logic [3:0] region);
    void'(match_request(0, dir, id, addr, len, size, burst, lock, cache, prot, qos, region));
  endfunction

  // W beat taken by the far memory. The beats of a cut burst may be fills with WSTRB and WDATA zero.
  function void mgr_w(input int unsigned dir, input logic [511:0] data, input logic [63:0] strb,
                      input logic last);
    tb_axi_txn txn;
    int unsigned beat;
    bit real_beat;
    w_far[dir]++;
    if (w_pair[dir].size() == 0) begin
      tb_error($sformatf("%s: W beat on the manager port with no AW shown for it", tag(dir)));
      return;
    end
    txn = w_pair[dir][0];
    if (txn == null) begin
      if (last === 1'b1) void'(w_pair[dir].pop_front());
      return;
    end
    beat = txn.w_shown;
    real_beat = beat <= int'(txn.len) && beat < txn.w_accepted && strb === txn.wstrb[beat];
    if (real_beat)
      for (int l = 0; l < 64; l++) if (strb[l] && data[8*l+:8] !== txn.wdata[beat][8*l+:8]) real_beat = 0;
    if (!real_beat) begin
      if (strb === '0 && data === '0 && (txn.cold || txn.dropped)) begin
        w_fill[dir]++;
      end else begin
        tb_error($sformatf("%s: W beat %0d of %s on the manager port with WSTRB %016h, expected %016h%s", tag(dir),
                           beat, txn.show(), strb, beat <= int'(txn.len) ? txn.wstrb[beat] : 64'h0,
                           beat < txn.w_accepted ? " (data or strobes differ)" : " (not yet accepted)"));
      end
    end
    if (last !== (beat == int'(txn.len)))
      tb_error($sformatf("%s: WLAST %0b on beat %0d of %s on the manager port", tag(dir), last, beat, txn.show()));
    txn.w_shown++;
    if (last === 1'b1 || txn.w_shown > int'(txn.len)) void'(w_pair[dir].pop_front());
  endfunction

  // RESETS
  // A die reset ends the transactions of its own subordinate port, and the far die sees a cold link-up.
  function void die_reset(input int unsigned die);
    int unsigned peer;
    logic [63:0] lanes;
    logic [63:0] at;
    peer = 1 - die;

    // own requests: never completed, writes may have reached the far memory in part
    foreach (wr_out[die][k]) begin
      tb_axi_txn txn;
      txn = wr_out[die][k];
      for (int b = 0; b <= int'(txn.len); b++) begin
        lanes = axi_beat_lanes(txn.addr, txn.size, txn.len, txn.burst, b) & txn.wstrb[b];
        at = axi_beat_addr(txn.addr, txn.size, txn.len, txn.burst, b) & ~64'd63;
        for (int l = 0; l < 64; l++) if (lanes[l]) shadow[die].forget(at + 64'(l));
      end
    end
    foreach (wr_out[die][k]) begin
      wr_out[die][k].dropped = 1;
      lost_txns[die]++;
    end
    foreach (rd_out[die][k]) begin
      rd_out[die][k].dropped = 1;
      lost_txns[die]++;
    end
    wr_out[die].delete();
    rd_out[die].delete();
    r_slverr_open[die] = null;
    foreach (aw_q[die][k]) aw_q[die][k].cold = 1;
    foreach (ar_q[die][k]) ar_q[die][k].cold = 1;

    // the peer's requests toward this die: lost here, ended with SLVERR there
    foreach (aw_q[peer][k]) aw_q[peer][k].cold = 1;
    foreach (ar_q[peer][k]) ar_q[peer][k].cold = 1;
    foreach (wr_out[peer][k]) begin
      wr_out[peer][k].cold = 1;
      wr_out[peer][k].tracked_at_reset = 1;
    end
    foreach (rd_out[peer][k]) begin
      rd_out[peer][k].cold = 1;
      rd_out[peer][k].tracked_at_reset = 1;
    end
    r_slverr_seen[peer] = 0;
    b_slverr_seen[peer] = 0;
    w_pair[peer].delete();
  endfunction

  // Link enable cleared: both dies will meet at a cold link-up, and the die that cleared it is down for good
  // at once. Nothing is reset, so the manager ports keep what they have shown. New requests taken while down
  // for good are answered in acceptance order behind the tracked ones, so they are not held back here.
  function void link_disabled(input int unsigned die);
    for (int d = 0; d < NumDirs; d++) begin
      foreach (aw_q[d][k]) aw_q[d][k].cold = 1;
      foreach (ar_q[d][k]) ar_q[d][k].cold = 1;
      foreach (wr_out[d][k]) wr_out[d][k].cold = 1;
      foreach (rd_out[d][k]) rd_out[d][k].cold = 1;
      r_slverr_seen[d] = 0;
      b_slverr_seen[d] = 0;
      force_cold[d] = 1;
    end
  endfunction

  // END CHECKS
  function int unsigned outstanding(input int unsigned dir);
    return rd_out[dir].size() + wr_out[dir].size();
  endfunction

  function void final_check();
    for (int d = 0; d < NumDirs; d++) begin
      if (rd_out[d].size() != 0)
        tb_error($sformatf("%s: %0d reads never completed, first %s after %0d beats", tag(d), rd_out[d].size(),
                           rd_out[d][0].show(), rd_out[d][0].beats_done));
      if (wr_out[d].size() != 0)
        tb_error($sformatf("%s: %0d writes never completed, first %s with %0d W beats accepted", tag(d),
                           wr_out[d].size(), wr_out[d][0].show(), wr_out[d][0].w_accepted));
      foreach (aw_q[d][k])
        if (!(aw_q[d][k].cold || aw_q[d][k].dropped)) begin
          tb_error($sformatf("%s: AW of %s never shown on the manager port", tag(d), aw_q[d][k].show()));
          break;
        end
      foreach (ar_q[d][k])
        if (!(ar_q[d][k].cold || ar_q[d][k].dropped)) begin
          tb_error($sformatf("%s: AR of %s never shown on the manager port", tag(d), ar_q[d][k].show()));
          break;
        end
    end
  endfunction

  function string figures(input int unsigned dir);
    return $sformatf("%s reads=%0d writes=%0d decerr=%0d/%0d slverr=%0d/%0d r_beats=%0d w_far=%0d fills=%0d",
                     dir_name(dir), reads_ok[dir], writes_ok[dir], reads_err[dir], writes_err[dir],
                     reads_slverr[dir], writes_slverr[dir], r_beats[dir], w_far[dir], w_fill[dir]);
  endfunction
endclass

tb_axi_model axi_model;
