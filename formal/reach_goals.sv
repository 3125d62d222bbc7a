// Reachability goals of a proof harness, as covers or as one refuted assertion.
module reach_goals #(
    parameter int unsigned Goals = 3,
    parameter int unsigned Reach = 0  // goal that the reach task refutes, 0 for none
) (
    input logic             rst_ni,
    input logic [Goals-1:0] goal_i
);

  // The reach task asserts that a goal never holds, so its counterexample is
  // the shortest trace to it.
  if (Reach == 0) begin : g_cover
    always_comb begin
      if (rst_ni) begin
        for (int unsigned index = 0; index < Goals; index++) cover (goal_i[index]);
      end
    end
  end else begin : g_reach
    always_comb begin
      if (rst_ni) assert (!goal_i[Reach-1]);
    end
  end

endmodule
