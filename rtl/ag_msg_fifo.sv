// Small flop FIFO for protocol messages, with flush and a registered head.
module ag_msg_fifo #(
    parameter  int unsigned Width  = 640,
    parameter  int unsigned Depth  = 4,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              flush_i,      // empties the FIFO and ignores push and pop
    input  logic              push_i,
    input  logic [ Width-1:0] push_data_i,
    input  logic              pop_i,
    output logic              valid_o,
    output logic [ Width-1:0] head_o,
    output logic [CountW-1:0] count_o,
    output logic [CountW-1:0] count_next_o
);

  `include "ag_assert.svh"

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [PtrW-1:0] LastPtr = PtrW'(Depth - 1);

  logic [ Width-1:0] mem_q    [Depth];
  logic [  PtrW-1:0] wr_ptr_q;
  logic [  PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_d;
  logic              do_push;
  logic              do_pop;

  assign do_push = push_i && !flush_i;
  assign do_pop  = pop_i && !flush_i;

  always_comb begin
    count_d = count_q;
    if (flush_i) begin
      count_d = '0;
    end else if (do_push && !do_pop) begin
      count_d = count_q + 1'b1;
    end else if (do_pop && !do_push) begin
      count_d = count_q - 1'b1;
    end
  end

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      count_q <= count_d;
      if (flush_i) begin
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
      end else begin
        if (do_push) begin
          wr_ptr_q <= (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + 1'b1;
        end
        if (do_pop) begin
          rd_ptr_q <= (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + 1'b1;
        end
      end
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (do_push) begin
      mem_q[wr_ptr_q] <= push_data_i;
    end
  end

  assign valid_o      = count_q != '0;
  assign head_o       = mem_q[rd_ptr_q];
  assign count_o      = count_q;
  assign count_next_o = count_d;

  // ASSERTIONS
  `AG_ASSERT(NoOverflow, push_i && !flush_i |-> count_q < CountW'(Depth) || pop_i)
  `AG_ASSERT(NoUnderflow, pop_i && !flush_i |-> count_q != '0)
  `AG_ASSERT(CountInRange, count_q <= CountW'(Depth))
  `AG_ASSERT_KNOWN(ControlKnown, {flush_i, push_i, pop_i})

endmodule
