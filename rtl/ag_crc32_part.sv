// Linear part of CRC-32 over one byte field of a fixed-length message.
module ag_crc32_part #(
    parameter int unsigned RangeBytes = 124,  // length of the checked message
    parameter int unsigned FirstByte  = 0,    // message position of data_i byte 0
    parameter int unsigned Bytes      = 64
) (
    input  logic [8*Bytes-1:0] data_i,
    output logic [       31:0] part_o
);

  localparam int unsigned Bits = 8 * Bytes;
  localparam logic [31:0] Poly = 32'hEDB88320;

  // The CRC register advances as (state >> 1) ^ (state[0] ? Poly : 0) per bit. Message bit p therefore
  // adds that advance applied (8*RangeBytes - p) times to the single bit 1, which is Poly for the last bit.
  function automatic logic [31:0][Bits-1:0] column_masks();
    logic [31:0][Bits-1:0] masks;
    logic [31:0] column;
    for (int o = 0; o < 32; o++) begin
      masks[o] = '0;
    end
    column = Poly;
    for (int p = 8 * RangeBytes - 1; p >= int'(8 * FirstByte); p--) begin
      if (p < int'(8 * (FirstByte + Bytes))) begin
        for (int o = 0; o < 32; o++) begin
          masks[o][p-int'(8*FirstByte)] = column[o];
        end
      end
      column = (column >> 1) ^ (column[0] ? Poly : 32'd0);
    end
    return masks;
  endfunction

  localparam logic [31:0][Bits-1:0] Masks = column_masks();

  for (genvar o = 0; o < 32; o++) begin : g_bit
    assign part_o[o] = ^(data_i & Masks[o]);
  end

endmodule
