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
    input  logic          [NumSlices-1:0] rsp_wr_valid_i,
    input  cb_slc_wrack_t [NumSlices-1:0] rsp_wr_i,
    output logic          [NumSlices-1:0] rsp_wr_ready_o,
    // ports, always accepted
    output logic          [ NumPorts-1:0] rdrsp_valid_o,
    output cb_rdrsp_t     [ NumPorts-1:0] rdrsp_o,
    output logic          [ NumPorts-1:0] wrack_valid_o,
    output cb_wrack_t     [ NumPorts-1:0] wrack_o
);

  // QUEUES PER SLICE AND PORT
  logic      [NumSlices-1:0][NumPorts-1:0] rd_full;
  logic      [NumSlices-1:0][NumPorts-1:0] rd_empty;
  logic      [NumSlices-1:0][NumPorts-1:0] rd_push;
  logic      [NumSlices-1:0][NumPorts-1:0] rd_pop;
  cb_rdrsp_t [NumSlices-1:0]               rd_in;
  cb_rdrsp_t [NumSlices-1:0][NumPorts-1:0] rd_head;
  logic      [NumSlices-1:0][NumPorts-1:0] wr_full;
  logic      [NumSlices-1:0][NumPorts-1:0] wr_empty;
  logic      [NumSlices-1:0][NumPorts-1:0] wr_push;
  logic      [NumSlices-1:0][NumPorts-1:0] wr_pop;
  cb_wrack_t [NumSlices-1:0]               wr_in;
  cb_wrack_t [NumSlices-1:0][NumPorts-1:0] wr_head;

  logic                                    out_of_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  for (genvar slice = 0; slice < NumSlices; slice++) begin : g_slice
    // Ready comes from registered state alone, because the slice holds its
    // pipeline on it and picks the response it presents by whether the
    // pipeline moves. A full queue for any port therefore stalls the slice.
    assign rsp_rd_ready_o[slice] = out_of_reset_q && !(|rd_full[slice]);
    assign rsp_wr_ready_o[slice] = out_of_reset_q && !(|wr_full[slice]);

    assign rd_in[slice].tag = rsp_rd_i[slice].tag;
    assign rd_in[slice].resp = rsp_rd_i[slice].resp;
    assign rd_in[slice].data = rsp_rd_i[slice].data;
    assign wr_in[slice].tag = rsp_wr_i[slice].tag;
    assign wr_in[slice].resp = rsp_wr_i[slice].resp;

    for (genvar port = 0; port < NumPorts; port++) begin : g_port
      assign rd_push[slice][port] = rsp_rd_valid_i[slice] && rsp_rd_ready_o[slice] &&
          (rsp_rd_i[slice].port == port_id_t'(port));
      assign wr_push[slice][port] = rsp_wr_valid_i[slice] && rsp_wr_ready_o[slice] &&
          (rsp_wr_i[slice].port == port_id_t'(port));

      cb_fifo #(
          .T    (cb_rdrsp_t),
          .Depth(Cfg.RetQueueDepth)
      ) u_rd_queue (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .push_i (rd_push[slice][port]),
          .data_i (rd_in[slice]),
          .full_o (rd_full[slice][port]),
          .pop_i  (rd_pop[slice][port]),
          .data_o (rd_head[slice][port]),
          .empty_o(rd_empty[slice][port]),
          // verilator lint_off PINCONNECTEMPTY
          // The fill level is not needed, full and empty suffice.
          .count_o()
          // verilator lint_on PINCONNECTEMPTY
      );

      cb_fifo #(
          .T    (cb_wrack_t),
          .Depth(Cfg.RetQueueDepth)
      ) u_wr_queue (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .push_i (wr_push[slice][port]),
          .data_i (wr_in[slice]),
          .full_o (wr_full[slice][port]),
          .pop_i  (wr_pop[slice][port]),
          .data_o (wr_head[slice][port]),
          .empty_o(wr_empty[slice][port]),
          // verilator lint_off PINCONNECTEMPTY
          // The fill level is not needed, full and empty suffice.
          .count_o()
          // verilator lint_on PINCONNECTEMPTY
      );
    end
  end

  // PORT ARBITERS
  for (genvar port = 0; port < NumPorts; port++) begin : g_out
    logic      [NumSlices-1:0] rd_request;
    logic      [NumSlices-1:0] rd_grant;
    slice_id_t                 rd_slice;
    logic                      rd_any;
    logic      [NumSlices-1:0] wr_request;
    logic      [NumSlices-1:0] wr_grant;
    slice_id_t                 wr_slice;
    logic                      wr_any;
    logic                      rd_valid_q;
    cb_rdrsp_t                 rd_q;
    logic                      wr_valid_q;
    cb_wrack_t                 wr_q;

    for (genvar slice = 0; slice < NumSlices; slice++) begin : g_request
      assign rd_request[slice]   = !rd_empty[slice][port];
      assign wr_request[slice]   = !wr_empty[slice][port];
      assign rd_pop[slice][port] = rd_grant[slice];
      assign wr_pop[slice][port] = wr_grant[slice];
    end

    cb_rr_arb #(
        .N(NumSlices)
    ) u_rd_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (rd_request),
        .take_i   (1'b1),
        .gnt_o    (rd_grant),
        .gnt_idx_o(rd_slice),
        .valid_o  (rd_any)
    );

    cb_rr_arb #(
        .N(NumSlices)
    ) u_wr_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (wr_request),
        .take_i   (1'b1),
        .gnt_o    (wr_grant),
        .gnt_idx_o(wr_slice),
        .valid_o  (wr_any)
    );

    // OUTPUT REGISTERS
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_valid_q <= 1'b0;
        wr_valid_q <= 1'b0;
      end else begin
        rd_valid_q <= rd_any;
        wr_valid_q <= wr_any;
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_any) begin
        rd_q <= rd_head[rd_slice][port];
      end
      if (wr_any) begin
        wr_q <= wr_head[wr_slice][port];
      end
    end

    assign rdrsp_valid_o[port] = rd_valid_q;
    assign rdrsp_o[port]       = rd_q;
    assign wrack_valid_o[port] = wr_valid_q;
    assign wrack_o[port]       = wr_q;
  end

  // ASSERTIONS
  for (genvar slice = 0; slice < NumSlices; slice++) begin : g_check
    rd_one_push_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rd_push[slice]));

    wr_one_push_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(wr_push[slice]));
  end

endmodule
