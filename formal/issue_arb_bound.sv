// Grant bound of the issue arbiter at two-bit weights.
module issue_arb_bound #(
    parameter int unsigned NumReq = 4,
    parameter int unsigned WeightW = 2,
    parameter int unsigned ShareW = 5,
    parameter int unsigned RoundSlots = 16,
    parameter bit CheckSlots = 1'b1,  // else check the grant count alone
    parameter bit RotationLemmas = 1'b0,  // make the grant count inductive
    parameter int unsigned PairBound = 0,  // 1 grants to one other partition, 2 their sum, 3 to 5 the sum in steps
    parameter int unsigned Reach = 0,  // see reach_goals
    localparam int unsigned IdxW = $clog2(NumReq)
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           slot_i,
    input logic [NumReq-1:0]              eligible_i,
    input logic [NumReq-1:0][WeightW-1:0] weight_i,
    input logic                           svc_valid_i,
    input logic [ ShareW-1:0]             share_i,
    input logic [   IdxW-1:0]             watch_i,  // partition of the rotation lemmas
    input logic [   IdxW-1:0]             other_i   // partition counted against it
);

  localparam int unsigned SumW = WeightW + IdxW + 1;
  localparam int unsigned SlotCountW = 11;  // holds the largest bound, 640 slots
  localparam int unsigned ProductW = SlotCountW + ShareW + 1;

  logic                 svc_grant;
  logic                 part_grant_valid;
  logic [ NumReq-1:0]   part_grant;
  logic [   IdxW-1:0]   part_grant_idx;

  cb_issue_arb #(
      .NumReq    (NumReq),
      .WeightW   (WeightW),
      .ShareW    (ShareW),
      .RoundSlots(RoundSlots)
  ) u_arb (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .slot_i            (slot_i),
      .eligible_i        (eligible_i),
      .weight_i          (weight_i),
      .svc_valid_i       (svc_valid_i),
      .share_i           (share_i),
      .svc_grant_o       (svc_grant),
      .part_grant_valid_o(part_grant_valid),
      .part_grant_o      (part_grant),
      .part_grant_idx_o  (part_grant_idx)
  );

  // RESET AND STABLE SETTINGS
  // The harness starts in reset and holds weights and share from then on, since
  // the bound is stated for settings that do not change while a partition waits.
  logic                               first_q = 1'b1;  // formal start only
  logic [NumReq-1:0][WeightW-1:0]     weight_q;
  logic [ ShareW-1:0]                 share_q;
  logic [   IdxW-1:0]                 watch_q;
  logic [   IdxW-1:0]                 other_q;

  always_ff @(posedge clk_i) begin
    first_q  <= 1'b0;
    weight_q <= weight_i;
    share_q  <= share_i;
    watch_q  <= watch_i;
    other_q  <= other_i;
  end

  always_comb begin
    assume (rst_ni == !first_q);
    assume (share_i < ShareW'(RoundSlots));
    if (!first_q) begin
      assume (weight_i == weight_q);
      assume (share_i == share_q);
      assume (watch_i == watch_q);
      assume (other_i == other_q);
    end
  end

  // BOUNDS
  logic [NumReq-1:0][SumW-1:0]        others;  // S of each partition
  logic [NumReq-1:0][ProductW-1:0]    slot_budget;  // (S + 1 + 2 * share) * 16

  always_comb begin
    for (int unsigned p = 0; p < NumReq; p++) begin
      others[p] = '0;
      for (int unsigned q = 0; q < NumReq; q++) begin
        if (q != p) begin
          others[p] += (weight_i[q] == '0) ? SumW'(1) : SumW'(weight_i[q]);
        end
      end
      slot_budget[p] = ProductW'((ProductW'(others[p]) + 1 + 2 * ProductW'(share_i)) * RoundSlots);
    end
  end

  // WAIT COUNTS
  // Slots and grants to others since the partition last became eligible.
  logic [NumReq-1:0][SlotCountW-1:0]  waited_slots_q;
  logic [NumReq-1:0][SumW-1:0]        waited_grants_q;
  logic [NumReq-1:0][SlotCountW-1:0]  waited_service_q;
  logic [NumReq-1:0][SlotCountW-1:0]  waited_rounds_q;
  logic [NumReq-1:0][3:0]             start_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waited_slots_q  <= '0;
      waited_grants_q <= '0;
      waited_service_q <= '0;
      waited_rounds_q  <= '0;
      start_slot_q     <= '0;
    end else begin
      for (int unsigned p = 0; p < NumReq; p++) begin
        if (!eligible_i[p] || part_grant[p]) begin
          waited_slots_q[p]  <= '0;
          waited_grants_q[p] <= '0;
          waited_service_q[p] <= '0;
          waited_rounds_q[p]  <= '0;
          start_slot_q[p]     <= u_arb.round_slot_q + 4'(slot_i);
        end else begin
          if (slot_i) begin
            waited_slots_q[p] <= waited_slots_q[p] + 1'b1;
          end
          if (part_grant_valid) begin
            waited_grants_q[p] <= waited_grants_q[p] + 1'b1;
          end
          if (svc_grant) begin
            waited_service_q[p] <= waited_service_q[p] + 1'b1;
          end
          if (slot_i && (u_arb.round_slot_q == 4'(RoundSlots - 1))) begin
            waited_rounds_q[p] <= waited_rounds_q[p] + 1'b1;
          end
        end
      end
    end
  end

  // PROPERTIES
  // A count w of slots without a grant is within ceil(a / b) slots exactly when
  // w * b < a, which avoids a divider in the check.
  // The grant count is proved alone and then assumed by the slot proof, which
  // adds the service share. The lemmas below tie the wait to the round counter
  // and the service credit so that the slot bound becomes inductive.
  for (genvar p = 0; p < NumReq; p++) begin : g_part
    if (CheckSlots) begin : g_slots
      always_comb begin
        if (rst_ni) begin
          assume (waited_grants_q[p] <= others[p]);
        end
      end

      wait_split_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          waited_slots_q[p] == SlotCountW'(waited_grants_q[p]) + waited_service_q[p]);

      round_position_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          ProductW'(waited_rounds_q[p]) * RoundSlots + u_arb.round_slot_q ==
          ProductW'(start_slot_q[p]) + waited_slots_q[p]);

      service_credit_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          ProductW'(waited_service_q[p]) + u_arb.svc_credit_q <=
          ProductW'(share_i) * (ProductW'(waited_rounds_q[p]) + 1));

      credit_within_share_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni) u_arb.svc_credit_q <= share_i);

      slot_bound_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          ProductW'(waited_slots_q[p]) * ProductW'(RoundSlots - share_i) < slot_budget[p]);
    end else if (!RotationLemmas && PairBound == 0) begin : g_grants
      grant_bound_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          waited_grants_q[p] <= others[p]);
    end
  end

  // ROTATION LEMMAS
  // For one watched partition, the grants to others plus the credit and quanta
  // still ahead of it in the rotation never exceed S, which makes the bound
  // inductive in one step. abc pdr did not close 16 partitions without them.
  if (RotationLemmas) begin : g_rotation
    logic [WeightW-1:0] current_weight;
    logic [   SumW-1:0] ahead;
    logic [     IdxW:0] reach;

    assign current_weight = weight_i[u_arb.current_q];
    assign reach = (watch_i == u_arb.current_q) ? (IdxW + 1)'(NumReq) :
        (IdxW + 1)'(IdxW'(watch_i - u_arb.current_q));

    always_comb begin
      logic [IdxW:0] distance;
      ahead = (watch_i == u_arb.current_q) ? '0 : SumW'(u_arb.credit_q);
      for (int unsigned q = 0; q < NumReq; q++) begin
        distance = (IdxW + 1)'(IdxW'(IdxW'(q) - u_arb.current_q));
        if ((distance != '0) && (distance < reach)) begin
          ahead += (weight_i[q] == '0) ? SumW'(1) : SumW'(weight_i[q]);
        end
      end
    end

    // Immediate checks constrain the same state they read, which the
    // induction needs.
    always_comb begin
      if (rst_ni) begin
        ahead_within_others_a :
        assert ((SumW + 1)'(waited_grants_q[watch_i]) + (SumW + 1)'(ahead) <=
                (SumW + 1)'(others[watch_i]));
        watched_grant_bound_a : assert (waited_grants_q[watch_i] <= others[watch_i]);
        credit_within_quantum_a :
        assert ((current_weight == '0) ? (u_arb.credit_q == '0) :
                                         (u_arb.credit_q < current_weight));
      end
    end
  end

  // GRANTS PER PARTITION
  // While the watched partition waits, each other partition q is granted at
  // most its quantum, because the pointer passes q at most once before it
  // reaches the watched one. The grants to others are the sum of these
  // counts, so their bound S follows without a sum over the rotation.
  logic [NumReq-1:0][SumW-1:0] quantum;
  logic [NumReq-1:0][SumW-1:0] per_part_q;  // grants to q while the watched one waits

  for (genvar q = 0; q < NumReq; q++) begin : g_quantum
    assign quantum[q] = (weight_i[q] == '0) ? SumW'(1) : SumW'(weight_i[q]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      per_part_q <= '0;
    end else begin
      for (int unsigned q = 0; q < NumReq; q++) begin
        if (!eligible_i[watch_i] || part_grant[watch_i]) per_part_q[q] <= '0;
        else if (part_grant[q]) per_part_q[q] <= per_part_q[q] + 1'b1;
      end
    end
  end

  if (PairBound == 1) begin : g_pair
    // The other partition is ahead of the pointer on its way to the watched
    // one, at the pointer, or behind it. Ahead it has no grants yet, and at
    // the pointer its grants and the credit left make at most its quantum.
    logic [IdxW-1:0] other_distance;
    logic [  IdxW:0] reach;
    logic            ahead;
    logic            current;
    logic [SumW-1:0] count;

    assign other_distance = IdxW'(other_i - u_arb.current_q);
    assign reach = (watch_i == u_arb.current_q) ? (IdxW + 1)'(NumReq) :
        (IdxW + 1)'(IdxW'(watch_i - u_arb.current_q));
    assign ahead = other_distance != '0 && (IdxW + 1)'(other_distance) < reach;
    assign current = other_i == u_arb.current_q;
    assign count = per_part_q[other_i];

    always_comb begin
      if (rst_ni) begin
        assume (other_i != watch_i);
        pair_credit_a :
        assert ((weight_i[u_arb.current_q] == '0) ? (u_arb.credit_q == '0) :
                                                    (u_arb.credit_q < weight_i[u_arb.current_q]));
        pair_ahead_a : assert (!ahead || count == '0);
        pair_current_a : assert (!current || count + SumW'(u_arb.credit_q) <= quantum[other_i]);
        pair_bound_a : assert (count <= quantum[other_i]);
      end
    end
  end else if (PairBound == 2) begin : g_pair_sum
    // Every grant while the watched partition waits goes to exactly one other
    // partition, so the counts add up to the wait count. Each count is taken
    // at most its quantum, as PairBound 1 proves for every pair.
    logic [SumW-1:0] counted;

    always_comb begin
      counted = '0;
      for (int unsigned q = 0; q < NumReq; q++) begin
        if (IdxW'(q) != watch_i) counted += per_part_q[q];
      end
    end

    for (genvar q = 0; q < NumReq; q++) begin : g_assumed
      always_comb begin
        if (rst_ni && IdxW'(q) != watch_i) assume (per_part_q[q] <= quantum[q]);
      end
    end

    always_comb begin
      if (rst_ni) begin
        counts_add_up_a : assert (counted == waited_grants_q[watch_i]);
        pair_sum_bound_a : assert (waited_grants_q[watch_i] <= others[watch_i]);
      end
    end
  end else if (PairBound >= 3) begin : g_prefix
    // The sum in steps. prefix_q[k] counts the grants to others numbered k
    // or below while the watched partition waits, so each step adds one
    // partition's count and one quantum. PairBound 3 proves that the steps
    // add up. PairBound 4 assumes them, every count within its quantum, and
    // the bound of step k - 1 for a step k that the solver picks, and proves
    // the bound of step k. PairBound 5 proves that the quanta of the last
    // step are S. From step 0 up this gives the wait count within S.
    logic [NumReq-1:0][SumW-1:0] prefix_q;
    logic [NumReq-1:0][SumW-1:0] own;  // count of each other partition
    logic [NumReq-1:0][SumW-1:0] own_quantum;
    logic [NumReq-1:0][SumW-1:0] budget;  // quanta of the others numbered k or below
    logic [NumReq-1:0]           steps_add_up;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        prefix_q <= '0;
      end else begin
        for (int unsigned k = 0; k < NumReq; k++) begin
          if (!eligible_i[watch_i] || part_grant[watch_i]) prefix_q[k] <= '0;
          else if (part_grant_valid && part_grant_idx <= IdxW'(k)) prefix_q[k] <= prefix_q[k] + 1'b1;
        end
      end
    end

    always_comb begin
      for (int unsigned k = 0; k < NumReq; k++) begin
        own[k] = (IdxW'(k) == watch_i) ? '0 : per_part_q[k];
        own_quantum[k] = (IdxW'(k) == watch_i) ? '0 : quantum[k];
        budget[k] = (k == 0) ? own_quantum[0] : budget[k-1] + own_quantum[k];
        steps_add_up[k] = prefix_q[k] == ((k == 0) ? own[0] : prefix_q[k-1] + own[k]);
      end
    end

    if (PairBound == 3) begin : g_steps
      always_comb begin
        if (rst_ni) begin
          steps_add_up_a : assert (&steps_add_up);
          last_step_a : assert (prefix_q[NumReq-1] == waited_grants_q[watch_i]);
        end
      end
    end else if (PairBound == 5) begin : g_budget
      always_comb begin
        if (rst_ni) budget_is_others_a : assert (budget[NumReq-1] == others[watch_i]);
      end
    end else begin : g_step
      always_comb begin
        if (rst_ni) begin
          assume (&steps_add_up);
          for (int unsigned q = 0; q < NumReq; q++) assume (own[q] <= quantum[q]);
          if (other_i != '0) assume (prefix_q[other_i-1'b1] <= budget[other_i-1'b1]);
          step_bound_a : assert (prefix_q[other_i] <= budget[other_i]);
        end
      end
    end
  end

  one_grant_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ({svc_grant, part_grant} & ({svc_grant, part_grant} - 1'b1)) == '0);

  grant_eligible_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (part_grant & ~eligible_i) == '0);

  grant_index_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !part_grant_valid || (part_grant == (NumReq'(1) << part_grant_idx)));

  grant_in_slot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(svc_grant || part_grant_valid) || slot_i);

  work_conserving_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(slot_i && (|eligible_i || svc_valid_i)) || svc_grant || part_grant_valid);

  // REACHABILITY
  // The watched partition is granted after exactly S grants to others, with S
  // at least two, and waits through a service grant.
  localparam int unsigned Goals = 2;

  logic [Goals-1:0] goal;

  // The pair proof's first goal is the other partition's full quantum.
  if (PairBound == 1) begin : g_pair_goal
    assign goal[0] = part_grant[watch_i] && per_part_q[other_i] == quantum[other_i] &&
        quantum[other_i] >= SumW'(2);
  end else begin : g_bound_goal
    assign goal[0] = part_grant[watch_i] && waited_grants_q[watch_i] == others[watch_i] &&
        others[watch_i] >= SumW'(2);
  end
  assign goal[1] = part_grant[watch_i] && waited_service_q[watch_i] != '0;

  reach_goals #(
      .Goals(Goals),
      .Reach(Reach)
  ) u_reach (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .goal_i(goal)
  );

endmodule
