package ag_tb_pkg;
  import ag_pkg::*;

  import "DPI-C" function int unsigned ag_tb_crc32(
    input bit [FlitW-1:0] flit,
    input int first,
    input int count
  );

  // monotonic wall clock in seconds, for the run time the long tests print
  import "DPI-C" function real ag_tb_wall_seconds();

  // DIRECTIONS AND CHANNELS
  // direction 0 runs from die A to die B, direction 1 back
  localparam int unsigned NumDirs = 2;
  localparam int unsigned NumChans = 4;
  localparam int unsigned ChStream = 0;
  localparam int unsigned ChReq = 1;
  localparam int unsigned ChSnp = 2;
  localparam int unsigned ChRsp = 3;

  function automatic string chan_name(input int unsigned chan);
    case (chan)
      ChStream: return "stream";
      ChReq:    return "coh_req";
      ChSnp:    return "coh_snp";
      default:  return "coh_rsp";
    endcase
  endfunction

  function automatic string dir_name(input int unsigned dir);
    return (dir == 0) ? "A>B" : "B>A";
  endfunction

  // ERRORS
  int unsigned tb_errors = 0;
  int unsigned tb_kinds_shown = 0;
  bit tb_kind_seen[string];

  // the first errors, then the first of each new kind
  function automatic void tb_error(input string msg);
    string kind;
    tb_errors++;
    kind = msg.substr(0, (msg.len() < 24) ? msg.len() - 1 : 23);
    if (tb_errors <= 10 || (!tb_kind_seen.exists(kind) && tb_kinds_shown < 40)) begin
      $display("ERROR @%0.3fns: %s", $realtime, msg);
      if (!tb_kind_seen.exists(kind)) tb_kinds_shown++;
    end
    tb_kind_seen[kind] = 1;
  endfunction

  // LANE CODING
  function automatic logic [LaneW-1:0] scr_key(inout logic [ScrW-1:0] state);
    logic [LaneW-1:0] key;
    logic bit_out;
    for (int i = 0; i < LaneW; i++) begin
      bit_out = state[22] ^ state[17];
      state = {state[21:0], bit_out};
      key[i] = bit_out;
    end
    return key;
  endfunction

  function automatic logic [7:0] sb_crc8(input logic [SbW-1:0] msg);
    logic [7:0] crc;
    logic feedback;
    crc = 8'h00;
    for (int i = SbW - 1; i >= 8; i--) begin
      feedback = crc[7] ^ msg[i];
      crc = {crc[6:0], 1'b0};
      if (feedback) crc = crc ^ 8'h07;
    end
    return crc;
  endfunction

  // TRANSFERS
  class tb_item;
    int unsigned id;
    int unsigned pkt;                // stream packet number per direction
    int unsigned beat;               // beat index inside its packet
    bit droppable;                   // a pending cold link-up may lose it
    bit warm;                        // in flight at a warm retrain, so it may be lost from inside a packet
    longint unsigned accepted_at;
    logic [511:0] data;
    logic [63:0] keep;
    logic last;
    logic [7:0] tid;
    logic [7:0] tdest;
    logic [CohPayloadW-1:0] payload;
    logic has_data;

    function string show(input int unsigned chan);
      if (chan == ChStream)
        return $sformatf("beat id=%0d pkt=%0d.%0d tid=%02h tdest=%02h last=%0b keep=%016h data[63:0]=%016h",
                         id, pkt, beat, tid, tdest, last, keep, data[63:0]);
      return $sformatf("msg id=%0d has_data=%0b payload=%030h data[63:0]=%016h", id, has_data, payload,
                       data[63:0]);
    endfunction
  endclass

  function automatic bit same_item(input int unsigned chan, input tb_item want, input tb_item seen);
    if (chan == ChStream) begin
      if (want.keep !== seen.keep || want.last !== seen.last) return 0;
      if (want.tid !== seen.tid || want.tdest !== seen.tdest) return 0;
      for (int i = 0; i < 64; i++)
        if (want.keep[i] && want.data[8*i+:8] !== seen.data[8*i+:8]) return 0;
      return 1;
    end
    if (want.has_data !== seen.has_data || want.payload !== seen.payload) return 0;
    if (want.has_data && want.data !== seen.data) return 0;
    return 1;
  endfunction

  // RELIABLE TRANSPORT
  // Cold link-ups seen by the testbench, and per direction the messages sent in new payload flits and the
  // credits returned, by class. The wire monitors keep them and restart them at a cold link-up.
  int unsigned tb_cold_epoch = 0;
  int unsigned tb_cold_linkups;  // link-up messages with the cold bit seen on the sideband
  bit tb_linkup_held[NumDirs];           // a link-up message has reached the die, by receiving die
  logic [7:0] tb_linkup_expected[NumDirs];  // expected sequence in the last one
  int unsigned tb_msgs_new[NumDirs][16];
  int unsigned tb_credits_back[NumDirs][16];

  // PINGS
  // Every ping seen whole on the lanes of each direction, oldest first, kept for the echoes of the other one
  typedef struct {
    longint unsigned start;     // monitor cycle of the first word
    longint unsigned done;      // monitor cycle of the last word
    logic [7:0] tag;
  } tb_ping_t;

  tb_ping_t tb_pings[NumDirs][$];

  // REFERENCE MODEL
  class tb_model;
    tb_item queue[NumDirs*NumChans][$];
    tb_item recent[NumDirs*NumChans][$];       // last delivered, to name duplicates
    int unsigned accepted[NumDirs*NumChans];
    int unsigned delivered[NumDirs*NumChans];
    int unsigned lost[NumDirs*NumChans];
    int unsigned accepted_droppable[NumDirs*NumChans];  // accepted while a cold link-up was pending
    int unsigned aborted[NumDirs];
    int unsigned next_id;
    int unsigned next_pkt[NumDirs];
    longint unsigned last_reset_at;

    // input side, per sending die
    bit drop_accepts[NumDirs];
    bit drop_warm[NumDirs];
    bit in_open[NumDirs];
    int unsigned in_pkt[NumDirs];
    int unsigned in_beat[NumDirs];
    bit in_pkt_droppable[NumDirs];

    // output side, per direction
    bit out_open[NumDirs];
    int unsigned out_pkt[NumDirs];
    int unsigned out_beat[NumDirs];
    logic [7:0] out_tid[NumDirs];
    logic [7:0] out_tdest[NumDirs];
    bit out_cuttable[NumDirs];

    function new();
      next_id = 0;
      last_reset_at = 0;
      for (int q = 0; q < NumDirs * NumChans; q++) begin
        accepted[q] = 0;
        delivered[q] = 0;
        lost[q] = 0;
        accepted_droppable[q] = 0;
      end
      for (int d = 0; d < NumDirs; d++) begin
        aborted[d] = 0;
        next_pkt[d] = 0;
        drop_accepts[d] = 0;
        drop_warm[d] = 0;
        in_open[d] = 0;
        in_pkt[d] = 0;
        in_beat[d] = 0;
        in_pkt_droppable[d] = 0;
        out_open[d] = 0;
        out_pkt[d] = 0;
        out_beat[d] = 0;
        out_tid[d] = '0;
        out_tdest[d] = '0;
        out_cuttable[d] = 0;
      end
    endfunction

    function int unsigned qi(input int unsigned dir, input int unsigned chan);
      return dir * NumChans + chan;
    endfunction

    // accepted on the sending die of dir
    function void accept(input int unsigned dir, input int unsigned chan, input tb_item item,
                         input longint unsigned now);
      item.id = next_id++;
      item.accepted_at = now;
      item.droppable = drop_accepts[dir];
      item.warm = drop_warm[dir];
      if (chan == ChStream) begin
        if (!in_open[dir]) begin
          in_pkt[dir] = next_pkt[dir]++;
          in_beat[dir] = 0;
          in_pkt_droppable[dir] = item.droppable;
        end
        item.pkt = in_pkt[dir];
        item.beat = in_beat[dir]++;
        item.droppable = item.droppable | in_pkt_droppable[dir];
        in_open[dir] = !item.last;
      end
      queue[qi(dir, chan)].push_back(item);
      accepted[qi(dir, chan)]++;
      if (item.droppable) accepted_droppable[qi(dir, chan)]++;
    endfunction

    // delivered on the receiving die of dir
    function void deliver(input int unsigned dir, input int unsigned chan, input tb_item seen);
      int unsigned q;
      int found;
      bit skipped_warm;
      tb_item item;
      q = qi(dir, chan);

      if (chan == ChStream && seen.last === 1'b1 && seen.keep === '0) begin
        abort_beat(dir, seen);
        return;
      end

      found = -1;
      foreach (queue[q][k]) begin
        if (same_item(chan, queue[q][k], seen)) begin
          found = k;
          break;
        end
        if (!queue[q][k].droppable) break;
      end
      if (found < 0) begin
        // report against the whole queue and resynchronize on a later match to avoid a cascade
        foreach (queue[q][k]) begin
          if (same_item(chan, queue[q][k], seen)) begin
            found = k;
            break;
          end
        end
        if (found >= 0)
          tb_error($sformatf("%s %s: %0d transfers lost before %s, first lost %s", dir_name(dir), chan_name(chan),
                             found, queue[q][found].show(chan), queue[q][0].show(chan)));
        else if (was_delivered(q, chan, seen) >= 0)
          tb_error($sformatf("%s %s: duplicate of delivered transfer id=%0d, %s", dir_name(dir), chan_name(chan),
                             was_delivered(q, chan, seen), seen.show(chan)));
        else if (queue[q].size() == 0)
          tb_error($sformatf("%s %s: unexpected %s, nothing outstanding", dir_name(dir), chan_name(chan),
                             seen.show(chan)));
        else
          tb_error($sformatf("%s %s: %s matches nothing outstanding, expected %s", dir_name(dir), chan_name(chan),
                             seen.show(chan), queue[q][0].show(chan)));
        if (found < 0) return;
      end

      skipped_warm = 0;
      for (int k = 0; k < found; k++) begin
        if (queue[q][0].warm) skipped_warm = 1;
        void'(queue[q].pop_front());
        lost[q]++;
      end
      item = queue[q].pop_front();
      delivered[q]++;
      recent[q].push_back(item);
      if (recent[q].size() > 256) void'(recent[q].pop_front());
      if (chan == ChStream) stream_order(dir, item, skipped_warm);
    endfunction

    function int was_delivered(input int unsigned q, input int unsigned chan, input tb_item seen);
      foreach (recent[q][k]) if (same_item(chan, recent[q][k], seen)) return int'(recent[q][k].id);
      return -1;
    endfunction

    // packets stay whole on the output unless ended by an abort beat
    // A payload flit lost at a warm retrain takes its beats with it, so a packet may lose beats from its
    // middle or end there; the order checks restart at the next delivered beat.
    function void stream_order(input int unsigned dir, input tb_item item, input bit skipped_warm);
      if (skipped_warm) begin
        out_open[dir] = 0;
        out_cuttable[dir] = 0;
      end else if (out_open[dir]) begin
        if (item.pkt != out_pkt[dir] || item.beat != out_beat[dir] + 1)
          tb_error($sformatf("%s stream: packet %0d left open at beat %0d, then packet %0d beat %0d delivered",
                             dir_name(dir), out_pkt[dir], out_beat[dir], item.pkt, item.beat));
      end else begin
        if (item.beat != 0 && !skipped_warm)
          tb_error($sformatf("%s stream: packet %0d delivered from beat %0d without its first beats",
                             dir_name(dir), item.pkt, item.beat));
        out_cuttable[dir] = item.droppable;
      end
      out_open[dir] = !item.last;
      out_pkt[dir] = item.pkt;
      out_beat[dir] = item.beat;
      out_tid[dir] = item.tid;
      out_tdest[dir] = item.tdest;
    endfunction

    function void abort_beat(input int unsigned dir, input tb_item seen);
      int unsigned q;
      q = qi(dir, ChStream);
      aborted[dir]++;
      if (!out_open[dir]) begin
        tb_error($sformatf("%s stream: abort beat (TLAST 1, TKEEP 0) with no packet open", dir_name(dir)));
        return;
      end
      if (seen.data !== '0)
        tb_error($sformatf("%s stream: abort beat with TDATA not zero", dir_name(dir)));
      if (seen.tid !== out_tid[dir] || seen.tdest !== out_tdest[dir])
        tb_error($sformatf("%s stream: abort beat tid=%02h tdest=%02h for packet %0d with tid=%02h tdest=%02h",
                           dir_name(dir), seen.tid, seen.tdest, out_pkt[dir], out_tid[dir], out_tdest[dir]));
      if (queue[q].size() != 0 && queue[q][0].pkt == out_pkt[dir] && queue[q][0].droppable)
        out_cuttable[dir] = 1;
      if (in_open[dir] && in_pkt[dir] == out_pkt[dir] && in_pkt_droppable[dir]) out_cuttable[dir] = 1;
      if (!out_cuttable[dir])
        tb_error($sformatf("%s stream: packet %0d aborted outside a cold link-up", dir_name(dir),
                           out_pkt[dir]));
      while (queue[q].size() != 0 && queue[q][0].pkt == out_pkt[dir]) begin
        if (!queue[q][0].droppable)
          tb_error($sformatf("%s stream: abort drops %s, which must be delivered", dir_name(dir),
                             queue[q][0].show(ChStream)));
        void'(queue[q].pop_front());
        lost[q]++;
      end
      out_open[dir] = 0;
    endfunction

    // a die reset opens a cold link-up in both directions
    function void die_reset(input int unsigned die, input longint unsigned now);
      last_reset_at = now;
      tb_cold_epoch++;
      foreach (queue[q]) foreach (queue[q][k]) queue[q][k].droppable = 1;
      for (int d = 0; d < NumDirs; d++) begin
        drop_accepts[d] = 1;
        if (in_open[d]) in_pkt_droppable[d] = 1;
        if (out_open[d]) out_cuttable[d] = 1;
      end
      // the die's own agents restart with it
      in_open[die] = 0;
      out_open[1-die] = 0;
      drop_accepts[die] = 0;
    endfunction

    // Replay resends the payload flits in flight at a warm retrain, so nothing may be lost there.
    function void warm_retrain(input longint unsigned now);
      last_reset_at = now;
    endfunction

    // status of a die seen not up after the last reset: it accepts again only after its cold link-up
    function void link_down_seen(input int unsigned die, input longint unsigned sampled_at);
      if (sampled_at > last_reset_at) begin
        drop_accepts[die] = 0;
        drop_warm[die] = 0;
      end
    endfunction

    function int unsigned outstanding(input bit must_only);
      int unsigned count;
      count = 0;
      foreach (queue[q]) foreach (queue[q][k]) if (!must_only || !queue[q][k].droppable) count++;
      return count;
    endfunction

    function void final_check();
      foreach (queue[q]) begin
        foreach (queue[q][k]) begin
          if (!queue[q][k].droppable) begin
            tb_error($sformatf("%s %s: %0d accepted transfers never delivered, first %s",
                               dir_name(q / NumChans), chan_name(q % NumChans), queue[q].size() - k,
                               queue[q][k].show(q % NumChans)));
            break;
          end
          if (queue[q][k].warm && q % NumChans == ChStream && queue[q][k].pkt == out_pkt[q/NumChans])
            out_open[q/NumChans] = 0;
          lost[q]++;
        end
        queue[q].delete();
      end
      for (int d = 0; d < NumDirs; d++)
        if (out_open[d])
          tb_error($sformatf("%s stream: packet %0d still open at the end", dir_name(d), out_pkt[d]));
    endfunction

    function int unsigned total(input int unsigned dir, input int unsigned chan, input int unsigned what);
      case (what)
        0: return accepted[qi(dir, chan)];
        1: return delivered[qi(dir, chan)];
        default: return lost[qi(dir, chan)];
      endcase
    endfunction
  endclass

  tb_model model;

  `include "ag_tb_axi_model.svh"

endpackage
