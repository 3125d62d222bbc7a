// Deficit round-robin issue arbiter with a reserved share of slots for service ops.
module cb_issue_arb #(
    parameter int unsigned NumReq = 16,
    parameter int unsigned WeightW = 8,
    parameter int unsigned ShareW = 5,
    parameter int unsigned RoundSlots = 16,
    localparam int unsigned IdxW = (NumReq > 1) ? $clog2(NumReq) : 1,
    localparam int unsigned RoundW = (RoundSlots > 1) ? $clog2(RoundSlots) : 1
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           slot_i,              // an op can be issued this cycle
    input  logic [NumReq-1:0]              eligible_i,
    input  logic [NumReq-1:0][WeightW-1:0] weight_i,
    input  logic                           svc_valid_i,
    input  logic [ShareW-1:0]              share_i,             // slots per round
    output logic                           svc_grant_o,
    output logic                           part_grant_valid_o,
    output logic [NumReq-1:0]              part_grant_o,
    output logic [  IdxW-1:0]              part_grant_idx_o
);

  // GRANT BOUND
  // Let W(q) be the quantum of partition q (WEIGHT, 0 served as 1) and S the sum
  // of W(q) over every partition q other than p. Once p is eligible and stays so,
  // the pointer reaches p after visiting each other partition at most once, so at
  // most S partition grants go to others before p is granted. Service ops take at
  // most `share` slots in every aligned round of RoundSlots slots, and N
  // consecutive slots meet at most N/RoundSlots + 2 rounds, so for share < 16
  // p is granted within
  //   ceil((S + 1 + 2 * share) * RoundSlots / (RoundSlots - share))
  // issue slots (cycles with slot_i high). With all sixteen weights at 255 and
  // share 2 this is ceil((3825 + 5) * 16 / 14) = 4,378 slots. With weights
  // 8, 4, 2, 2 and the other twelve at 0, a weight-2 partition has S = 26 and is
  // granted within 36 slots. A share of 16 gives service every slot it asks for,
  // so no bound holds while service is busy.

  localparam logic [IdxW-1:0] LastIdx = IdxW'(NumReq - 1);
  localparam logic [RoundW-1:0] LastSlot = RoundW'(RoundSlots - 1);
  localparam logic [ShareW-1:0] MaxShare = ShareW'(RoundSlots);

  logic [   IdxW-1:0] current_q;
  logic [WeightW-1:0] credit_q;
  logic [ RoundW-1:0] round_slot_q;
  logic [ ShareW-1:0] svc_credit_q;

  logic               any_eligible;
  logic               stay;
  logic [ NumReq-1:0] upper_eligible;
  logic [   IdxW-1:0] upper_idx;
  logic [   IdxW-1:0] any_idx;
  logic [   IdxW-1:0] next_idx;
  logic [WeightW-1:0] next_quantum;
  logic               svc_grant;
  logic               part_grant;
  logic [ ShareW-1:0] share_clipped;

  // SERVICE SHARE
  // An unused reserved slot goes to the partitions, and service may take any
  // slot that no partition wants.
  assign any_eligible = |eligible_i;
  assign svc_grant    = slot_i && svc_valid_i && ((svc_credit_q != '0) || !any_eligible);
  assign part_grant   = slot_i && !svc_grant && any_eligible;

  assign share_clipped = (share_i > MaxShare) ? MaxShare : share_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_slot_q <= '0;
      svc_credit_q <= '0;
    end else if (slot_i) begin
      round_slot_q <= (round_slot_q == LastSlot) ? '0 : round_slot_q + 1'b1;
      if (round_slot_q == LastSlot) begin
        svc_credit_q <= share_clipped;
      end else if (svc_grant && (svc_credit_q != '0)) begin
        svc_credit_q <= svc_credit_q - 1'b1;
      end
    end
  end

  // ROTATING PICK
  // The partition after the current one goes first, and the current one last.
  always_comb begin
    for (int unsigned index = 0; index < NumReq; index++) begin
      upper_eligible[index] = eligible_i[index] && (IdxW'(index) > current_q);
    end
  end

  always_comb begin
    upper_idx = '0;
    any_idx   = '0;
    for (int index = NumReq - 1; index >= 0; index--) begin
      if (upper_eligible[index]) upper_idx = IdxW'(index);
      if (eligible_i[index]) any_idx = IdxW'(index);
    end
  end

  assign next_idx     = (|upper_eligible) ? upper_idx : any_idx;
  assign next_quantum = (weight_i[next_idx] == '0) ? WeightW'(1) : weight_i[next_idx];
  assign stay         = eligible_i[current_q] && (credit_q != '0);

  // DEFICIT
  // Ops cost one unit each, and a partition that runs dry loses what is left of
  // its quantum.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_q <= LastIdx;
      credit_q  <= '0;
    end else if (part_grant) begin
      if (stay) begin
        credit_q <= credit_q - 1'b1;
      end else begin
        current_q <= next_idx;
        credit_q  <= next_quantum - 1'b1;
      end
    end
  end

  // GRANT
  assign svc_grant_o        = svc_grant;
  assign part_grant_valid_o = part_grant;
  assign part_grant_idx_o   = stay ? current_q : next_idx;

  always_comb begin
    part_grant_o = '0;
    part_grant_o[part_grant_idx_o] = part_grant;
  end

  // ASSERTIONS
  // Grants to others while a partition stays eligible, for the bound check.
  // A weight change restarts the count, since the bound follows the weights.
  localparam int unsigned SumW = WeightW + IdxW + 1;

  logic [NumReq-1:0][   SumW-1:0] waited_q;
  logic [NumReq-1:0][WeightW-1:0] weight_q;
  logic [  SumW-1:0]              quantum_sum;
  logic [NumReq-1:0][   SumW-1:0] quantum;

  always_comb begin
    quantum_sum = '0;
    for (int unsigned index = 0; index < NumReq; index++) begin
      quantum[index] = (weight_i[index] == '0) ? SumW'(1) : SumW'(weight_i[index]);
      quantum_sum += quantum[index];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waited_q <= '0;
      weight_q <= '0;
    end else begin
      weight_q <= weight_i;
      for (int unsigned index = 0; index < NumReq; index++) begin
        if (!eligible_i[index] || part_grant_o[index] || (weight_i != weight_q)) begin
          waited_q[index] <= '0;
        end else if (part_grant) begin
          waited_q[index] <= waited_q[index] + 1'b1;
        end
      end
    end
  end

  for (genvar index = 0; index < NumReq; index++) begin : g_bound
    grant_bound_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        waited_q[index] <= quantum_sum - quantum[index]);
  end

  one_grant_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({svc_grant_o, part_grant_o}));

  grant_eligible_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (part_grant_o & ~eligible_i) == '0);

  grant_in_slot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (svc_grant_o || part_grant_valid_o) |-> slot_i);

  work_conserving_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_i && (any_eligible || svc_valid_i) |-> svc_grant_o || part_grant_valid_o);

  svc_credit_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) svc_credit_q <= MaxShare);

  if (NumReq != (2 ** IdxW)) begin : g_current_range
    current_in_range_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) current_q <= LastIdx);
  end


endmodule
