// Register-file wrapper with one read and one write port.
module ag_ram_1r1w #(
    parameter int unsigned Depth = 128,
    parameter int unsigned Width = 640
) (
    input  logic                     clk_i,
    input  logic                     wr_en_i,
    input  logic [$clog2(Depth)-1:0] wr_addr_i,
    input  logic [        Width-1:0] wr_data_i,
    input  logic                     rd_en_i,
    input  logic [$clog2(Depth)-1:0] rd_addr_i,
    output logic [        Width-1:0] rd_data_o
);

  `include "ag_assert.svh"

  localparam int unsigned MacroDepth = 128;
  localparam int unsigned MacroW = 64;
  localparam int unsigned FlopLimit = 4096;

  if (Depth % MacroDepth == 0 && Width % MacroW == 0) begin : g_macro
    localparam int unsigned NumRows = Depth / MacroDepth;
    localparam int unsigned NumCols = Width / MacroW;
    localparam int unsigned RowW = (NumRows > 1) ? $clog2(NumRows) : 1;
    localparam int unsigned MacroAw = $clog2(MacroDepth);

    logic [NumRows-1:0][Width-1:0] macro_data;
    logic [   RowW-1:0]            wr_row;
    logic [   RowW-1:0]            rd_row;
    logic [   RowW-1:0]            rd_row_q;
    logic [  Width-1:0]            hold_q;
    logic                          fresh_q;

    if (NumRows > 1) begin : g_rows
      assign wr_row = wr_addr_i[MacroAw+:RowW];
      assign rd_row = rd_addr_i[MacroAw+:RowW];
    end else begin : g_one_row
      assign wr_row = '0;
      assign rd_row = '0;
    end

    for (genvar r = 0; r < NumRows; r++) begin : g_row
      for (genvar m = 0; m < NumCols; m++) begin : g_bank
        fakeregfile_128x64 u_rf (
            .rclk     (clk_i),
            .ren_in   (rd_en_i && rd_row == RowW'(r)),
            .raddr_in (rd_addr_i[MacroAw-1:0]),
            .rdata_out(macro_data[r][m*MacroW+:MacroW]),
            .wclk     (clk_i),
            .wen_in   (wr_en_i && wr_row == RowW'(r)),
            .waddr_in (wr_addr_i[MacroAw-1:0]),
            .wdata_in (wr_data_i[m*MacroW+:MacroW]),
            .wmask_in ({MacroW{1'b1}})
        );
      end
    end

    // Hold the last read here because the macro output is only defined the cycle after a read.
    always_ff @(posedge clk_i) begin
      fresh_q <= rd_en_i;
      if (rd_en_i) begin
        rd_row_q <= rd_row;
      end
      if (fresh_q) begin
        hold_q <= macro_data[rd_row_q];
      end
    end

    assign rd_data_o = fresh_q ? macro_data[rd_row_q] : hold_q;

  end else if (Depth * Width <= FlopLimit) begin : g_flops
    logic [Width-1:0] mem_q     [Depth];
    logic [Width-1:0] rd_data_q;

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= wr_data_i;
      end
      if (rd_en_i) begin
        rd_data_q <= mem_q[rd_addr_i];
      end
    end

    assign rd_data_o = rd_data_q;

  end else begin : g_unsupported
    $error("ag_ram_1r1w has no mapping for this size");
  end

  // ASSERTIONS
  // the wrapper has no reset, so the checks run from time zero
  `AG_ASSERT(ControlKnown, !$isunknown({wr_en_i, rd_en_i}), clk_i, 1'b1)
  `AG_ASSERT(WrAddrKnown, wr_en_i |-> !$isunknown(wr_addr_i), clk_i, 1'b1)
  `AG_ASSERT(RdAddrKnown, rd_en_i |-> !$isunknown(rd_addr_i), clk_i, 1'b1)
  `AG_ASSERT(NoSameAddress, !(wr_en_i && rd_en_i && wr_addr_i == rd_addr_i), clk_i, 1'b1)

endmodule
