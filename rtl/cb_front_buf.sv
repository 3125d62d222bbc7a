// Front buffer between C11 and T1, with one issue credit per place.
module cb_front_buf
  import cb_pkg::*;
#(
    parameter cb_cfg_t Cfg = CbCfgFull
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     issue_valid_i,  // an op enters C1
    input  cb_pipe_t c11_i,
    output cb_pipe_t head_o,         // the op that T1 may take
    input  logic     stop_i,         // tag-stage conflict
    input  logic     hold_back_i,
    output logic     credit_o,
    output logic     empty_o
);

  localparam int unsigned Depth = Cfg.FrontBufDepth;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned FlightWidth = $clog2(Depth + 2);

  // STORAGE
  cb_front_op_t                  push_op;
  cb_front_op_t                  head_op;
  logic                          push;
  logic                          pop;
  logic                          full;
  logic                          empty;
  logic                          take;
  logic         [CountWidth-1:0] count;

  assign push_op = '{op: c11_i.op, idx: c11_i.idx, nidx: c11_i.nidx, key_sel: c11_i.key_sel};

  cb_fifo #(
      .T    (cb_front_op_t),
      .Depth(Depth)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push),
      .data_i (push_op),
      .full_o (full),
      .pop_i  (pop),
      .data_o (head_op),
      .empty_o(empty),
      .count_o(count)
  );

  // HEAD
  // An empty buffer passes the op from C11 straight to T1, so a hit pays no
  // cycle for the buffer.
  always_comb begin
    if (empty) begin
      head_o = c11_i;
    end else begin
      head_o         = '0;
      head_o.valid   = 1'b1;
      head_o.op      = head_op.op;
      head_o.idx     = head_op.idx;
      head_o.nidx    = head_op.nidx;
      head_o.key_sel = head_op.key_sel;
    end
  end

  assign take = head_o.valid && !hold_back_i && !stop_i;
  assign pop = take && !empty;
  assign push = c11_i.valid && !(take && empty);

  assign empty_o = empty;

  // CREDITS
  logic credit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= 1'b0;
    end else begin
      credit_q <= take;
    end
  end

  assign credit_o = credit_q;

  // The crossbar's count as seen here: it gave up a credit one cycle before
  // the op shows at C1, and sees a returned credit in the cycle credit_o is high.
  logic [ CountWidth-1:0] credits_q;
  logic [FlightWidth-1:0] flight_q;  // ops from C1 to the buffer's last place

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= CountWidth'(Depth);
      flight_q  <= '0;
    end else begin
      credits_q <= credits_q + CountWidth'(credit_o) - CountWidth'(issue_valid_i);
      flight_q  <= flight_q + FlightWidth'(issue_valid_i) - FlightWidth'(take);
    end
  end

  // ASSERTIONS
  if (Depth < 2) begin : g_size_check
    $error("cb_front_buf needs at least two places");
  end

  no_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push && full |-> pop);

  credit_count_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(credits_q) <= Depth);

  issue_holds_credit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_valid_i && !credit_o |-> credits_q != '0);

  ops_within_credits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(flight_q) <= Depth);

  stored_within_flight_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count) <= 32'(flight_q));

  // The credit loop of FrontBufDepth cycles assumes this latency.
  cipher_latency_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_valid_i |-> ##(CipherStages) c11_i.valid);

  head_is_oldest_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !empty |-> head_o.valid);

endmodule
