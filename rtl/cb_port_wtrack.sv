// Write burst tracker of one upstream port, with the B channel.
module cb_port_wtrack #(
    parameter cb_pkg::cb_cfg_t Cfg = cb_pkg::CbCfgFull,
    localparam int unsigned Entries = Cfg.RobEntries,
    localparam int unsigned IdxWidth = $clog2(Entries)
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // a burst starts
    input  logic                                  alloc_i,
    input  logic              [cb_pkg::UpIdW-1:0] alloc_id_i,
    input  logic              [cb_pkg::UpIdW-1:0] stay_id_i,      // alloc_id_i of the next cycle
    input  logic              [cb_pkg::UpIdW-1:0] pop_id_i,       // the same after a pop
    input  logic                                  pop_i,          // the address queue pops
    input  logic                                  alloc_err_i,    // answered SLVERR, never sent
    output logic                                  alloc_ready_o,
    output cb_pkg::rob_tag_t                      alloc_tag_o,
    // a line of a burst is sent, and the last beat of a burst is taken
    input  logic                                  sent_i,
    input  logic                                  closed_i,
    input  cb_pkg::rob_tag_t                      burst_tag_i,
    // line acknowledgements
    input  logic                                  wrack_valid_i,
    input  cb_pkg::cb_wrack_t                     wrack_i,
    // B channel
    output logic                                  b_valid_o,
    output cb_pkg::cb_up_b_t                      b_o,
    input  logic                                  b_ready_i
);

  import cb_pkg::*;

  localparam int unsigned PendingWidth = 9;  // up to 256 lines per burst

  typedef logic [IdxWidth-1:0] index_t;

  // ENTRY POOL
  logic                            release_valid;
  index_t                          release_idx;
  index_t                          alloc_idx;
  logic   [Entries-1:0]            entry_valid;
  logic   [Entries-1:0]            entry_head;
  logic   [Entries-1:0][UpIdW-1:0] entry_id;

  cb_port_order #(
      .Entries(Entries),
      .IdWidth(UpIdW)
  ) u_order (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_i      (alloc_i),
      .alloc_id_i   (alloc_id_i),
      .stay_id_i    (stay_id_i),
      .pop_id_i     (pop_id_i),
      .pop_i        (pop_i),
      .free_o       (alloc_ready_o),
      .alloc_idx_o  (alloc_idx),
      .release_i    (release_valid),
      .release_idx_i(release_idx),
      .valid_o      (entry_valid),
      .head_o       (entry_head),
      .id_o         (entry_id)
  );

  assign alloc_tag_o = RobTagW'(alloc_idx);

  // WORST RESPONSE
  // The kept response is never EXOKAY, so only the new one is ranked.
  function automatic logic [1:0] worse(logic [1:0] kept, logic [1:0] line_resp);
    logic [1:0] line_rank;
    line_rank = (line_resp == RespExOkay) ? RespOkay : line_resp;
    return (kept > line_rank) ? kept : line_rank;
  endfunction

  // BURST STATE
  logic   [Entries-1:0]                   closed_q;
  logic   [Entries-1:0][PendingWidth-1:0] pending_q;
  logic   [Entries-1:0][             1:0] resp_q;
  index_t                                 burst_idx;
  index_t                                 ack_idx;

  assign burst_idx = index_t'(burst_tag_i);
  assign ack_idx   = index_t'(wrack_i.tag);

  logic [Entries-1:0]                   closed_d;
  logic [Entries-1:0][PendingWidth-1:0] pending_d;
  logic [Entries-1:0][             1:0] resp_d;

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      logic is_new;
      logic is_sent;
      logic is_acked;
      logic [PendingWidth-1:0] pending_up;
      logic [PendingWidth-1:0] pending_down;

      is_new           = alloc_i && (alloc_idx == index_t'(entry));
      is_sent          = sent_i && (burst_idx == index_t'(entry));
      is_acked         = wrack_valid_i && (ack_idx == index_t'(entry));

      pending_d[entry] = pending_q[entry];
      pending_up       = pending_q[entry] + 1'b1;
      pending_down     = pending_q[entry] - 1'b1;
      resp_d[entry]    = is_new ? (alloc_err_i ? RespSlvErr : RespOkay) : resp_q[entry];
      closed_d[entry]  = is_new ? 1'b0 : closed_q[entry];

      if (release_valid && (release_idx == index_t'(entry))) closed_d[entry] = 1'b0;
      if (closed_i && (burst_idx == index_t'(entry))) closed_d[entry] = 1'b1;
      // Both counts are formed ahead of the line decode, and a new entry is cleared last.
      if (is_sent && !is_acked) pending_d[entry] = pending_up;
      if (is_acked && !is_sent) pending_d[entry] = pending_down;
      if (is_new) pending_d[entry] = PendingWidth'(is_sent);
      if (is_acked) resp_d[entry] = worse(resp_d[entry], wrack_i.resp);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_q  <= '0;
      pending_q <= '0;
      resp_q    <= '0;
    end else begin
      closed_q  <= closed_d;
      pending_q <= pending_d;
      resp_q    <= resp_d;
    end
  end

  // B CHANNEL
  logic     [Entries-1:0] complete;
  logic     [Entries-1:0] grant;
  index_t                 grant_idx;
  logic                   grant_valid;
  logic                   b_load;
  logic                   b_valid_q;
  cb_up_b_t               b_q;

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      complete[entry] = entry_valid[entry] && entry_head[entry] && closed_q[entry] &&
          (pending_q[entry] == '0);
    end
  end

  cb_rr_arb #(
      .N(Entries)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (complete),
      .take_i   (b_load),
      .gnt_o    (grant),
      .gnt_idx_o(grant_idx),
      .valid_o  (grant_valid)
  );

  assign b_load        = grant_valid && (!b_valid_q || b_ready_i);
  assign release_valid = b_load;
  assign release_idx   = grant_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_q       <= '0;
    end else if (b_load) begin
      b_valid_q <= 1'b1;
      b_q.id    <= entry_id[grant_idx];
      b_q.resp  <= resp_q[grant_idx];
    end else if (b_ready_i) begin
      b_valid_q <= 1'b0;
    end
  end

  assign b_valid_o = b_valid_q;
  assign b_o       = b_q;

  // ASSERTIONS
  ack_to_pending_line_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wrack_valid_i |-> entry_valid[ack_idx] && (pending_q[ack_idx] != '0));

  sent_to_open_burst_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sent_i || closed_i |->
      (entry_valid[burst_idx] || (alloc_i && alloc_idx == burst_idx)) && !closed_q[burst_idx]);

  burst_tag_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sent_i || closed_i |-> 32'(burst_tag_i) < Entries);

  ack_tag_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wrack_valid_i |-> 32'(wrack_i.tag) < Entries);

  pending_no_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sent_i |-> pending_q[burst_idx] != '1);

  grant_one_hot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant));

  b_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_valid_o && !b_ready_i |=> b_valid_o && $stable(
      b_o
  ));

  b_never_exokay_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_o |-> b_o.resp != RespExOkay);

endmodule
