// K1 decision of the MSHR commit stage of one slice.
module cb_mshr_decide
  import cb_pkg::*;
#(
    parameter cb_cfg_t Cfg = CbCfgFull,
    localparam int unsigned Entries = Cfg.NumMshr,
    localparam int unsigned Targets = Cfg.MshrTargets,
    localparam int unsigned IdxW = (Entries > 1) ? $clog2(Entries) : 1,
    localparam int unsigned TgtW = (Targets > 1) ? $clog2(Targets) : 1
) (
    input logic clk_i,  // assertions only
    input logic rst_ni,
    // the op at K1 and what K0 sampled for it
    input logic k1_valid_i,
    // Only the op and its lookup outcome are used.
    // verilator lint_off UNUSEDSIGNAL
    input cb_pipe_t k1_i,
    // verilator lint_on UNUSEDSIGNAL
    input gen_t [NumParts-1:0] part_gen_i,
    input logic retry_ahead_i,  // the crossbar has not yet seen this retry
    input pid_t retry_pid_i,
    input logic [Entries-1:0] fill_match_i,
    input logic [Entries-1:0] vic_match_i,
    input logic wb_match_i,
    input wb_id_t wb_match_id_i,
    input logic decl_i,
    input logic line_ok_i,
    input logic same_line_i,  // same line as the op ahead
    // the op ahead, now in D1
    input logic prev_alloc_i,
    input logic [IdxW-1:0] prev_idx_i,
    input logic prev_sae_i,
    input line_addr_t prev_sae_line_i,
    input logic maint_block_i,  // a maintenance op waits on this line
    // Only the action and the lines it claims or touches are used.
    // verilator lint_off UNUSEDSIGNAL
    input cb_pipe_t ahead_i,
    // verilator lint_on UNUSEDSIGNAL
    // entries, writeback buffer and partitions
    input logic [Entries-1:0] valid_i,
    input logic [Entries-1:0] active_i,
    input mshr_kind_e [Entries-1:0] kind_i,
    input logic [Entries-1:0] taken_i,
    input mshr_inst_e [Entries-1:0] inst_i,
    input logic [Entries-1:0] filled_i,
    input logic [Entries-1:0][1:0] resp_i,
    input line_idx_t [Entries-1:0] dline_i,
    input mshr_vic_e [Entries-1:0] vic_i,
    input logic [Entries-1:0][Targets-1:0] tgt_valid_i,
    input logic [Entries-1:0][Targets-1:0] tgt_due_i,
    input cb_mshr_target_t [Entries-1:0][Targets-1:0] tgt_i,
    input logic [MaxWb-1:0] wb_busy_i,
    input logic [NumParts-1:0] quota_ok_i,
    // line placement
    input logic [NumStreams-1:0] rand_avail_i,
    input rand_t [NumStreams-1:0] rand_head_i,
    output cb_alloc_req_t alloc_req_o,
    input logic alloc_ok_i,
    input logic no_cluster_i,
    // decision
    output logic is_request_o,
    output logic stale_o,
    output k_act_e act_o,
    output retry_e retry_cause_o,
    output logic retry_wait_wb_o,
    output logic [IdxW-1:0] retry_wait_idx_o,
    output logic alloc_new_o,
    output mshr_kind_e alloc_kind_o,
    output logic [IdxW-1:0] new_idx_o,
    output logic merge_read_o,
    output logic merge_write_o,
    output logic any_fill_match_o,
    output logic [IdxW-1:0] match_idx_o,
    output logic [TgtW-1:0] next_target_o,
    output logic targets_full_o
);

  // RESET
  logic rst_n;

  cb_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // verilator lint_off UNUSEDSIGNAL
  cb_op_t op;  // request fields, answered elsewhere
  // verilator lint_on UNUSEDSIGNAL
  logic is_request;
  logic stale;
  logic [IdxW-1:0] inst_idx;
  line_idx_t ahead_maint_line;
  logic [Entries-1:0] fill_match;
  logic [Entries-1:0] vic_match;
  logic any_fill_match;
  logic [IdxW-1:0] match_idx;
  logic wb_match_now;
  logic decl_now;
  logic free_entry_any;
  logic [IdxW-1:0] free_idx;
  logic [TgtW-1:0] next_target;
  logic targets_full;
  k_act_e act;
  retry_e retry_cause;
  logic retry_wait_wb;
  logic [IdxW-1:0] retry_wait_idx;
  logic alloc_new;
  mshr_kind_e alloc_kind;
  logic merge_read;
  logic merge_write;
  logic inst_drop;

  assign op = k1_i.op;
  assign is_request = op.kind == OpRead || op.kind == OpWrite || op.kind == OpStash;
  assign stale = is_request && ((op.gen != part_gen_i[op.pid]) ||
                                 (retry_ahead_i && retry_pid_i == op.pid));
  assign inst_idx = IdxW'(op.mshr);
  assign ahead_maint_line = (ahead_i.op.kind == OpMaintAddr) ? ahead_i.hit_line : ahead_i.op.dline;

  // MATCHES
  always_comb begin
    fill_match = fill_match_i & valid_i & active_i;
    if (prev_alloc_i && same_line_i) fill_match[prev_idx_i] = 1'b1;
    vic_match = vic_match_i & valid_i;
    for (int i = 0; i < Entries; i++) begin
      if (vic_i[i] == VicNone || vic_i[i] == VicWait) vic_match[i] = 1'b0;
    end
    any_fill_match = |fill_match;
    // A line has one MSHR in its miss phase, so the match is one-hot and its
    // index is an OR of the matching indices rather than a priority search.
    match_idx = '0;
    for (int i = 0; i < Entries; i++) begin
      match_idx = match_idx | (fill_match[i] ? IdxW'(i) : '0);
    end
    wb_match_now = (wb_match_i && wb_busy_i[wb_match_id_i]) ||
        (prev_sae_i && prev_sae_line_i == op.line);

    // The op ahead may have declared the line this op hit, taken a reserved line,
    // or be moving the line's tag
    decl_now = decl_i || (ahead_i.valid && ahead_i.act == ActAlloc && ahead_i.avictim &&
                             ahead_i.aline == k1_i.hit_line) ||
        (ahead_i.valid && ahead_i.act == ActReloc && ahead_i.op.dline == k1_i.hit_line) ||
        (ahead_i.valid && ahead_i.act == ActMaint && ahead_maint_line == k1_i.hit_line);
  end

  // TARGETS AND FREE ENTRIES
  // A write does not merge while a read's answer waits to leave, so every
  // answer is the line as it was when the fill arrived or the read merged.
  logic [Entries-1:0] read_open;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      read_open[i] = 1'b0;
      for (int t = 0; t < Targets; t++) begin
        if (tgt_due_i[i][t] && !tgt_i[i][t].write) read_open[i] = 1'b1;
      end
    end
  end

  always_comb begin
    free_entry_any = 1'b0;
    free_idx = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (!valid_i[i]) begin
        free_entry_any = 1'b1;
        free_idx = IdxW'(i);
      end
    end
    next_target  = '0;
    targets_full = 1'b1;
    for (int t = Targets - 1; t >= 0; t--) begin
      if (!tgt_valid_i[match_idx][t]) begin
        next_target  = TgtW'(t);
        targets_full = 1'b0;
      end
    end
  end

  // DECISION
  always_comb begin
    act = ActNone;
    retry_cause = RetryNone;
    retry_wait_wb = 1'b0;
    retry_wait_idx = '0;
    alloc_new = 1'b0;
    alloc_kind = KindInstall;
    merge_read = 1'b0;
    merge_write = 1'b0;
    inst_drop = 1'b0;
    alloc_req_o = '0;
    alloc_req_o.pid = op.pid;
    alloc_req_o.draw = rand_head_i[$clog2(NumStreams)'(op.pid)];

    if (!k1_valid_i) begin
      act = ActNone;
    end else if (op.kind == OpInstall) begin
      // Installs never retry; a line that is gone makes the install a drop
      inst_drop = !line_ok_i || taken_i[inst_idx] ||
          (ahead_i.valid && ahead_i.act == ActAlloc && ahead_i.aline == dline_i[inst_idx] &&
           ahead_i.kmshr != mshr_id_t'(inst_idx));
      act = inst_drop ? ActDrop : ActInstall;
    end else if (op.kind == OpReloc) begin
      // A relocation whose line is declared read a stale tag and wrote nothing
      act = (k1_i.hit && k1_i.ins_valid && !decl_now) ? ActReloc : ActDrop;
    end else if (op.kind == OpMaintLine) begin
      // The line is read at D1 after every older write, so nothing here can delay it
      act = ActMaint;
    end else if (op.kind == OpMaintAddr) begin
      // A line with an MSHR or writeback in flight is handled after that entry
      // retires, so the engine sends the op again.
      if (k1_i.hit) begin
        act = decl_now ? ActRetry : ActMaint;
      end else if (wb_match_now || (|vic_match) || any_fill_match) begin
        act = ActRetry;
      end else begin
        act = ActDrop;
      end
    end else if (!is_request) begin
      // Walk-reads end here
      act = ActDrop;
    end else if (stale) begin
      act = ActNone;
    end else if (op.drop) begin
      // The crossbar lost the requester, so the request leaves without an answer
      act = ActNone;
    end else if (op.refuse) begin
      act = ActTagErr;
    end else if (k1_i.hit) begin
      if (decl_now) begin
        act = ActRetry;
        retry_cause = RetryHazard;
      end else if (op.kind != OpRead && wb_match_now) begin
        // A write to a resident line whose copy is on its way to memory (a CLEAN)
        // waits for that B, so two writes of the line are never in flight together.
        act = ActRetry;
        retry_cause = RetryLine;
        retry_wait_wb = 1'b1;
        retry_wait_idx = IdxW'(wb_match_id_i);
      end else if (op.kind == OpRead) begin
        act = ActReadHit;
      end else begin
        act = ActWriteHit;
      end
    end else if (k1_i.tag_uncorr) begin
      // The broken entry may hold this line, dirty, so memory's copy is not answered
      act = ActTagErr;
    end else if (maint_block_i) begin
      // A miss behind a waiting maintenance op would keep its line busy
      act = ActRetry;
      retry_cause = RetryHazard;
    end else if (wb_match_now) begin
      act = ActRetry;
      retry_cause = RetryLine;
      retry_wait_wb = 1'b1;
      retry_wait_idx = IdxW'(wb_match_id_i);
    end else if (|vic_match) begin
      act = ActRetry;
      retry_cause = RetryLine;
      for (int i = Entries - 1; i >= 0; i--) begin
        if (vic_match[i]) retry_wait_idx = IdxW'(i);
      end
    end else if (any_fill_match) begin
      // An install that was dropped leaves its MSHR active until its own write
      // is done, and a write merged after that write had left would be lost.
      if (kind_i[match_idx] != KindInstall || taken_i[match_idx] ||
          inst_i[match_idx] == InstDone ||
          (op.kind != OpRead && read_open[match_idx]) ||
          (resp_i[match_idx] != RespOkay && filled_i[match_idx]) ||
          (ahead_i.valid && ahead_i.act == ActAlloc && ahead_i.aline == dline_i[match_idx] &&
           ahead_i.kmshr != mshr_id_t'(match_idx))) begin
        act = ActRetry;
        retry_cause = RetryLine;
        retry_wait_idx = match_idx;
      end else if (targets_full) begin
        act = ActRetry;
        retry_cause = RetryTargets;
        retry_wait_idx = match_idx;
      end else begin
        act = ActMerge;
        merge_read = op.kind == OpRead;
        merge_write = op.kind != OpRead;
      end
    end else if (!quota_ok_i[op.pid] || !free_entry_any) begin
      act = ActRetry;
      retry_cause = RetryQuota;
    end else if (op.kind == OpWrite) begin
      act = ActMerge;
      alloc_new = 1'b1;
      alloc_kind = KindAround;
    end else begin
      // The line request goes out before the answer is known; a partition with no
      // cluster here gets ok low, so nothing is claimed.
      alloc_req_o.valid = rand_avail_i[$clog2(NumStreams)'(op.pid)];
      if (no_cluster_i) begin
        // No cluster here: reads pass through, stash writes go around
        act = ActReadThru;
        alloc_new = 1'b1;
        alloc_kind = (op.kind == OpRead) ? KindThru : KindAround;
      end else if (!rand_avail_i[$clog2(NumStreams)'(op.pid)]) begin
        act = ActRetry;
        retry_cause = RetryRand;
      end else if (!alloc_ok_i) begin
        act = ActRetry;
        retry_cause = RetryHazard;
      end else begin
        act = ActAlloc;
        alloc_new = 1'b1;
        alloc_kind = KindInstall;
      end
    end
  end

  // OUTPUTS
  assign is_request_o = is_request;
  assign stale_o = stale;
  assign act_o = act;
  assign retry_cause_o = retry_cause;
  assign retry_wait_wb_o = retry_wait_wb;
  assign retry_wait_idx_o = retry_wait_idx;
  assign alloc_new_o = alloc_new;
  assign alloc_kind_o = alloc_kind;
  assign new_idx_o = free_idx;
  assign merge_read_o = merge_read;
  assign merge_write_o = merge_write;
  assign any_fill_match_o = any_fill_match;
  assign match_idx_o = match_idx;
  assign next_target_o = next_target;
  assign targets_full_o = targets_full;

  // ASSERTIONS
  match_onehot_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) k1_valid_i |-> $onehot0(fill_match));

endmodule
