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

  // RESET
  logic rst_n;

  cb_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned Depth = Cfg.FrontBufDepth;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned FlightWidth = $clog2(Depth + 2);
  localparam int unsigned PtrWidth = $clog2(Depth);
  localparam logic [PtrWidth-1:0] LastPlace = PtrWidth'(Depth - 1);

  // STORAGE
  // A place is written whenever an op leaves C11, whether or not it is kept,
  // so the storage enables do not wait for the conflict. The place at the
  // write pointer is free, or is the head that leaves in the same cycle.
  cb_front_op_t                  c11_op;
  cb_front_op_t                  storage_q    [Depth];
  logic         [  PtrWidth-1:0] write_ptr_q;
  logic         [  PtrWidth-1:0] read_ptr;
  logic         [  PtrWidth-1:0] read_ptr_inc;
  logic         [CountWidth-1:0] count;
  logic                          empty_q;
  logic                          empty_next;
  logic                          pop;
  logic                          full;
  logic                          take;
  logic                          credit_q;  // the last cycle took an op

  assign c11_op = '{op: c11_i.op, idx: c11_i.idx, nidx: c11_i.nidx, key_sel: c11_i.key_sel};

  always_ff @(posedge clk_i) begin
    if (c11_i.valid) begin
      storage_q[write_ptr_q] <= c11_op;
    end
  end

  assign full = count == CountWidth'(Depth);

  // POINTERS
  // Every op from C11 takes a place, and every take frees one, the bypass
  // included. The take comes late from the conflict, so the read pointer and
  // the count are kept without it and the registered take is applied in the
  // next cycle.
  logic [  PtrWidth-1:0] read_base_q;
  logic [CountWidth-1:0] count_base_q;

  assign read_ptr     = credit_q ? ((read_base_q == LastPlace) ? '0 : read_base_q + 1'b1) : read_base_q;
  assign read_ptr_inc = (read_ptr == LastPlace) ? '0 : read_ptr + 1'b1;
  assign count        = count_base_q - CountWidth'(credit_q);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q  <= '0;
      read_base_q  <= '0;
      count_base_q <= '0;
    end else begin
      if (c11_i.valid) write_ptr_q <= (write_ptr_q == LastPlace) ? '0 : write_ptr_q + 1'b1;
      read_base_q  <= read_ptr;
      count_base_q <= count + CountWidth'(c11_i.valid);
    end
  end

  // HEAD REGISTERS AND EMPTY FLAG
  // The head is registered twice, as it stays and as it becomes after a pop,
  // and the pop is registered to choose between them in the next cycle. The
  // pop comes late from the conflict, and in this way it drives a few flops
  // instead of the select of every head bit.
  cb_front_op_t stay_q;  // head when the last cycle did not pop
  cb_front_op_t next_q;  // head when it did
  logic         popped_q;
  cb_front_op_t head_op;

  assign head_op = popped_q ? next_q : stay_q;

  always_ff @(posedge clk_i) begin
    stay_q <= empty_q ? c11_op : head_op;
    next_q <= (count == CountWidth'(1)) ? c11_op : storage_q[read_ptr_inc];
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      popped_q <= 1'b0;
    end else begin
      popped_q <= pop;
    end
  end

  // Empty after this cycle: a bypass took the op or none came, or the last
  // stored op left and none came.
  assign empty_next = empty_q ? (take || !c11_i.valid) :
      (count == CountWidth'(1) && pop && !c11_i.valid);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      empty_q <= 1'b1;
    end else begin
      empty_q <= empty_next;
    end
  end

  // HEAD
  // An empty buffer passes the op from C11 straight to T1, so a hit pays no
  // cycle for the buffer.
  always_comb begin
    if (empty_q) begin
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
  assign pop = take && !empty_q;

  assign empty_o = empty_q;

  // CREDITS
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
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

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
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
  assert property (@(posedge clk_i) disable iff (!rst_n) c11_i.valid && full |-> pop);

  credit_count_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) 32'(credits_q) <= Depth);

  issue_holds_credit_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      issue_valid_i && !credit_o |-> credits_q != '0);

  ops_within_credits_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) 32'(flight_q) <= Depth);

  stored_within_flight_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) 32'(count) <= 32'(flight_q));

  pop_when_empty_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) pop |-> count != '0);

  empty_flag_agrees_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) empty_q == (count == '0));

  head_register_agrees_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) !empty_q |-> head_op == storage_q[read_ptr]);

  count_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) 32'(count) <= Depth);

  pointers_agree_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      (count == '0 || 32'(count) == Depth) |-> write_ptr_q == read_ptr);

  // The credit loop of FrontBufDepth cycles assumes this latency.
  cipher_latency_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      issue_valid_i |-> ##(CipherStages) c11_i.valid);

  head_is_oldest_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) !empty_q |-> head_o.valid);

endmodule
