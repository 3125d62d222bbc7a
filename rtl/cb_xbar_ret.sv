// Crossbar return path from the slices to the upstream ports.
module cb_xbar_ret
  import cb_pkg::*;
#(
    parameter cb_cfg_t Cfg = CbCfgFull
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // slices
    input  logic          [NumSlices-1:0] rsp_rd_valid_i,
    input  cb_slc_rdrsp_t [NumSlices-1:0] rsp_rd_i,
    output logic          [NumSlices-1:0] rsp_rd_ready_o,
    input  logic          [NumSlices-1:0][NumPorts-1:0] rsp_rd_dest_i,  // may push this cycle
    input  logic          [NumSlices-1:0] rsp_wr_valid_i,
    input  cb_slc_wrack_t [NumSlices-1:0] rsp_wr_i,
    output logic          [NumSlices-1:0] rsp_wr_ready_o,
    input  logic          [NumSlices-1:0][NumPorts-1:0] rsp_wr_dest_i,
    // ports, always accepted
    output logic          [ NumPorts-1:0] rdrsp_valid_o,
    output cb_rdrsp_t     [ NumPorts-1:0] rdrsp_o,
    output logic          [ NumPorts-1:0] wrack_valid_o,
    output cb_wrack_t     [ NumPorts-1:0] wrack_o,
    // read-response checks, per slice
    output logic          [NumSlices-1:0] ecc_corr_o,
    output logic          [NumSlices-1:0] ecc_uncorr_o,
    output cb_err_evt_t   [NumSlices-1:0] err_o
);

  // RESET
  logic rst_n;

  cb_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned RetDepth = Cfg.RetQueueDepth;
  localparam int unsigned PosW = (RetDepth > 1) ? $clog2(RetDepth) : 1;
  localparam int unsigned CountW = $clog2(RetDepth + 1);
  localparam int unsigned RetRows = NumPorts * RetDepth;
  localparam int unsigned RetRowW = $clog2(RetRows);
  localparam logic [PosW-1:0] LastPos = PosW'(RetDepth - 1);
  localparam int unsigned WordW = DataW / WordsPerLine;
  localparam int unsigned WordCodeW = WordW + secded_check_width(WordW);
  localparam int unsigned LineCodeW = WordsPerLine * WordCodeW;

  typedef logic [PosW-1:0] pos_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [RetRowW-1:0] ret_row_t;
  typedef logic [LineCodeW-1:0] line_code_t;

  // Kept in flops beside the RAM, so a lost word never sends a line to
  // another request
  typedef struct packed {
    rob_tag_t   tag;
    logic [1:0] resp;
  } ret_meta_t;

  function automatic pos_t next_pos(pos_t pos);
    return (pos == LastPos) ? '0 : pos + 1'b1;
  endfunction

  function automatic ret_row_t row_of(port_id_t port, pos_t pos);
    return ret_row_t'(port) * ret_row_t'(RetDepth) + ret_row_t'(pos);
  endfunction

  logic      [NumSlices-1:0][ NumPorts-1:0] rd_full;
  logic      [NumSlices-1:0][ NumPorts-1:0] rd_empty;
  logic      [NumSlices-1:0][ NumPorts-1:0] rd_push;
  logic      [NumSlices-1:0][ NumPorts-1:0] rd_pop;
  cb_rdrsp_t [NumSlices-1:0]                rd_out;
  logic      [NumSlices-1:0][ NumPorts-1:0] wr_full;
  logic      [NumSlices-1:0][ NumPorts-1:0] wr_empty;
  logic      [NumSlices-1:0][ NumPorts-1:0] wr_push;
  logic      [NumSlices-1:0][ NumPorts-1:0] wr_pop;
  cb_wrack_t [NumSlices-1:0]                wr_in;
  cb_wrack_t [NumSlices-1:0][ NumPorts-1:0] wr_head;

  // port grants and slice accepts of the read-response matching
  logic      [ NumPorts-1:0][NumSlices-1:0] port_grant;
  logic      [ NumPorts-1:0]                port_taken;
  logic      [NumSlices-1:0][ NumPorts-1:0] slice_accept;
  port_id_t  [NumSlices-1:0]                accept_port;
  logic      [NumSlices-1:0]                accept_any;

  logic                                     out_of_reset_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  // RESPONSE QUEUES PER SLICE
  for (genvar slice = 0; slice < NumSlices; slice++) begin : g_slice
    pos_t     [NumPorts-1:0] head_q;
    pos_t     [NumPorts-1:0] tail_q;
    count_t   [NumPorts-1:0] count_q;
    port_id_t                push_port;

    // Ready says that every queue of the slice has room at the start of the
    // next cycle. The slice registers it and presents a response only after a
    // ready cycle, so a response is always taken and a full queue for any port
    // stalls the slice. This cycle's push is counted into each queue that the
    // slice names from its registers, whether it comes or not, because the
    // push itself is formed from the slice's hold, which must not reach the
    // ready in the same cycle.
    logic     [NumPorts-1:0] rd_room_next;
    logic     [NumPorts-1:0] wr_room_next;

    assign rsp_rd_ready_o[slice] = out_of_reset_q && (&rd_room_next);
    assign rsp_wr_ready_o[slice] = out_of_reset_q && (&wr_room_next);

    assign wr_in[slice].tag = rsp_wr_i[slice].tag;
    assign wr_in[slice].resp = rsp_wr_i[slice].resp;
    assign push_port = rsp_rd_i[slice].port;

    for (genvar port = 0; port < NumPorts; port++) begin : g_port
      count_t wr_count;

      assign rd_push[slice][port] = rsp_rd_valid_i[slice] &&
          (rsp_rd_i[slice].port == port_id_t'(port));
      assign wr_push[slice][port] = rsp_wr_valid_i[slice] &&
          (rsp_wr_i[slice].port == port_id_t'(port));
      assign rd_full[slice][port] = (count_q[port] == count_t'(RetDepth));
      assign rd_empty[slice][port] = (count_q[port] == '0);
      assign rd_room_next[port] = ({1'b0, count_q[port]} +
          (CountW + 1)'(rsp_rd_dest_i[slice][port]) -
          (CountW + 1)'(rd_pop[slice][port])) < (CountW + 1)'(RetDepth);
      assign wr_room_next[port] = ({1'b0, wr_count} + (CountW + 1)'(rsp_wr_dest_i[slice][port]) -
          (CountW + 1)'(wr_pop[slice][port])) < (CountW + 1)'(RetDepth);

      always_ff @(posedge clk_i or negedge rst_n) begin
        if (!rst_n) begin
          head_q[port]  <= '0;
          tail_q[port]  <= '0;
          count_q[port] <= '0;
        end else begin
          if (rd_push[slice][port]) begin
            tail_q[port] <= next_pos(tail_q[port]);
          end
          if (rd_pop[slice][port]) begin
            head_q[port] <= next_pos(head_q[port]);
          end
          count_q[port] <= count_q[port] + count_t'(rd_push[slice][port]) -
              count_t'(rd_pop[slice][port]);
        end
      end

      cb_fifo #(
          .T    (cb_wrack_t),
          .Depth(RetDepth)
      ) u_wr_queue (
          .clk_i  (clk_i),
          .rst_ni (rst_n),
          .push_i (wr_push[slice][port]),
          .data_i (wr_in[slice]),
          .full_o (wr_full[slice][port]),
          .pop_i  (wr_pop[slice][port]),
          .data_o (wr_head[slice][port]),
          .empty_o(wr_empty[slice][port]),
          .count_o(wr_count)
      );
    end

    // READ RESPONSE STORE
    // A queue is written only while not full and read only while not empty, so
    // the written and the read row always differ.
    ret_row_t                  push_row;
    ret_row_t                  pop_row;
    line_code_t                push_code;
    line_code_t                pop_code;
    ret_meta_t   [RetRows-1:0] meta_q;
    ret_meta_t                 pop_meta_q;
    logic                      popped_q;
    port_id_t                  pop_port_q;
    pos_t                      pop_pos_q;
    line_words_t               word_corrected;
    line_words_t               word_uncorrectable;
    logic                      uncorrectable;

    assign push_row = row_of(push_port, tail_q[push_port]);
    assign pop_row  = row_of(accept_port[slice], head_q[accept_port[slice]]);

    for (genvar word = 0; word < WordsPerLine; word++) begin : g_word
      cb_secded_enc #(
          .DataWidth(WordW)
      ) u_enc (
          .data_i(rsp_rd_i[slice].data[word*WordW+:WordW]),
          .code_o(push_code[word*WordCodeW+:WordCodeW])
      );

      cb_secded_dec #(
          .DataWidth(WordW)
      ) u_dec (
          .code_i         (pop_code[word*WordCodeW+:WordCodeW]),
          .data_o         (rd_out[slice].data[word*WordW+:WordW]),
          .corrected_o    (word_corrected[word]),
          .uncorrectable_o(word_uncorrectable[word])
      );
    end

    cb_ram_1r1w #(
        .Depth(RetRows),
        .Width(LineCodeW)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_n),
        .we_i   (|rd_push[slice]),
        .waddr_i(push_row),
        .wdata_i(push_code),
        .re_i   (accept_any[slice]),
        .raddr_i(pop_row),
        .rdata_o(pop_code)
    );

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        popped_q <= 1'b0;
      end else begin
        popped_q <= accept_any[slice];
      end
    end

    always_ff @(posedge clk_i) begin
      if (|rd_push[slice]) begin
        meta_q[push_row] <= '{tag: rsp_rd_i[slice].tag, resp: rsp_rd_i[slice].resp};
      end
      if (accept_any[slice]) begin
        pop_meta_q <= meta_q[pop_row];
        pop_port_q <= accept_port[slice];
        pop_pos_q  <= head_q[accept_port[slice]];
      end
    end

    // A lost word turns OKAY into SLVERR and leaves an error answer as it was.
    assign uncorrectable = |word_uncorrectable;
    assign rd_out[slice].tag = pop_meta_q.tag;
    assign rd_out[slice].resp = (uncorrectable && !pop_meta_q.resp[1]) ? RespSlvErr :
        pop_meta_q.resp;

    assign ecc_corr_o[slice] = popped_q && (|word_corrected);
    assign ecc_uncorr_o[slice] = popped_q && uncorrectable;
    assign err_o[slice] = '{
            valid: popped_q && uncorrectable,
            kind: ErrXbar,
            where: xbar_err_where(XbarResponse, pop_port_q, '0, 5'(pop_pos_q))
        };

    // MATCHING, ACCEPT
    logic [NumPorts-1:0] granted_by;

    for (genvar port = 0; port < NumPorts; port++) begin : g_granted
      assign granted_by[port] = port_grant[port][slice];
    end

    cb_rr_arb #(
        .N(NumPorts)
    ) u_accept_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_n),
        .req_i    (granted_by),
        .take_i   (1'b1),
        .gnt_o    (slice_accept[slice]),
        .gnt_idx_o(accept_port[slice]),
        .valid_o  (accept_any[slice])
    );

    assign rd_pop[slice] = slice_accept[slice];
  end

  // PORT ARBITERS
  for (genvar port = 0; port < NumPorts; port++) begin : g_out
    logic      [NumSlices-1:0] rd_request;
    logic      [NumSlices-1:0] rd_taken;
    logic      [NumSlices-1:0] wr_request;
    logic      [NumSlices-1:0] wr_grant;
    slice_id_t                 wr_slice;
    logic                      wr_any;
    logic                      rd_valid_q;
    logic      [NumSlices-1:0] rd_from_q;
    cb_rdrsp_t                 rd_data;
    logic                      wr_valid_q;
    cb_wrack_t                 wr_q;

    for (genvar slice = 0; slice < NumSlices; slice++) begin : g_request
      assign rd_request[slice]   = !rd_empty[slice][port];
      assign rd_taken[slice]     = slice_accept[slice][port];
      assign wr_request[slice]   = !wr_empty[slice][port];
      assign wr_pop[slice][port] = wr_grant[slice];
    end

    assign port_taken[port] = |rd_taken;

    // The grant pointer moves only when its slice accepts, so ports and slices
    // that stay busy fall into a rotation.
    cb_rr_arb #(
        .N(NumSlices)
    ) u_rd_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_n),
        .req_i    (rd_request),
        .take_i   (port_taken[port]),
        .gnt_o    (port_grant[port]),
        // verilator lint_off PINCONNECTEMPTY
        // The accepting slice is known from its own arbiter.
        .gnt_idx_o(),
        .valid_o  ()
        // verilator lint_on PINCONNECTEMPTY
    );

    cb_rr_arb #(
        .N(NumSlices)
    ) u_wr_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_n),
        .req_i    (wr_request),
        .take_i   (1'b1),
        .gnt_o    (wr_grant),
        .gnt_idx_o(wr_slice),
        .valid_o  (wr_any)
    );

    // OUTPUTS
    // Read data comes from the RAM output register of the slice read last cycle,
    // checked on the way out.
    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        rd_valid_q <= 1'b0;
        rd_from_q  <= '0;
        wr_valid_q <= 1'b0;
      end else begin
        rd_valid_q <= port_taken[port];
        wr_valid_q <= wr_any;
        if (port_taken[port]) begin
          rd_from_q <= rd_taken;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (wr_any) begin
        wr_q <= wr_head[wr_slice][port];
      end
    end

    always_comb begin
      rd_data = '0;
      for (int unsigned slice = 0; slice < NumSlices; slice++) begin
        rd_data |= rd_out[slice] & {$bits(cb_rdrsp_t) {rd_from_q[slice]}};
      end
    end

    assign rdrsp_valid_o[port] = rd_valid_q;
    assign rdrsp_o[port]       = rd_data;
    assign wrack_valid_o[port] = wr_valid_q;
    assign wrack_o[port]       = wr_q;
  end

  // ASSERTIONS
  for (genvar slice = 0; slice < NumSlices; slice++) begin : g_check
    rd_one_push_a :
    assert property (@(posedge clk_i) disable iff (!rst_n) $onehot0(rd_push[slice]));

    wr_one_push_a :
    assert property (@(posedge clk_i) disable iff (!rst_n) $onehot0(wr_push[slice]));

    rd_pop_present_a :
    assert property (@(posedge clk_i) disable iff (!rst_n) (rd_pop[slice] & rd_empty[slice]) == '0);

    rd_push_room_a :
    assert property (@(posedge clk_i) disable iff (!rst_n) (rd_push[slice] & rd_full[slice]) == '0);

    wr_push_room_a :
    assert property (@(posedge clk_i) disable iff (!rst_n) (wr_push[slice] & wr_full[slice]) == '0);

    rd_push_named_a :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        (rd_push[slice] & ~rsp_rd_dest_i[slice]) == '0);

    wr_push_named_a :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        (wr_push[slice] & ~rsp_wr_dest_i[slice]) == '0);

    rd_push_after_ready_a :
    assert property (@(posedge clk_i) disable iff (!rst_n) rsp_rd_valid_i[slice] |-> $past(
        rsp_rd_ready_o[slice]
    ));

    wr_push_after_ready_a :
    assert property (@(posedge clk_i) disable iff (!rst_n) rsp_wr_valid_i[slice] |-> $past(
        rsp_wr_ready_o[slice]
    ));
  end

  for (genvar port = 0; port < NumPorts; port++) begin : g_port_check
    logic [NumSlices-1:0] taken_from;

    for (genvar slice = 0; slice < NumSlices; slice++) begin : g_slice_bit
      assign taken_from[slice] = slice_accept[slice][port];
    end

    rd_one_slice_per_port_a :
    assert property (@(posedge clk_i) disable iff (!rst_n) $onehot0(taken_from));
  end

endmodule
