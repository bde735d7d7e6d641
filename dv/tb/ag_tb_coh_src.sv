module ag_tb_coh_src
  import ag_pkg::*;
  import ag_tb_pkg::*;
#(
  parameter int unsigned Dir = 0,
  parameter int unsigned Chan = ChReq
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  output logic                   valid_o,
  input  logic                   ready_i,
  output logic [CohPayloadW-1:0] payload_o,
  output logic                   has_data_o,
  output logic [511:0]           data_o
);

  bit enable;
  int unsigned valid_pct;
  int unsigned data_pct;      // chance of a five-slot message

  longint unsigned now;
  int unsigned messages;

  initial begin
    enable = 0;
    valid_pct = 100;
    data_pct = 50;
    now = 0;
    messages = 0;
    valid_o = 1'b0;
    payload_o = '0;
    has_data_o = 1'b0;
    data_o = '0;
  end

  always @(posedge clk_i) begin
    tb_item item;
    logic [511:0] data;
    now++;

    if (valid_o && ready_i) begin
      item = new();
      item.payload = payload_o;
      item.has_data = has_data_o;
      item.data = data_o;
      model.accept(Dir, Chan, item, now);
      messages++;
    end

    if (!valid_o || ready_i || !rst_ni) begin
      if (enable && $urandom % 100 < valid_pct) begin
        for (int i = 0; i < 16; i++) data[32*i+:32] = $urandom;
        valid_o <= 1'b1;
        payload_o <= CohPayloadW'({$urandom, $urandom, $urandom, $urandom});
        has_data_o <= ($urandom % 100 < data_pct);
        data_o <= data;
      end else begin
        valid_o <= 1'b0;
      end
    end
  end

endmodule
