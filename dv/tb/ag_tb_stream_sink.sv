module ag_tb_stream_sink
  import ag_pkg::*;
  import ag_tb_pkg::*;
#(
  parameter int unsigned Dir = 0
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic         tvalid_i,
  output logic         tready_o,
  input  logic [511:0] tdata_i,
  input  logic [63:0]  tkeep_i,
  input  logic         tlast_i,
  input  logic [7:0]   tid_i,
  input  logic [7:0]   tdest_i
);

  int unsigned ready_pct;
  int unsigned beats;
  int unsigned aborts;
  logic held_valid;
  logic [512+64+1+8+8-1:0] held_beat;   // data, keep, last, id, dest

  initial begin
    ready_pct = 100;
    beats = 0;
    aborts = 0;
    held_valid = 1'b0;
    held_beat = '0;
    tready_o = 1'b0;
  end

  bit trace;
  initial trace = $test$plusargs("axis_trace");

  always @(posedge clk_i) begin
    tb_item item;
    if (trace && tvalid_i === 1'b1)
      $display("%0.3fns: %s m_axis valid ready=%0b last=%0b tid=%02h keep=%016h data[511:448]=%016h data[63:0]=%016h",
               $realtime, dir_name(Dir), tready_o, tlast_i, tid_i, tkeep_i, tdata_i[511:448], tdata_i[63:0]);
    if (!rst_ni) begin
      held_valid = 1'b0;
    end else begin
      // a beat offered stays until taken
      if (held_valid && tvalid_i !== 1'b1) begin
        tb_error($sformatf("%s m_axis: TVALID dropped before TREADY", dir_name(Dir)));
      end else if (held_valid) begin
        if ({tkeep_i, tlast_i, tid_i, tdest_i} !== held_beat[80:0])
          tb_error($sformatf("%s m_axis: TKEEP, TLAST, TID or TDEST changed before TREADY (%021h to %021h)",
                             dir_name(Dir), held_beat[80:0], {tkeep_i, tlast_i, tid_i, tdest_i}));
        for (int i = 0; i < 64; i++)
          if (tkeep_i[i] && tdata_i[8*i+:8] !== held_beat[81+8*i+:8]) begin
            tb_error($sformatf("%s m_axis: TDATA byte %0d changed before TREADY", dir_name(Dir), i));
            break;
          end
      end
      held_valid = tvalid_i === 1'b1 && !tready_o;
      held_beat = {tdata_i, tkeep_i, tlast_i, tid_i, tdest_i};

      if (tvalid_i === 1'b1 && tready_o) begin
        item = new();
        item.data = tdata_i;
        item.keep = tkeep_i;
        item.last = tlast_i;
        item.tid = tid_i;
        item.tdest = tdest_i;
        if (tlast_i && tkeep_i == '0) aborts++;
        else beats++;
        model.deliver(Dir, ChStream, item);
      end
    end
    tready_o <= rst_ni && ($urandom % 100 < ready_pct);
  end

endmodule
