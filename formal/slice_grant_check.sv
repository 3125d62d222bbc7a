// Eligibility, grant and grant bound of one partition at a slice.
module slice_grant_check
  import cb_pkg::*;
#(
    parameter int unsigned SumW = 13,  // holds S for any weights
    parameter bit CheckBound = 1'b1
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input pid_t                         part_i,
    input logic         [NumParts-1:0]  eligible_i,
    input logic         [NumParts-1:0]  part_grant_i,
    input logic                         part_grant_valid_i,
    input logic         [NumParts-1:0]  queue_issue_i,
    input logic         [NumParts-1:0]  inst_take_i,
    // verilator lint_off UNUSEDSIGNAL
    // The retry cause is not needed.
    input cb_commit_t                   commit_i,
    // verilator lint_on UNUSEDSIGNAL
    input cb_part_cfg_t [NumParts-1:0]  part_cfg_i
);

  logic            eligible;
  logic            granted;
  logic            retried;
  logic [SumW-1:0] others;  // S of the partition
  logic            kept_q;
  logic [SumW-1:0] waited_grants_q;

  assign eligible = eligible_i[part_i];
  assign granted  = part_grant_i[part_i];
  assign retried  = commit_i.valid && commit_i.retry && (commit_i.pid == part_i);

  always_comb begin
    others = '0;
    for (int unsigned part = 0; part < NumParts; part++) begin
      if (pid_t'(part) != part_i) begin
        others += (part_cfg_i[part].weight == '0) ? SumW'(1) : SumW'(part_cfg_i[part].weight);
      end
    end
  end

  // WAIT COUNT
  // Grants to others since the partition became eligible, restarted by its
  // own grant or retry.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_q          <= 1'b0;
      waited_grants_q <= '0;
    end else begin
      kept_q <= eligible && !granted && !retried;
      if (!eligible || granted || retried) begin
        waited_grants_q <= '0;
      end else if (part_grant_valid_i) begin
        waited_grants_q <= waited_grants_q + 1'b1;
      end
    end
  end

  // PROPERTIES
  stays_eligible_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !kept_q || eligible);

  grant_takes_work_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !granted || inst_take_i[part_i] || queue_issue_i[part_i]);

  if (CheckBound) begin : g_bound
    grant_bound_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) waited_grants_q <= others);
  end

endmodule
