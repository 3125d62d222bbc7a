// Line ownership, request placement and answers of the MSHR file.
module mshr_lines_check
  import cb_pkg::*;
#(
    parameter  int unsigned Entries = 2,
    parameter  int unsigned Targets = 2,
    localparam int unsigned IdxW    = (Entries > 1) ? $clog2(Entries) : 1,
    localparam int unsigned TgtW    = (Targets > 1) ? $clog2(Targets) : 1
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic       [Entries-1:0]            valid_q,
    input logic       [Entries-1:0]            active_q,
    input line_addr_t [Entries-1:0]            line_q,
    input logic       [Entries-1:0]            retire,
    input logic       [Entries-1:0][Targets-1:0] tgt_valid_q,
    input logic       [Entries-1:0][Targets-1:0] tgt_due_q,
    input logic                                commit_k1,
    input logic                                is_request,
    input logic                                stale,
    input logic                                hit,
    input k_act_e                              act,
    input logic                                alloc_new,
    input logic       [   IdxW-1:0]            new_idx,
    input logic       [   IdxW-1:0]            match_idx,
    input logic       [   TgtW-1:0]            next_target,
    input logic                                rd_clear,
    input logic       [   IdxW-1:0]            rd_clear_idx,
    input logic       [   TgtW-1:0]            rd_clear_tgt,
    input logic                                wr_clear,
    input logic       [   IdxW-1:0]            wr_clear_idx,
    input logic       [   TgtW-1:0]            wr_clear_tgt
);

  // TARGET HISTORY
  // A slot counts as due once its due bit was seen, and as answered once the
  // response merge took it. Both are forgotten when a new request fills it.
  logic [Entries-1:0][Targets-1:0] been_due_q;
  logic [Entries-1:0][Targets-1:0] answered_q;
  logic [Entries-1:0][Targets-1:0] filled_now;
  logic                            merged;
  logic                            missed;

  assign merged = commit_k1 && (act == ActMerge) && !alloc_new;
  // A miss beside an uncorrectable tag is refused at K and takes no MSHR
  assign missed = commit_k1 && is_request && !stale && !hit && (act != ActRetry) &&
                  (act != ActTagErr);

  always_comb begin
    filled_now = '0;
    if (commit_k1 && alloc_new) filled_now[new_idx][0] = 1'b1;
    if (merged) filled_now[match_idx][next_target] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      been_due_q <= '0;
      answered_q <= '0;
    end else begin
      for (int unsigned i = 0; i < Entries; i++) begin
        for (int unsigned t = 0; t < Targets; t++) begin
          if (!tgt_valid_q[i][t]) begin
            been_due_q[i][t] <= 1'b0;
          end else if (tgt_due_q[i][t]) begin
            been_due_q[i][t] <= 1'b1;
          end
          if (filled_now[i][t]) begin
            answered_q[i][t] <= 1'b0;
          end else if ((rd_clear && (rd_clear_idx == IdxW'(i)) && (rd_clear_tgt == TgtW'(t))) ||
                       (wr_clear && (wr_clear_idx == IdxW'(i)) && (wr_clear_tgt == TgtW'(t)))) begin
            answered_q[i][t] <= 1'b1;
          end
        end
      end
    end
  end

  // OWNERSHIP AND ANSWERS
  for (genvar i = 0; i < Entries; i++) begin : g_entry
    for (genvar j = i + 1; j < Entries; j++) begin : g_other
      one_owner_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(valid_q[i] && active_q[i] && valid_q[j] && active_q[j] && (line_q[i] == line_q[j])));
    end

    for (genvar t = 0; t < Targets; t++) begin : g_target
      due_before_retire_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(retire[i] && tgt_valid_q[i][t]) || been_due_q[i][t]);

      sent_before_retire_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(retire[i] && tgt_valid_q[i][t]) || answered_q[i][t]);
    end
  end

  // PLACEMENT
  missed_request_placed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !missed || alloc_new || merged);

  new_entry_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(commit_k1 && alloc_new) || !valid_q[new_idx]);

  merge_slot_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !merged || !tgt_valid_q[match_idx][next_target]);

  read_answer_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !rd_clear || (tgt_valid_q[rd_clear_idx][rd_clear_tgt] &&
                    !answered_q[rd_clear_idx][rd_clear_tgt]));

  write_answer_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !wr_clear || (tgt_valid_q[wr_clear_idx][wr_clear_tgt] &&
                    !answered_q[wr_clear_idx][wr_clear_tgt]));

endmodule
