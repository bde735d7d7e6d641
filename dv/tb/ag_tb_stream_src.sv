module ag_tb_stream_src
  import ag_pkg::*;
  import ag_tb_pkg::*;
#(
  parameter int unsigned Dir = 0
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  output logic         tvalid_o,
  input  logic         tready_i,
  output logic [511:0] tdata_o,
  output logic [63:0]  tkeep_o,
  output logic         tlast_o,
  output logic [7:0]   tid_o,
  output logic [7:0]   tdest_o
);

  bit enable;                 // start new packets
  int unsigned valid_pct;     // chance of a beat in a free cycle
  int unsigned max_len;       // beats per packet, 1 to max_len
  bit full_keep;

  longint unsigned now;
  int unsigned beats;
  int unsigned packets;
  int unsigned left;          // beats of the current packet not yet presented

  initial begin
    enable = 0;
    valid_pct = 100;
    max_len = 8;
    full_keep = 0;
    now = 0;
    beats = 0;
    packets = 0;
    left = 0;
    tvalid_o = 1'b0;
    tdata_o = '0;
    tkeep_o = '0;
    tlast_o = 1'b0;
    tid_o = '0;
    tdest_o = '0;
  end

  function automatic logic [511:0] random_data();
    logic [511:0] data;
    for (int i = 0; i < 16; i++) data[32*i+:32] = $urandom;
    return data;
  endfunction

  always @(posedge clk_i) begin
    tb_item item;
    logic [63:0] keep;
    now++;

    // HANDSHAKE
    if (tvalid_o && tready_i) begin
      item = new();
      item.data = tdata_o;
      item.keep = tkeep_o;
      item.last = tlast_o;
      item.tid = tid_o;
      item.tdest = tdest_o;
      model.accept(Dir, ChStream, item, now);
      beats++;
      if (tlast_o) packets++;
    end

    // the source restarts with its die
    if (!rst_ni) left = 0;

    // NEXT BEAT
    if (!tvalid_o || tready_i || !rst_ni) begin
      if (left == 0 && enable) begin
        left = 1 + $urandom % max_len;
        tid_o <= 8'($urandom);
        tdest_o <= 8'($urandom);
      end
      if (left != 0 && $urandom % 100 < valid_pct) begin
        keep = full_keep ? '1 : {$urandom, $urandom};
        if (keep == '0) keep[0] = 1'b1;
        tvalid_o <= 1'b1;
        tdata_o <= random_data();
        tkeep_o <= keep;
        tlast_o <= (left == 1);
        left = left - 1;
      end else begin
        tvalid_o <= 1'b0;
      end
    end
  end

endmodule
