// Reachability goals of a proof harness, as covers or as refuted assertions.
module reach_goals #(
    parameter int unsigned Goals = 3,
    parameter int unsigned Reach = 0  // 0 covers, 1 to Goals one goal, Goals + 1 all, above each alone
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [Goals-1:0] goal_i
);

  // A goal counts once it has held in any cycle of the trace
  logic [Goals-1:0] seen_q;
  logic [Goals-1:0] seen;

  assign seen = seen_q | (rst_ni ? goal_i : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) seen_q <= '0;
    else seen_q <= seen;
  end

  // The reach tasks assert that a goal, or every goal, is never seen, so
  // their counterexample is the shortest trace to it.
  if (Reach == 0) begin : g_cover
    always_comb begin
      if (rst_ni) begin
        for (int unsigned index = 0; index < Goals; index++) cover (goal_i[index]);
      end
    end
  end else if (Reach <= Goals) begin : g_reach
    always_comb begin
      if (rst_ni) assert (!goal_i[Reach-1]);
    end
  end else if (Reach == Goals + 1) begin : g_reach_all
    always_comb begin
      if (rst_ni) assert (seen != '1);
    end
  end else begin : g_reach_each
    // One named assertion per goal, kept beside the proof's own assertions,
    // so that one engine run that solves every output finds the first step of
    // each goal and checks the properties to the same depth.
    for (genvar index = 0; index < Goals; index++) begin : g_goal
      always_comb begin
        if (rst_ni) goal_a : assert (!goal_i[index]);
      end
    end
  end

endmodule
