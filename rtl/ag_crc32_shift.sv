// CRC-32 register advanced or rewound over a fixed run of zero bits.
module ag_crc32_shift #(
    parameter int Shift = 512  // bits, negative rewinds
) (
    input  logic [31:0] state_i,
    output logic [31:0] state_o
);

  localparam logic [31:0] Poly = 32'hEDB88320;

  function automatic logic [31:0] advance(input logic [31:0] state);
    return (state >> 1) ^ (state[0] ? Poly : 32'd0);
  endfunction

  // Poly has bit 31 set, so bit 31 after an advance tells which way it went
  function automatic logic [31:0] rewind(input logic [31:0] state);
    return state[31] ? {state[30:0] ^ Poly[30:0], 1'b1} : {state[30:0], 1'b0};
  endfunction

  // row o of the matrix, one bit per input bit
  function automatic logic [31:0][31:0] row_masks();
    logic [31:0][31:0] rows;
    logic [31:0] column;
    for (int i = 0; i < 32; i++) begin
      column = 32'd1 << i;
      for (int n = 0; n < ((Shift < 0) ? -Shift : Shift); n++) begin
        column = (Shift < 0) ? rewind(column) : advance(column);
      end
      for (int o = 0; o < 32; o++) begin
        rows[o][i] = column[o];
      end
    end
    return rows;
  endfunction

  localparam logic [31:0][31:0] Rows = row_masks();

  for (genvar o = 0; o < 32; o++) begin : g_bit
    assign state_o[o] = ^(state_i & Rows[o]);
  end

endmodule
