// Grant checkers of every partition on every slice.
module slice_grant_checks
  import cb_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic         [NumParts-1:0]  eligible_i,
    input logic         [NumParts-1:0]  part_grant_i,
    input logic                         part_grant_valid_i,
    input logic         [NumParts-1:0]  queue_issue_i,
    input logic         [NumParts-1:0]  inst_take_i,
    input cb_commit_t                   commit_i,
    input cb_part_cfg_t [NumParts-1:0]  part_cfg_i
);

  for (genvar part = 0; part < NumParts; part++) begin : g_part
    slice_grant_check u_check (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .part_i            (pid_t'(part)),
        .eligible_i        (eligible_i),
        .part_grant_i      (part_grant_i),
        .part_grant_valid_i(part_grant_valid_i),
        .queue_issue_i     (queue_issue_i),
        .inst_take_i       (inst_take_i),
        .commit_i          (commit_i),
        .part_cfg_i        (part_cfg_i)
    );
  end

endmodule

bind cb_xbar_slice slice_grant_checks u_grant_checks (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .eligible_i        (eligible),
    .part_grant_i      (part_grant),
    .part_grant_valid_i(part_grant_valid),
    .queue_issue_i     (queue_issue),
    .inst_take_i       (inst_take_o),
    .commit_i          (commit_i),
    .part_cfg_i        (part_cfg_i)
);
