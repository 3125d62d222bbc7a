// Reachability goals of a proof harness, as covers or as refuted assertions.
module reach_goals #(
    parameter int unsigned Goals = 3,
    parameter int unsigned Reach = 0,  // 0 covers, 1 to Checked one goal, Checked + 1 all, above each alone
    parameter logic [31:0] Kept  = '1  // goals checked, bit n for goal n
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [Goals-1:0] goal_i
);

  localparam int unsigned Checked = $countones(Kept[Goals-1:0]);

  // KEPT GOALS
  logic [Checked-1:0] goal;

  always_comb begin
    int unsigned next;
    next = 0;
    goal = '0;
    for (int unsigned index = 0; index < Goals; index++) begin
      if (Kept[index]) begin
        goal[next] = goal_i[index];
        next++;
      end
    end
  end

  // A goal counts once it has held in any cycle of the trace
  logic [Checked-1:0] seen_q;
  logic [Checked-1:0] seen;

  assign seen = seen_q | (rst_ni ? goal : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) seen_q <= '0;
    else seen_q <= seen;
  end

  // The reach tasks assert that a goal, or every goal, is never seen, so
  // their counterexample is the shortest trace to it.
  if (Reach == 0) begin : g_cover
    always_comb begin
      if (rst_ni) begin
        for (int unsigned index = 0; index < Checked; index++) cover (goal[index]);
      end
    end
  end else if (Reach <= Checked) begin : g_reach
    always_comb begin
      if (rst_ni) assert (!goal[Reach-1]);
    end
  end else if (Reach == Checked + 1) begin : g_reach_all
    always_comb begin
      if (rst_ni) assert (seen != '1);
    end
  end else begin : g_reach_each
    // One named assertion per goal, kept beside the proof's own assertions,
    // so that one engine run that solves every output finds the first step of
    // each goal and checks the properties to the same depth.
    for (genvar index = 0; index < Checked; index++) begin : g_goal
      always_comb begin
        if (rst_ni) goal_a : assert (!goal[index]);
      end
    end
  end

endmodule
