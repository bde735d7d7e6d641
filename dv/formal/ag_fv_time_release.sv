// Proof harness of ag_time_release: a flagged beat is never shown before its due cycle and is shown in it.
module ag_fv_time_release
  import ag_pkg::*;
#(
    parameter int unsigned Depth = 4
) (
    input logic        clk_i,
    input logic        cold_start_i,
    input logic        held_i,        // the buffer holds a stream message
    input logic        det_i,         // fields of the message a read returns
    input logic [ 4:0] lead_i,        // due time minus the time it arrives, less 4
    input logic        last_i,
    input logic [ 7:0] tid_i,
    input logic        ready_i,
    input logic        step_i,        // the time slave steps the counter
    input logic [31:0] step_time_i
);

  // RESET IN THE FIRST CYCLE
  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  // TIME
  logic [31:0] time_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_q <= '0;
    end else begin
      time_q <= step_i ? step_time_i : time_q + 32'd1;
    end
  end

  // RECEIVE BUFFER
  // A read picked while ready_o is set returns its message RxBufRdLat cycles later.
  logic ready;
  logic [RxBufRdLat-1:0] read_q;
  logic rx_valid;
  stream_msg_t rx_msg;

  assign rx_valid = read_q[RxBufRdLat-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= '0;
    end else begin
      read_q <= {read_q[RxBufRdLat-2:0], ready && held_i};
    end
  end

  always_comb begin
    rx_msg          = '0;
    rx_msg.head.cls = CLS_STREAM;
    rx_msg.det      = det_i;
    rx_msg.due      = time_q + 32'(lead_i) - 32'd4;
    rx_msg.last     = last_i;
    rx_msg.tid      = tid_i;
  end

  // DESIGN
  logic tvalid;
  logic [7:0] tid;

  ag_time_release #(
      .Depth(Depth)
  ) u_release (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cold_start_i   (cold_start_i),
      .time_i         (time_q),
      .det_write_i    (1'b0),
      .held_i         (held_i),
      .ready_o        (ready),
      .first_o        (),
      .rx_valid_i     (rx_valid),
      .rx_msg_i       (rx_msg),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(ready_i),
      .m_axis_tdata_o (),
      .m_axis_tkeep_o (),
      .m_axis_tlast_o (),
      .m_axis_tid_o   (tid),
      .m_axis_tdest_o (),
      .abort_o        (),
      .late_o         ()
  );

  // REFERENCE QUEUE
  // The beats in arrival order with their flag and due time, and whether the head has been shown untaken. A
  // read that reaches an empty queue is the head in its arrival cycle and is kept only if it is not taken.
  localparam int unsigned CountW = $clog2(Depth + 1);

  logic [Depth-1:0] ref_det_q;
  logic [Depth-1:0][31:0] ref_due_q;
  logic [Depth-1:0][7:0] ref_tid_q;
  logic [CountW-1:0] ref_count_q;
  logic ref_held;
  logic ref_any;
  logic ref_pop;
  logic ref_queue_pop;
  logic ref_store;
  logic head_det;
  logic [31:0] head_due;
  logic [7:0] head_tid;
  logic shown_q;
  logic signed [31:0] slack;

  assign ref_held      = (ref_count_q != '0);
  assign ref_any       = ref_held || rx_valid;
  assign head_det      = ref_held ? ref_det_q[0] : rx_msg.det;
  assign head_due      = ref_held ? ref_due_q[0] : rx_msg.due;
  assign head_tid      = ref_held ? ref_tid_q[0] : rx_msg.tid;
  assign ref_pop       = ref_any && tvalid && ready_i;
  assign ref_queue_pop = ref_held && ref_pop;
  assign ref_store     = rx_valid && !(!ref_held && ref_pop);
  assign slack         = $signed(time_q - head_due);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_det_q   <= '0;
      ref_due_q   <= '0;
      ref_tid_q   <= '0;
      ref_count_q <= '0;
      shown_q     <= 1'b0;
    end else begin
      for (int unsigned i = 0; i < Depth; i++) begin
        if (ref_queue_pop && (i + 1 < Depth)) begin
          ref_det_q[i] <= ref_det_q[i+1];
          ref_due_q[i] <= ref_due_q[i+1];
          ref_tid_q[i] <= ref_tid_q[i+1];
        end
        if (ref_store && (32'(ref_count_q) - 32'(ref_queue_pop) == i)) begin
          ref_det_q[i] <= rx_msg.det;
          ref_due_q[i] <= rx_msg.due;
          ref_tid_q[i] <= rx_msg.tid;
        end
      end
      ref_count_q <= ref_count_q + CountW'(ref_store) - CountW'(ref_queue_pop);
      shown_q     <= ref_any && tvalid && !ready_i;
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      // the buffer keeps to the room it was given
      assert (32'(ref_count_q) <= Depth);
      if (ref_any) assert (tid == head_tid);

      // never before the due cycle, unless a step moved the time back under a beat already shown
      if (tvalid && ref_any && head_det && !shown_q) assert (!slack[31]);

      // shown in its due cycle, and at once when it reaches the port late
      if (ref_any && head_det && !slack[31]) assert (tvalid);
    end
  end

endmodule
