// One-port RAM wrapper, ASAP7 macros at 128 words and flops below 4,096 bits.
module ag_ram_1p #(
    parameter int unsigned Depth = 128,
    parameter int unsigned Width = 512
) (
    input  logic                     clk_i,
    input  logic                     en_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

  `include "ag_assert.svh"

  localparam int unsigned MacroDepth = 128;
  localparam int unsigned MacroW = 64;
  localparam int unsigned FlopLimit = 4096;

  if (Depth == MacroDepth && Width % MacroW == 0) begin : g_macro
    localparam int unsigned NumMacros = Width / MacroW;

    for (genvar m = 0; m < NumMacros; m++) begin : g_bank
      fakeram7_128x64 u_ram (
          .clk    (clk_i),
          .ce_in  (en_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i[m*MacroW+:MacroW]),
          .rd_out (rdata_o[m*MacroW+:MacroW])
      );
    end

  end else if (Depth * Width <= FlopLimit) begin : g_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (en_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (en_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_unsupported
    $error("ag_ram_1p has no mapping for this size");
  end

  // ASSERTIONS
  // the wrapper has no reset, so the checks run from time zero
  `AG_ASSERT(ControlKnown, !$isunknown(en_i), clk_i, 1'b1)
  `AG_ASSERT(AddrKnown, en_i |-> !$isunknown({we_i, addr_i}), clk_i, 1'b1)

endmodule
