module ag_tb_coh_sink
  import ag_pkg::*;
  import ag_tb_pkg::*;
#(
  parameter int unsigned Dir = 0,
  parameter int unsigned Chan = ChReq
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   valid_i,
  output logic                   ready_o,
  input  logic [CohPayloadW-1:0] payload_i,
  input  logic                   has_data_i,
  input  logic [511:0]           data_i
);

  int unsigned ready_pct;
  int unsigned messages;
  logic held_valid;
  logic [CohPayloadW+1+512-1:0] held_msg;

  initial begin
    ready_pct = 100;
    messages = 0;
    held_valid = 1'b0;
    held_msg = '0;
    ready_o = 1'b0;
  end

  always @(posedge clk_i) begin
    tb_item item;
    if (!rst_ni) begin
      held_valid = 1'b0;
    end else begin
      if (held_valid && valid_i !== 1'b1)
        tb_error($sformatf("%s %s: valid dropped before ready", dir_name(Dir), chan_name(Chan)));
      else if (held_valid && {payload_i, has_data_i, has_data_i ? data_i : 512'b0} !== held_msg)
        tb_error($sformatf("%s %s: message changed before ready", dir_name(Dir), chan_name(Chan)));
      held_valid = valid_i === 1'b1 && !ready_o;
      held_msg = {payload_i, has_data_i, has_data_i ? data_i : 512'b0};

      if (valid_i === 1'b1 && has_data_i === 1'b0 && data_i !== '0)
        tb_error($sformatf("%s %s: data not zero in a message without data", dir_name(Dir), chan_name(Chan)));

      if (valid_i === 1'b1 && ready_o) begin
        item = new();
        item.payload = payload_i;
        item.has_data = has_data_i;
        item.data = data_i;
        messages++;
        model.deliver(Dir, Chan, item);
      end
    end
    ready_o <= rst_ni && ($urandom % 100 < ready_pct);
  end

endmodule
