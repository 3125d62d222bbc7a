// Round-robin arbiter with a combinational grant.
module cb_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [       N-1:0] req_i,
    input  logic                take_i,
    output logic [       N-1:0] gnt_o,
    output logic [IdxWidth-1:0] gnt_idx_o,
    output logic                valid_o
);

  localparam logic [IdxWidth-1:0] LastIdx = IdxWidth'(N - 1);

  // Requesters at or above the pointer go first.
  logic [IdxWidth-1:0] pointer_q;
  logic [       N-1:0] upper_mask;
  logic [       N-1:0] upper_req;

  // PRIORITY
  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      upper_mask[index] = (IdxWidth'(index) >= pointer_q);
    end
  end

  assign upper_req = req_i & upper_mask;

  // Lowest requester by a balanced tree of two-way picks, so the search is
  // log-deep. A loop that lets each lower requester override the last was
  // mapped as a ripple chain through all N requesters.
  localparam int unsigned Leaves = 2 ** IdxWidth;

  function automatic logic [IdxWidth:0] lowest(logic [N-1:0] bits);
    logic [Leaves-1:0] node_valid;
    logic [Leaves-1:0][IdxWidth-1:0] node_idx;
    node_valid = Leaves'(bits);
    node_idx   = '0;
    for (int unsigned level = 0; level < IdxWidth; level++) begin
      for (int unsigned node = 0; node < (Leaves >> (level + 1)); node++) begin
        node_idx[node] = node_valid[2*node] ? node_idx[2*node] :
            (node_idx[2*node+1] | IdxWidth'(1 << level));
        node_valid[node] = node_valid[2*node] || node_valid[2*node+1];
      end
    end
    return {node_valid[0], node_valid[0] ? node_idx[0] : IdxWidth'(0)};
  endfunction

  logic [IdxWidth:0] upper_pick;
  logic [IdxWidth:0] any_pick;

  // With no request the index is zero
  assign upper_pick = lowest(upper_req);
  assign any_pick = lowest(req_i);
  assign gnt_idx_o = upper_pick[IdxWidth] ? upper_pick[IdxWidth-1:0] : any_pick[IdxWidth-1:0];

  // GRANT
  assign valid_o = any_pick[IdxWidth];

  always_comb begin
    gnt_o = '0;
    gnt_o[gnt_idx_o] = valid_o;
  end

  // POINTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q <= '0;
    end else if (take_i && valid_o) begin
      pointer_q <= (gnt_idx_o == LastIdx) ? '0 : gnt_idx_o + 1'b1;
    end
  end

  // ASSERTIONS
  grant_onehot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o));

  grant_requested_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_i) == '0);

  idle_index_zero_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_o |-> gnt_idx_o == '0);

  grant_when_request_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o == (gnt_o != '0));

  if (N != (2 ** IdxWidth)) begin : g_pointer_range
    pointer_in_range_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pointer_q <= LastIdx);
  end

  taken_goes_last_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_i && valid_o |=> pointer_q == (($past(
      gnt_idx_o
  ) == LastIdx) ? '0 : $past(
      gnt_idx_o
  ) + 1'b1));

endmodule
