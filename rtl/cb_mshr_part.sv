// Per-partition MSHR quotas, retry blocking and wake-up of one slice.
module cb_mshr_part
  import cb_pkg::*;
#(
    parameter cb_cfg_t Cfg = CbCfgFull,
    localparam int unsigned Entries = Cfg.NumMshr,
    localparam int unsigned IdxW = (Entries > 1) ? $clog2(Entries) : 1
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    input  cb_part_cfg_t [NumParts-1:0] part_cfg_i,        // quota fields only
    // verilator lint_on UNUSEDSIGNAL
    input  logic                        alloc_i,
    input  pid_t                        alloc_pid_i,
    input  logic         [ Entries-1:0] retire_i,
    input  pid_t         [ Entries-1:0] entry_pid_i,
    input  logic         [ Entries-1:0] entry_valid_i,
    input  logic                        retry_i,
    input  pid_t                        retry_pid_i,
    input  retry_e                      retry_cause_i,
    input  logic                        retry_wait_wb_i,
    input  logic         [    IdxW-1:0] retry_wait_idx_i,
    input  logic         [NumParts-1:0] rand_avail_i,
    input  logic         [   MaxWb-1:0] wb_busy_i,
    output logic         [NumParts-1:0] quota_ok_o,
    output logic         [NumParts-1:0] wake_o,
    output logic         [NumParts-1:0] stall_quota_o,
    output logic         [NumParts-1:0] stall_hazard_o,
    output logic         [NumParts-1:0] stall_rand_o
);

  // RESET
  logic rst_n;

  cb_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned CountW = $clog2(Entries + 1);

  logic [NumParts-1:0][CountW-1:0] used_q;
  logic [NumParts-1:0] blocked_q;
  retry_e [NumParts-1:0] cause_q;
  logic [NumParts-1:0] wait_wb_q;  // waits for a writeback entry, else an MSHR
  logic [NumParts-1:0][IdxW-1:0] wait_idx_q;

  // QUOTA
  // Below MSHR_MAX, and below MSHR_MIN or leaving every other partition's
  // unused minimum free. A partition at or above its minimum has none unused,
  // so the second test is that the claims max(used, MSHR_MIN) of all
  // partitions stay under the pool. This needs one sum for all partitions.
  localparam int unsigned ClaimW = CountW + $clog2(NumParts);

  function automatic logic [NumParts-1:0] quota(logic [NumParts-1:0][CountW-1:0] used,
                                                cb_part_cfg_t [NumParts-1:0] cfg,
                                                logic pool_room, logic claim_room);
    logic [NumParts-1:0] ok;

    for (int p = 0; p < NumParts; p++) begin
      logic [CountW-1:0] max_count;
      max_count = (cfg[p].mshr_max == '0) ? CountW'(Entries) : CountW'(cfg[p].mshr_max);
      ok[p] = (used[p] < max_count) && pool_room &&
          ((used[p] < CountW'(cfg[p].mshr_min)) || claim_room);
    end
    return ok;
  endfunction

  // Retirements per partition
  // The counts are registered and taken off the next cycle, so an entry stays
  // in its partition's count for one cycle after it retires. The count sum
  // and the quota flops are then fed by registers only.
  logic [NumParts-1:0][CountW-1:0] retire_count;
  logic [NumParts-1:0][CountW-1:0] retire_count_q;

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      logic [Entries-1:0] retire_part;
      for (int i = 0; i < Entries; i++) begin
        retire_part[i] = retire_i[i] && entry_pid_i[i] == pid_t'(p);
      end
      retire_count[p] = CountW'($countones(retire_part));
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      retire_count_q <= '0;
    end else begin
      retire_count_q <= retire_count;
    end
  end

  // Counts after this cycle, without and with its allocation. An allocation
  // adds one to the used total, and one to the claims if its partition is at
  // or above its minimum, so the pid of the op at K1 stays out of the sums.
  logic [NumParts-1:0][CountW-1:0] used_kept;
  logic [NumParts-1:0][CountW-1:0] used_grown;
  logic [NumParts-1:0] kept_at_min;
  logic [ClaimW-1:0] kept_total;
  logic [ClaimW-1:0] kept_claim;
  logic grow;
  logic claim_grows;

  always_comb begin
    kept_total = '0;
    kept_claim = '0;
    for (int p = 0; p < NumParts; p++) begin
      logic [CountW-1:0] min_count;
      min_count = CountW'(part_cfg_i[p].mshr_min);
      used_kept[p] = used_q[p] - retire_count_q[p];
      used_grown[p] = used_kept[p] + CountW'(alloc_pid_i == pid_t'(p));
      kept_at_min[p] = used_kept[p] >= min_count;
      kept_total = kept_total + ClaimW'(used_kept[p]);
      kept_claim = kept_claim + ClaimW'(kept_at_min[p] ? used_kept[p] : min_count);
    end
    grow = 32'(alloc_pid_i) < NumParts;
    claim_grows = grow && kept_at_min[alloc_pid_i];
  end

  // The quota of the next cycle is computed here for both outcomes of the op at
  // K1, whose partition is known early, and picked by whether it allocated. The
  // K1 decision then reads one flop instead of the sums over all partitions. A
  // new MSHR_MIN or MSHR_MAX is therefore seen one cycle after it arrives.
  logic [NumParts-1:0] quota_kept_q;
  logic [NumParts-1:0] quota_grown_q;
  logic grown_q;  // the op ahead allocated

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      quota_kept_q <= '0;
      quota_grown_q <= '0;
      grown_q <= 1'b0;
    end else begin
      quota_kept_q <= quota(used_kept, part_cfg_i, kept_total < ClaimW'(Entries),
                            kept_claim < ClaimW'(Entries));
      quota_grown_q <= quota(used_grown, part_cfg_i,
                             kept_total < ClaimW'(grow ? Entries - 1 : Entries),
                             kept_claim < ClaimW'(claim_grows ? Entries - 1 : Entries));
      grown_q <= alloc_i;
    end
  end

  assign quota_ok_o = grown_q ? quota_grown_q : quota_kept_q;

  // WAKE-UP
  logic [NumParts-1:0] wait_over;

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      unique case (cause_q[p])
        RetryHazard: wait_over[p] = 1'b1;
        RetryRand: wait_over[p] = rand_avail_i[p];
        RetryQuota: wait_over[p] = quota_ok_o[p];
        default:
        wait_over[p] = wait_wb_q[p] ? !wb_busy_i[WbW'(wait_idx_q[p])] :
            !entry_valid_i[wait_idx_q[p]];
      endcase
    end
  end

  assign wake_o = blocked_q & wait_over;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
      blocked_q <= '0;
      for (int p = 0; p < NumParts; p++) cause_q[p] <= RetryNone;
      wait_wb_q  <= '0;
      wait_idx_q <= '0;
    end else begin
      for (int p = 0; p < NumParts; p++) begin
        used_q[p] <= alloc_i ? used_grown[p] : used_kept[p];
      end
      blocked_q <= blocked_q & ~wake_o;
      if (retry_i) begin
        blocked_q[retry_pid_i] <= 1'b1;
        cause_q[retry_pid_i] <= retry_cause_i;
        wait_wb_q[retry_pid_i] <= retry_wait_wb_i;
        wait_idx_q[retry_pid_i] <= retry_wait_idx_i;
      end
    end
  end

  // STALL CAUSES
  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      stall_quota_o[p] = blocked_q[p] && cause_q[p] == RetryQuota;
      stall_rand_o[p] = blocked_q[p] && cause_q[p] == RetryRand;
      stall_hazard_o[p] = blocked_q[p] && (cause_q[p] == RetryLine || cause_q[p] == RetryHazard ||
                                           cause_q[p] == RetryTargets);
    end
  end

  // ASSERTIONS
  for (genvar p = 0; p < NumParts; p++) begin : gen_part_assert
    used_bound_a :
    assert property (@(posedge clk_i) disable iff (!rst_n) used_q[p] <= CountW'(Entries));

    allocation_allowed_a :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        alloc_i && alloc_pid_i == pid_t'(p) |-> quota_ok_o[p]);
  end

  // The rule as the specification states it, summed over the other partitions
  logic [NumParts-1:0] quota_now;

  always_comb begin
    for (int p = 0; p < NumParts; p++) begin
      int max_count;
      int free_count;
      int others;
      max_count = (part_cfg_i[p].mshr_max == '0) ? Entries : int'(part_cfg_i[p].mshr_max);
      free_count = Entries;
      others = 0;
      for (int q = 0; q < NumParts; q++) begin
        free_count -= int'(used_q[q]);
        if (q != p && used_q[q] < CountW'(part_cfg_i[q].mshr_min)) begin
          others += int'(part_cfg_i[q].mshr_min) - int'(used_q[q]);
        end
      end
      quota_now[p] = int'(used_q[p]) < max_count && free_count > 0 &&
          (used_q[p] < CountW'(part_cfg_i[p].mshr_min) || free_count > others);
    end
  end

  quota_exact_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) $past(
      rst_n
  ) && $stable(
      part_cfg_i
  ) |-> quota_ok_o == quota_now);

  one_partition_blocked_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      retry_i |-> !blocked_q[retry_pid_i] || wake_o[retry_pid_i]);

endmodule
