// Commit stage, MSHR file, writeback buffer and response merge of one slice.
module cb_mshr
  import cb_pkg::*;
#(
    parameter cb_cfg_t Cfg = CbCfgFull
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // pipeline
    input  cb_pipe_t                        t3_i,
    input  logic                            hold_back_i,
    output logic                            rsp_hold_o,
    output cb_pipe_t                        k_o,
    // crossbar
    input  gen_t           [  NumParts-1:0] part_gen_i,
    input  cb_part_cfg_t   [  NumParts-1:0] part_cfg_i,
    output cb_commit_t                      commit_o,
    output logic           [  NumParts-1:0] wake_o,
    output cb_inst_offer_t [  NumParts-1:0] inst_offer_o,
    input  logic           [  NumParts-1:0] inst_take_i,
    output cb_wd_rd_t                       wd_rd_o,
    // maintenance
    output logic                            wb_free_any_o,
    output wb_id_t                          wb_free_id_o,
    input  logic                            maint_wb_take_i,  // a maintenance op took wb_free_id_o
    output logic                            maint_wb_idle_o,
    output logic           [   MaxMshr-1:0] mshr_valid_o,
    input  line_t                           wd_rd_data_i,
    // randomness and placement
    input  logic           [NumStreams-1:0] rand_avail_i,
    input  rand_t          [NumStreams-1:0] rand_head_i,
    output logic                            part_pop_o,
    output pid_t                            part_pop_pid_o,
    output cb_alloc_req_t                   alloc_req_o,
    input  cb_alloc_rsp_t                   alloc_rsp_i,
    // data unit
    input  logic                            decl_hit_i,
    input  logic                            line_ok_i,
    input  cb_victim_t                      victim_i,
    output logic                            fill_fail_o,
    output mshr_id_t                        fill_fail_mshr_o,
    input  logic                            rd_pending_i,
    input  logic                            wr_pending_i,
    input  logic                            d_rd_valid_i,
    input  cb_slc_rdrsp_t                   d_rd_i,
    input  logic                            d_wr_valid_i,
    input  cb_slc_wrack_t                   d_wr_i,
    // responses
    output logic                            rsp_rd_valid_o,
    output cb_slc_rdrsp_t                   rsp_rd_o,
    input  logic                            rsp_rd_ready_i,
    output logic                            rsp_wr_valid_o,
    output cb_slc_wrack_t                   rsp_wr_o,
    input  logic                            rsp_wr_ready_i,
    // memory
    output cb_mem_rd_t                      mem_rd_o,
    input  logic                            mem_rd_ready_i,
    output cb_mem_wr_t                      mem_wr_o,
    input  logic                            mem_wr_ready_i,
    input  cb_mem_rret_t                    mem_rret_i,
    input  cb_mem_bret_t                    mem_bret_i,
    input  logic           [  NumParts-1:0] rd_token_ok_i,
    input  logic           [  NumParts-1:0] wr_token_ok_i,
    output logic           [  NumParts-1:0] rd_wait_o,
    output logic           [  NumParts-1:0] wr_wait_o,
    // statistics
    output logic                            hit_o,
    output pid_t                            hit_pid_o,
    output logic                            miss_o,
    output pid_t                            miss_pid_o,
    output logic                            wback_o,
    output pid_t                            wback_pid_o,
    output logic           [  NumParts-1:0] stall_quota_o,
    output logic           [  NumParts-1:0] stall_hazard_o,
    output logic           [  NumParts-1:0] stall_rand_o,
    output logic                            mem_err_o,
    output cb_err_evt_t                     err_o
);

  localparam int unsigned Entries = Cfg.NumMshr;
  localparam int unsigned Targets = Cfg.MshrTargets;
  localparam int unsigned IdxW = (Entries > 1) ? $clog2(Entries) : 1;
  localparam int unsigned TgtW = (Targets > 1) ? $clog2(Targets) : 1;

  typedef enum logic [1:0] {
    KindInstall = 2'd0,  // read or stash miss that installs
    KindAround  = 2'd1,  // write-around, acknowledged with memory's B
    KindThru    = 2'd2   // read-through for a partition with no cluster here
  } kind_e;

  typedef enum logic [1:0] {
    InstWait   = 2'd0,
    InstIssued = 2'd1,
    InstDone   = 2'd2
  } inst_e;

  typedef enum logic [1:0] {
    VicNone  = 2'd0,
    VicWait  = 2'd1,  // data and address come from the data unit
    VicSend  = 2'd2,
    VicWaitB = 2'd3
  } vic_e;

  // ENTRY STATE
  logic [Entries-1:0] valid_q;
  pid_t [Entries-1:0] pid_q;
  line_addr_t [Entries-1:0] line_q;
  kind_e [Entries-1:0] kind_q;
  logic [Entries-1:0] active_q;  // lookups of line_q meet this entry
  logic [Entries-1:0] taken_q;  // a later miss took the reserved line
  logic [Entries-1:0] fetch_need_q;
  logic [Entries-1:0] fetch_wait_q;
  logic [Entries-1:0] filled_q;
  logic [Entries-1:0][1:0] resp_q;  // answer code of read targets
  inst_e [Entries-1:0] inst_q;
  strb_t [Entries-1:0] mask_q;
  line_idx_t [Entries-1:0] dline_q;
  logic [Entries-1:0] tie_q;
  logic [Entries-1:0] wr_need_q;
  logic [Entries-1:0] wr_wait_q;
  logic [Entries-1:0][1:0] wr_resp_q;  // answer code of write targets
  vic_e [Entries-1:0] vic_q;
  line_addr_t [Entries-1:0] vic_line_q;
  logic [Entries-1:0] vic_poison_q;
  logic [Entries-1:0] give_back_q;  // a failed fill still holds its data line
  logic [Entries-1:0][Targets-1:0] tgt_valid_q;
  cb_mshr_target_t [Entries-1:0][Targets-1:0] tgt_q;
  logic [Entries-1:0][Targets-1:0] tgt_due_q;

  // PARTITION STATE

  // WRITEBACK BUFFER
  logic wb_free_any;
  wb_id_t wb_free_id;
  logic wb_reserve;
  wb_id_t wb_reserve_id;
  logic wb_resolve;
  logic wb_match;
  wb_id_t wb_match_id;
  logic [MaxWb-1:0] wb_busy;
  logic wb_wr_valid;
  cb_mem_wr_t wb_wr;
  logic wb_wr_take;
  logic wb_poison;
  logic wb_wr_maint;
  // verilator lint_off UNUSEDSIGNAL
  line_addr_t wb_poison_line;  // low bits go to the error log
  line_addr_t wb_b_line;
  // verilator lint_on UNUSEDSIGNAL

  // K0: CAPTURE, ADDRESS MATCH, WRITE-DATA READ
  // K1 decides on state sampled at K0, corrected for the one op ahead of it
  // (now in D1), whose allocation or SAE entry the K0 match could not see.
  logic advance;
  cb_pipe_t k1_q;
  logic k1_valid_q;
  logic [Entries-1:0] k1_fill_match_q;
  logic [Entries-1:0] k1_vic_match_q;
  logic k1_wb_match_q;
  wb_id_t k1_wb_match_id_q;
  logic k1_decl_q;
  logic k1_line_ok_q;
  logic k1_same_line_q;  // same line as the op ahead
  logic k1_fresh_q;  // write data arrives this cycle
  line_t k1_wdata_q;
  logic prev_alloc_q;  // the op ahead allocated prev_idx_q for its line
  logic [IdxW-1:0] prev_idx_q;
  logic prev_sae_q;  // the op ahead sent an SAE victim to the writeback buffer
  line_addr_t prev_sae_line_q;

  logic [Entries-1:0] k0_fill_match;
  logic [Entries-1:0] k0_vic_match;

  assign advance = !hold_back_i;

  for (genvar i = 0; i < Entries; i++) begin : gen_k0_match
    assign k0_fill_match[i] = valid_q[i] && active_q[i] && (line_q[i] == t3_i.op.line);
    assign k0_vic_match[i] = valid_q[i] && (vic_q[i] == VicSend || vic_q[i] == VicWaitB) &&
        (vic_line_q[i] == t3_i.op.line);
  end

  always_comb begin
    wd_rd_o = '0;
    wd_rd_o.valid = t3_i.valid && (t3_i.op.kind == OpWrite || t3_i.op.kind == OpStash);
    wd_rd_o.port = t3_i.op.port;
    wd_rd_o.slot = t3_i.op.wslot;
  end

  // K1 DECISION
  // verilator lint_off UNUSEDSIGNAL
  cb_op_t op;  // the old tag location is not used here
  // verilator lint_on UNUSEDSIGNAL
  logic k1_valid;
  logic is_request;
  logic stale;
  logic full_line;
  line_t wdata;
  logic [Entries-1:0] fill_match;
  logic [Entries-1:0] vic_match;
  logic any_fill_match;
  logic [IdxW-1:0] match_idx;
  logic wb_match_now;
  logic decl_now;
  logic [NumParts-1:0] quota_ok;
  logic free_entry_any;
  logic [IdxW-1:0] free_idx;
  logic [TgtW-1:0] next_target;
  logic targets_full;

  k_act_e act;
  retry_e retry_cause;
  logic retry_wait_wb;
  logic [IdxW-1:0] retry_wait_idx;
  logic alloc_new;
  kind_e alloc_kind;
  logic merge_read;
  logic merge_write;
  logic inst_drop;
  logic [IdxW-1:0] inst_idx;
  logic ack_now;
  logic is_maint;
  line_idx_t ahead_maint_line;

  assign op = k1_q.op;
  assign k1_valid = k1_valid_q;
  assign is_request = op.kind == OpRead || op.kind == OpWrite || op.kind == OpStash;
  assign stale = is_request && (op.gen != part_gen_i[op.pid]);
  assign full_line = &op.mask;
  assign wdata = k1_fresh_q ? wd_rd_data_i : k1_wdata_q;
  assign inst_idx = IdxW'(op.mshr);
  assign is_maint = op.kind == OpMaintAddr || op.kind == OpMaintLine;
  assign ahead_maint_line = (k_o.op.kind == OpMaintAddr) ? k_o.hit_line : k_o.op.dline;

  always_comb begin
    fill_match = k1_fill_match_q & valid_q & active_q;
    if (prev_alloc_q && k1_same_line_q) fill_match[prev_idx_q] = 1'b1;
    vic_match = k1_vic_match_q & valid_q;
    for (int i = 0; i < Entries; i++) begin
      if (vic_q[i] == VicNone || vic_q[i] == VicWait) vic_match[i] = 1'b0;
    end
    any_fill_match = |fill_match;
    match_idx = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (fill_match[i]) match_idx = IdxW'(i);
    end
    wb_match_now = (k1_wb_match_q && wb_busy[k1_wb_match_id_q]) ||
        (prev_sae_q && prev_sae_line_q == op.line);

    // The op ahead may have declared the line this op hit, taken a reserved line,
    // or be moving the line's tag
    decl_now = k1_decl_q || (k_o.valid && k_o.act == ActAlloc && k_o.avictim &&
                             k_o.aline == k1_q.hit_line) ||
        (k_o.valid && k_o.act == ActReloc && k_o.op.dline == k1_q.hit_line) ||
        (k_o.valid && k_o.act == ActMaint && ahead_maint_line == k1_q.hit_line);
  end

  // A write does not merge while a read's answer waits to leave, so every
  // answer is the line as it was when the fill arrived or the read merged.
  logic [Entries-1:0] read_open;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      read_open[i] = 1'b0;
      for (int t = 0; t < Targets; t++) begin
        if (tgt_due_q[i][t] && !tgt_q[i][t].write) read_open[i] = 1'b1;
      end
    end
  end

  always_comb begin
    free_entry_any = 1'b0;
    free_idx = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (!valid_q[i]) begin
        free_entry_any = 1'b1;
        free_idx = IdxW'(i);
      end
    end
    next_target  = '0;
    targets_full = 1'b1;
    for (int t = Targets - 1; t >= 0; t--) begin
      if (!tgt_valid_q[match_idx][t]) begin
        next_target  = TgtW'(t);
        targets_full = 1'b0;
      end
    end
  end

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
    ack_now = 1'b0;
    alloc_req_o = '0;
    alloc_req_o.pid = op.pid;
    alloc_req_o.draw = rand_head_i[$clog2(NumStreams)'(op.pid)];

    if (!k1_valid) begin
      act = ActNone;
    end else if (op.kind == OpInstall) begin
      // Installs never retry; a line that is gone makes the install a drop
      inst_drop = !k1_line_ok_q || taken_q[inst_idx] ||
          (k_o.valid && k_o.act == ActAlloc && k_o.aline == dline_q[inst_idx] &&
           k_o.kmshr != mshr_id_t'(inst_idx));
      act = inst_drop ? ActDrop : ActInstall;
    end else if (op.kind == OpReloc) begin
      // A relocation whose line is declared read a stale tag and wrote nothing
      act = (k1_q.hit && k1_q.ins_valid && !decl_now) ? ActReloc : ActDrop;
    end else if (op.kind == OpMaintLine) begin
      // The line is read at D1 after every older write, so nothing here can delay it
      act = ActMaint;
    end else if (op.kind == OpMaintAddr) begin
      // A line with an MSHR or writeback in flight is handled after that entry
      // retires, so the engine sends the op again.
      if (k1_q.hit) begin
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
    end else if (k1_q.hit) begin
      if (decl_now) begin
        act = ActRetry;
        retry_cause = RetryHazard;
      end else if (op.kind != OpRead && wb_match_now) begin
        // A write to a resident line whose copy is on its way to memory (a CLEAN)
        // waits for that B, so two writes of the line are never in flight together.
        act = ActRetry;
        retry_cause = RetryLine;
        retry_wait_wb = 1'b1;
        retry_wait_idx = IdxW'(k1_wb_match_id_q);
      end else if (op.kind == OpRead) begin
        act = ActReadHit;
      end else begin
        act = ActWriteHit;
        ack_now = full_line;
      end
    end else if (k1_q.tag_uncorr) begin
      // The broken entry may hold this line, dirty, so memory's copy is not answered
      act = ActTagErr;
    end else if (wb_match_now) begin
      act = ActRetry;
      retry_cause = RetryLine;
      retry_wait_wb = 1'b1;
      retry_wait_idx = IdxW'(k1_wb_match_id_q);
    end else if (|vic_match) begin
      act = ActRetry;
      retry_cause = RetryLine;
      for (int i = Entries - 1; i >= 0; i--) begin
        if (vic_match[i]) retry_wait_idx = IdxW'(i);
      end
    end else if (any_fill_match) begin
      if (kind_q[match_idx] != KindInstall || taken_q[match_idx] ||
          (op.kind != OpRead && read_open[match_idx]) ||
          (resp_q[match_idx] != RespOkay && filled_q[match_idx]) ||
          (k_o.valid && k_o.act == ActAlloc && k_o.aline == dline_q[match_idx] &&
           k_o.kmshr != mshr_id_t'(match_idx))) begin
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
    end else if (!quota_ok[op.pid] || !free_entry_any) begin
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
      if (alloc_rsp_i.no_cluster) begin
        // No cluster here: reads pass through, stash writes go around
        act = ActReadThru;
        alloc_new = 1'b1;
        alloc_kind = (op.kind == OpRead) ? KindThru : KindAround;
      end else if (!rand_avail_i[$clog2(NumStreams)'(op.pid)]) begin
        act = ActRetry;
        retry_cause = RetryRand;
      end else if (!alloc_rsp_i.ok) begin
        act = ActRetry;
        retry_cause = RetryHazard;
      end else begin
        act = ActAlloc;
        alloc_new = 1'b1;
        alloc_kind = KindInstall;
      end
    end
  end

  // K1 COMMIT
  logic commit_k1;  // K1 leaves this cycle with a decision that changes state
  logic [IdxW-1:0] new_idx;

  assign commit_k1 = advance && k1_valid;
  assign new_idx   = free_idx;

  always_comb begin
    commit_o = '0;
    commit_o.valid = commit_k1 && is_request && !stale;
    commit_o.pid = op.pid;
    commit_o.retry = act == ActRetry;
    commit_o.cause = retry_cause;
  end

  assign part_pop_o = commit_k1 && act == ActAlloc;
  assign part_pop_pid_o = op.pid;

  // K REGISTER (D1 input)
  logic k_valid_q;
  k_act_e k_act_q;
  cb_pipe_t k_payload_q;
  line_t d1_line;  // an install's line, read from the buffers at K1
  logic k1_wbuf_read;
  logic k1_write;
  logic [IdxW-1:0] k1_buf_idx;
  logic [Entries-1:0] line_busy;
  logic ans_req;
  logic [IdxW-1:0] ans_idx;
  logic ans_gnt;
  logic [IdxW-1:0] ans_stage_idx;
  line_t ans_line;
  logic mw_gnt;
  line_t mw_line;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      k_valid_q <= 1'b0;
      k_act_q   <= ActNone;
    end else if (advance) begin
      k_valid_q <= k1_valid && act != ActNone;
      k_act_q   <= act;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      k_payload_q <= k1_q;
      k_payload_q.retry <= retry_cause;
      k_payload_q.kmshr <= alloc_new ? mshr_id_t'(new_idx) :
          (op.kind == OpInstall ? mshr_id_t'(inst_idx) : mshr_id_t'(match_idx));
      k_payload_q.aline <= alloc_rsp_i.line;
      k_payload_q.avictim <= alloc_rsp_i.victim;
      k_payload_q.ack_at_k <= ack_now;
      k_payload_q.wdata <= wdata;
      k_payload_q.op.dirty <= (op.kind == OpInstall) ? (|mask_q[inst_idx]) : op.dirty;
    end
  end

  always_comb begin
    k_o = k_payload_q;
    k_o.valid = k_valid_q;
    k_o.act = k_act_q;
    if (k_payload_q.op.kind == OpInstall) k_o.wdata = d1_line;
  end

  // K0 -> K1 REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      k1_valid_q   <= 1'b0;
      k1_fresh_q   <= 1'b0;
      prev_alloc_q <= 1'b0;
      prev_sae_q   <= 1'b0;
    end else begin
      k1_fresh_q <= 1'b0;
      if (advance) begin
        k1_valid_q   <= t3_i.valid;
        k1_fresh_q   <= t3_i.valid;
        prev_alloc_q <= commit_k1 && alloc_new;
        prev_sae_q   <= commit_k1 && op.kind == OpInstall && k1_q.sae;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (k1_fresh_q) k1_wdata_q <= wd_rd_data_i;
    if (advance) begin
      k1_q <= t3_i;
      k1_fill_match_q <= k0_fill_match;
      k1_vic_match_q <= k0_vic_match;
      k1_wb_match_q <= wb_match;
      k1_wb_match_id_q <= wb_match_id;
      k1_decl_q <= decl_hit_i;
      k1_line_ok_q <= line_ok_i;
      k1_same_line_q <= k1_valid && (op.line == t3_i.op.line);
      prev_idx_q <= new_idx;
      prev_sae_line_q <= k1_q.sae_line;
    end
  end

  // INSTALL OFFERS
  logic [NumParts-1:0][IdxW-1:0] offer_idx;
  logic [NumParts-1:0] offer_any;

  always_comb begin
    offer_any = '0;
    offer_idx = '0;
    for (int p = 0; p < NumParts; p++) begin
      for (int i = Entries - 1; i >= 0; i--) begin
        if (valid_q[i] && pid_q[i] == pid_t'(p) && kind_q[i] == KindInstall && filled_q[i] &&
            resp_q[i] == RespOkay && inst_q[i] == InstWait) begin
          offer_any[p] = 1'b1;
          offer_idx[p] = IdxW'(i);
        end
      end
      inst_offer_o[p] = '0;
      inst_offer_o[p].valid = offer_any[p] && wb_free_any;
      inst_offer_o[p].line = line_q[offer_idx[p]];
      inst_offer_o[p].mshr = mshr_id_t'(offer_idx[p]);
      inst_offer_o[p].dline = dline_q[offer_idx[p]];
      inst_offer_o[p].tie = tie_q[offer_idx[p]];
      inst_offer_o[p].dirty = |mask_q[offer_idx[p]];
      inst_offer_o[p].wb = wb_free_id;
    end
  end

  logic take_any;
  pid_t take_pid;

  always_comb begin
    take_any = 1'b0;
    take_pid = '0;
    for (int p = NumParts - 1; p >= 0; p--) begin
      if (inst_take_i[p]) begin
        take_any = 1'b1;
        take_pid = pid_t'(p);
      end
    end
  end

  assign wb_reserve = take_any || maint_wb_take_i;
  assign wb_reserve_id = wb_free_id;
  assign wb_resolve = commit_k1 && op.kind == OpInstall;
  assign wb_free_any_o = wb_free_any;
  assign wb_free_id_o = wb_free_id;
  assign mshr_valid_o = MaxMshr'(valid_q);

  // A maintenance op that does no D work gives its writeback entry back here
  logic wb_maint_release;

  assign wb_maint_release = commit_k1 && is_maint && op.wb_valid && act != ActMaint;

  // MEMORY READS
  logic [Entries-1:0] rd_req;
  // verilator lint_off UNUSEDSIGNAL
  logic [Entries-1:0] rd_gnt;  // the index is used
  // verilator lint_on UNUSEDSIGNAL
  logic [IdxW-1:0] rd_idx;
  logic rd_any;
  logic rd_take;

  for (genvar i = 0; i < Entries; i++) begin : gen_rd_req
    assign rd_req[i] = fetch_need_q[i] && rd_token_ok_i[pid_q[i]];
  end

  cb_rr_arb #(
      .N(Entries)
  ) u_rd_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (rd_req),
      .take_i   (rd_take),
      .gnt_o    (rd_gnt),
      .gnt_idx_o(rd_idx),
      .valid_o  (rd_any)
  );

  always_comb begin
    mem_rd_o = '0;
    mem_rd_o.valid = rd_any;
    mem_rd_o.id = MemIdW'(rd_idx);
    mem_rd_o.line = line_q[rd_idx];
    mem_rd_o.pid = pid_q[rd_idx];
    mem_rd_o.regulated = 1'b1;
    rd_wait_o = '0;
    for (int i = 0; i < Entries; i++) begin
      if (fetch_need_q[i]) rd_wait_o[pid_q[i]] = 1'b1;
    end
  end
  assign rd_take = rd_any && mem_rd_ready_i;

  // MEMORY WRITES
  // An entry sends its victim first and any write of its own line after the
  // victim's B, so one write per entry is in flight and B needs no sorting.
  // The arbiter picks an entry into a register, which then waits for the
  // buffer read port. A granted entry reads its line and offers it for
  // exactly one cycle. If the line is not taken, it is read again later, and
  // the round-robin pointer has already moved past the entry, so a partition
  // waiting for tokens or behind the writeback buffer holds up nobody else.
  logic [Entries-1:0] wr_req;
  logic [Entries-1:0] wr_gnt;
  logic [IdxW-1:0] wr_idx;
  logic wr_any;
  logic wr_take;
  logic wr_pick_load;
  logic wr_pick_q;
  logic wr_pick_victim_q;
  logic [IdxW-1:0] wr_pick_idx_q;
  logic [Entries-1:0] wr_pick_vec_q;  // one-hot of the pick
  logic wr_send;
  logic wr_offer_q;
  logic wr_offer_victim_q;
  logic [IdxW-1:0] wr_offer_idx_q;
  logic [Entries-1:0] wr_offer_vec_q;

  for (genvar i = 0; i < Entries; i++) begin : gen_wr_req
    assign wr_req[i] = (vic_q[i] == VicSend ||
                        (wr_need_q[i] && vic_q[i] == VicNone && !wr_wait_q[i] && !line_busy[i])) &&
        wr_token_ok_i[pid_q[i]] && !wr_offer_vec_q[i] && !wr_pick_vec_q[i];
  end

  cb_rr_arb #(
      .N(Entries)
  ) u_wr_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (wr_req),
      .take_i   (wr_pick_load),
      .gnt_o    (wr_gnt),
      .gnt_idx_o(wr_idx),
      .valid_o  (wr_any)
  );

  // A merge may have made a picked line busy since the pick. Such a pick is
  // dropped and the entry asks again once the D1 write is done.
  assign wr_send = wr_pick_q && (wr_pick_victim_q || !(|(wr_pick_vec_q & line_busy)));
  assign wr_pick_load = !wr_send || mw_gnt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_pick_q      <= 1'b0;
      wr_pick_vec_q  <= '0;
      wr_offer_q     <= 1'b0;
      wr_offer_vec_q <= '0;
    end else begin
      if (wr_pick_load) begin
        wr_pick_q     <= wr_any;
        wr_pick_vec_q <= wr_gnt;
      end
      wr_offer_q     <= mw_gnt;
      wr_offer_vec_q <= mw_gnt ? wr_pick_vec_q : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_pick_load) begin
      wr_pick_idx_q    <= wr_idx;
      wr_pick_victim_q <= vic_q[wr_idx] == VicSend;
    end
    if (mw_gnt) begin
      wr_offer_idx_q    <= wr_pick_idx_q;
      wr_offer_victim_q <= wr_pick_victim_q;
    end
  end

  // The writeback buffer is unregulated and goes first
  always_comb begin
    mem_wr_o = '0;
    if (wb_wr_valid) begin
      mem_wr_o = wb_wr;
    end else if (wr_offer_q) begin
      mem_wr_o.valid = 1'b1;
      mem_wr_o.id = MemIdW'(wr_offer_idx_q);
      mem_wr_o.line = wr_offer_victim_q ? vic_line_q[wr_offer_idx_q] : line_q[wr_offer_idx_q];
      mem_wr_o.pid = pid_q[wr_offer_idx_q];
      mem_wr_o.regulated = 1'b1;
      mem_wr_o.data = mw_line;
      mem_wr_o.strb = wr_offer_victim_q ? '1 : mask_q[wr_offer_idx_q];
    end
    wr_wait_o = '0;
    for (int i = 0; i < Entries; i++) begin
      if (vic_q[i] == VicSend || (wr_need_q[i] && !wr_wait_q[i])) wr_wait_o[pid_q[i]] = 1'b1;
    end
  end
  assign wb_wr_take = wb_wr_valid && mem_wr_ready_i;
  assign wr_take = !wb_wr_valid && wr_offer_q && mem_wr_ready_i;

  // MEMORY RETURNS
  logic r_here;
  logic b_here;
  logic [IdxW-1:0] r_idx;
  logic [IdxW-1:0] b_idx;

  assign r_here = mem_rret_i.valid && (mem_rret_i.id < MemIdW'(Entries));
  assign b_here = mem_bret_i.valid && (mem_bret_i.id < MemIdW'(Entries));
  assign r_idx = IdxW'(mem_rret_i.id);
  assign b_idx = IdxW'(mem_bret_i.id);

  // LINE BUFFERS
  assign k1_wbuf_read = k1_valid && (op.kind == OpInstall ||
                                     (is_request && op.kind != OpRead && any_fill_match));
  assign k1_write = k1_valid && ((act == ActMerge && merge_write) ||
                                 (alloc_new && op.kind != OpRead));
  assign k1_buf_idx = (op.kind == OpInstall) ? inst_idx : match_idx;

  cb_mshr_buf #(
      .Cfg(Cfg)
  ) u_buf (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .advance_i     (advance),
      .k1_wbuf_read_i(k1_wbuf_read),
      .k1_fill_read_i(k1_valid && op.kind == OpInstall),
      .k1_idx_i      (k1_buf_idx),
      .k1_write_i    (k1_write),
      .k1_merge_i    (!alloc_new),
      .k1_write_idx_i(alloc_new ? new_idx : match_idx),
      .k1_mask_i     (op.mask),
      .k1_inst_mask_i(mask_q[inst_idx]),
      .d1_wdata_i    (k_payload_q.wdata),
      .d1_line_o     (d1_line),
      .busy_o        (line_busy),
      .fill_we_i     (r_here),
      .fill_idx_i    (r_idx),
      .fill_data_i   (mem_rret_i.data),
      .victim_we_i   (victim_i.valid && victim_i.kind == VictimMiss),
      .victim_idx_i  (IdxW'(victim_i.mshr)),
      .victim_data_i (victim_i.data),
      .ans_req_i     (ans_req),
      .ans_idx_i     (ans_idx),
      .ans_gnt_o     (ans_gnt),
      .ans_mask_i    (mask_q[ans_stage_idx]),
      .ans_line_o    (ans_line),
      .mw_req_i      (wr_send),
      .mw_victim_i   (wr_pick_victim_q),
      .mw_idx_i      (wr_pick_idx_q),
      .mw_gnt_o      (mw_gnt),
      .mw_line_o     (mw_line)
  );

  // RESPONSES
  logic ack_push;
  logic rd_clear;
  logic [IdxW-1:0] rd_clear_idx;
  logic [TgtW-1:0] rd_clear_tgt;
  logic wr_clear;
  logic [IdxW-1:0] wr_clear_idx;
  logic [TgtW-1:0] wr_clear_tgt;
  logic ack_need;

  assign ack_push = advance && ack_now;
  assign ack_need = k1_valid && k1_q.hit && !stale && op.kind != OpRead && is_request && full_line;

  cb_mshr_rsp #(
      .Cfg(Cfg)
  ) u_rsp (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .due_i          (tgt_due_q),
      .target_i       (tgt_q),
      .rd_resp_i      (resp_q),
      .wr_resp_i      (wr_resp_q),
      .line_ready_i   (~line_busy),
      .ans_req_o      (ans_req),
      .ans_idx_o      (ans_idx),
      .ans_gnt_i      (ans_gnt),
      .ans_stage_idx_o(ans_stage_idx),
      .ans_line_i     (ans_line),
      .ack_push_i     (ack_push),
      .ack_i          ('{port: op.port, tag: op.tag, resp: RespOkay}),
      .ack_need_i     (ack_need),
      .rd_pending_i   (rd_pending_i),
      .wr_pending_i   (wr_pending_i),
      .d_rd_valid_i   (d_rd_valid_i),
      .d_rd_i         (d_rd_i),
      .d_wr_valid_i   (d_wr_valid_i),
      .d_wr_i         (d_wr_i),
      .rsp_rd_valid_o (rsp_rd_valid_o),
      .rsp_rd_o       (rsp_rd_o),
      .rsp_rd_ready_i (rsp_rd_ready_i),
      .rsp_wr_valid_o (rsp_wr_valid_o),
      .rsp_wr_o       (rsp_wr_o),
      .rsp_wr_ready_i (rsp_wr_ready_i),
      .rsp_hold_o     (rsp_hold_o),
      .rd_clear_o     (rd_clear),
      .rd_clear_idx_o (rd_clear_idx),
      .rd_clear_tgt_o (rd_clear_tgt),
      .wr_clear_o     (wr_clear),
      .wr_clear_idx_o (wr_clear_idx),
      .wr_clear_tgt_o (wr_clear_tgt)
  );

  // FAILED FILLS
  // The line goes back only after the miss's own D3, which a victim
  // allocation marks by its victim report, so no op in flight still evicts it.
  logic [Entries-1:0] give_back_ready;
  logic give_back_any;
  logic [IdxW-1:0] give_back_idx;

  always_comb begin
    give_back_any = 1'b0;
    give_back_idx = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      give_back_ready[i] = give_back_q[i] && vic_q[i] != VicWait;
      if (give_back_ready[i]) begin
        give_back_any = 1'b1;
        give_back_idx = IdxW'(i);
      end
    end
  end

  assign fill_fail_o = give_back_any;
  assign fill_fail_mshr_o = mshr_id_t'(give_back_idx);

  // ENTRY UPDATE
  logic [Entries-1:0] retire;

  for (genvar i = 0; i < Entries; i++) begin : gen_retire
    always_comb begin
      retire[i] = valid_q[i] && !(|tgt_due_q[i]) && !wr_need_q[i] && !wr_wait_q[i] &&
          vic_q[i] == VicNone && !fetch_need_q[i] && !fetch_wait_q[i] && !give_back_q[i] &&
          !line_busy[i];
      unique case (kind_q[i])
        KindInstall:
        retire[i] = retire[i] && (inst_q[i] == InstDone || (filled_q[i] && resp_q[i] != RespOkay));
        KindThru: retire[i] = retire[i] && filled_q[i];
        default: ;
      endcase
    end
  end

  // Taking a reserved line: the op now in D1 allocated a line that an older miss reserved
  logic [Entries-1:0] take_over;

  for (genvar i = 0; i < Entries; i++) begin : gen_take_over
    assign take_over[i] = valid_q[i] && kind_q[i] == KindInstall && inst_q[i] != InstDone &&
        k_o.valid && k_o.act == ActAlloc && k_o.aline == dline_q[i] &&
        mshr_id_t'(i) != k_o.kmshr;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      active_q <= '0;
      taken_q <= '0;
      fetch_need_q <= '0;
      fetch_wait_q <= '0;
      filled_q <= '0;
      wr_need_q <= '0;
      wr_wait_q <= '0;
      tgt_valid_q <= '0;
      tgt_due_q <= '0;
      give_back_q <= '0;
      for (int i = 0; i < Entries; i++) begin
        inst_q[i] <= InstWait;
        vic_q[i]  <= VicNone;
      end
    end else begin
      taken_q <= taken_q | take_over;

      // retirement
      for (int i = 0; i < Entries; i++) begin
        if (retire[i]) begin
          valid_q[i] <= 1'b0;
          active_q[i] <= 1'b0;
          taken_q[i] <= 1'b0;
          tgt_valid_q[i] <= '0;
        end
      end

      if (give_back_any) give_back_q[give_back_idx] <= 1'b0;

      // fills
      if (r_here) begin
        if (mem_rret_i.resp != RespOkay && kind_q[r_idx] == KindInstall) begin
          give_back_q[r_idx] <= 1'b1;
        end
        fetch_wait_q[r_idx] <= 1'b0;
        filled_q[r_idx] <= 1'b1;
        for (int t = 0; t < Targets; t++) begin
          // read targets are answered now; write targets too when the fill failed
          if (tgt_valid_q[r_idx][t] &&
              (!tgt_q[r_idx][t].write || mem_rret_i.resp != RespOkay)) begin
            tgt_due_q[r_idx][t] <= 1'b1;
          end
        end
      end

      // writes to memory
      if (rd_take) begin
        fetch_need_q[rd_idx] <= 1'b0;
        fetch_wait_q[rd_idx] <= 1'b1;
      end
      if (wr_take) begin
        if (wr_offer_victim_q) vic_q[wr_offer_idx_q] <= VicWaitB;
        else begin
          wr_need_q[wr_offer_idx_q] <= 1'b0;
          wr_wait_q[wr_offer_idx_q] <= 1'b1;
        end
      end
      if (b_here) begin
        if (vic_q[b_idx] == VicWaitB) begin
          vic_q[b_idx] <= VicNone;
        end else begin
          wr_wait_q[b_idx] <= 1'b0;
          for (int t = 0; t < Targets; t++) begin
            if (tgt_valid_q[b_idx][t] && tgt_q[b_idx][t].write) tgt_due_q[b_idx][t] <= 1'b1;
          end
        end
      end

      // victims of allocating misses
      if (victim_i.valid && victim_i.kind == VictimMiss) begin
        vic_q[IdxW'(victim_i.mshr)] <= victim_i.dirty ? VicSend : VicNone;
      end

      // installs taken by the issue arbiter
      if (take_any) inst_q[offer_idx[take_pid]] <= InstIssued;

      // answers sent
      if (rd_clear) tgt_due_q[rd_clear_idx][rd_clear_tgt] <= 1'b0;
      if (wr_clear) tgt_due_q[wr_clear_idx][wr_clear_tgt] <= 1'b0;

      // commit at K1
      if (commit_k1) begin
        if (op.kind == OpInstall) begin
          inst_q[inst_idx] <= InstDone;
          if (act == ActInstall) begin
            active_q[inst_idx] <= 1'b0;
            for (int t = 0; t < Targets; t++) begin
              if (tgt_valid_q[inst_idx][t] && tgt_q[inst_idx][t].write) begin
                tgt_due_q[inst_idx][t] <= 1'b1;
              end
            end
          end else if (|mask_q[inst_idx]) begin
            wr_need_q[inst_idx] <= 1'b1;
          end
        end
        if (act == ActMerge && !alloc_new) begin
          tgt_valid_q[match_idx][next_target] <= 1'b1;
          // A merge in the cycle its fill arrives counts as filled, since the
          // fill's own pass over the targets does not see the new one.
          if ((merge_read && (filled_q[match_idx] || (r_here && r_idx == match_idx))) ||
              (merge_write && r_here && r_idx == match_idx && mem_rret_i.resp != RespOkay)) begin
            tgt_due_q[match_idx][next_target] <= 1'b1;
          end
        end
        if (alloc_new) begin
          valid_q[new_idx] <= 1'b1;
          active_q[new_idx] <= 1'b1;
          taken_q[new_idx] <= 1'b0;
          inst_q[new_idx] <= InstWait;
          vic_q[new_idx] <= (alloc_kind == KindInstall && alloc_rsp_i.victim) ? VicWait : VicNone;
          tgt_valid_q[new_idx] <= Targets'(1);
          tgt_due_q[new_idx] <= '0;
          unique case (alloc_kind)
            KindAround: begin
              fetch_need_q[new_idx] <= 1'b0;
              fetch_wait_q[new_idx] <= 1'b0;
              filled_q[new_idx] <= 1'b0;
              wr_need_q[new_idx] <= 1'b1;
            end
            default: begin
              // A full-line stash has all its bytes and skips the memory read
              fetch_need_q[new_idx] <= !(op.kind == OpStash && full_line);
              fetch_wait_q[new_idx] <= 1'b0;
              filled_q[new_idx] <= op.kind == OpStash && full_line;
              wr_need_q[new_idx] <= 1'b0;
            end
          endcase
          wr_wait_q[new_idx] <= 1'b0;
        end
      end
    end
  end

  // Entry payloads
  always_ff @(posedge clk_i) begin
    if (r_here) resp_q[r_idx] <= mem_rret_i.resp;
    if (b_here && vic_q[b_idx] != VicWaitB) wr_resp_q[b_idx] <= mem_bret_i.resp;
    if (r_here && mem_rret_i.resp != RespOkay) wr_resp_q[r_idx] <= RespSlvErr;
    if (victim_i.valid && victim_i.kind == VictimMiss) begin
      vic_line_q[IdxW'(victim_i.mshr)]   <= victim_i.line;
      vic_poison_q[IdxW'(victim_i.mshr)] <= victim_i.uncorr;
    end
    if (commit_k1 && act == ActMerge && !alloc_new) begin
      tgt_q[match_idx][next_target] <= '{write: merge_write, port: op.port, tag: op.tag};
      if (merge_write) mask_q[match_idx] <= mask_q[match_idx] | op.mask;
    end
    if (commit_k1 && alloc_new) begin
      pid_q[new_idx] <= op.pid;
      line_q[new_idx] <= op.line;
      kind_q[new_idx] <= alloc_kind;
      dline_q[new_idx] <= alloc_rsp_i.line;
      tie_q[new_idx] <= rand_head_i[$clog2(NumStreams)'(op.pid)][DrawTieBit];
      resp_q[new_idx] <= RespOkay;
      wr_resp_q[new_idx] <= RespOkay;
      tgt_q[new_idx][0] <= '{write: op.kind != OpRead, port: op.port, tag: op.tag};
      mask_q[new_idx] <= (op.kind == OpRead) ? '0 : op.mask;
    end
  end

  // PARTITION QUOTAS, BLOCKING AND WAKE-UP
  cb_mshr_part #(
      .Cfg(Cfg)
  ) u_part (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .part_cfg_i      (part_cfg_i),
      .alloc_i         (commit_k1 && alloc_new),
      .alloc_pid_i     (op.pid),
      .retire_i        (retire),
      .entry_pid_i     (pid_q),
      .entry_valid_i   (valid_q),
      .retry_i         (commit_k1 && is_request && !stale && act == ActRetry),
      .retry_pid_i     (op.pid),
      .retry_cause_i   (retry_cause),
      .retry_wait_wb_i (retry_wait_wb),
      .retry_wait_idx_i(retry_wait_idx),
      .rand_avail_i    (rand_avail_i[NumParts-1:0]),
      .wb_busy_i       (wb_busy),
      .quota_ok_o      (quota_ok),
      .wake_o          (wake_o),
      .stall_quota_o   (stall_quota_o),
      .stall_hazard_o  (stall_hazard_o),
      .stall_rand_o    (stall_rand_o)
  );

  // WRITEBACK BUFFER
  cb_mshr_wb #(
      .Cfg(Cfg)
  ) u_wb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .free_any_o     (wb_free_any),
      .free_id_o      (wb_free_id),
      .reserve_i      (wb_reserve),
      .reserve_id_i   (wb_reserve_id),
      .reserve_maint_i(maint_wb_take_i),
      .release_i      (wb_maint_release),
      .release_id_i   (op.wb),
      .maint_idle_o   (maint_wb_idle_o),
      .wr_maint_o     (wb_wr_maint),
      .resolve_i      (wb_resolve),
      .resolve_id_i   (op.wb),
      .resolve_sae_i  (k1_q.sae),
      .resolve_line_i (k1_q.sae_line),
      .victim_i       (victim_i),
      .match_line_i   (t3_i.op.line),
      .match_o        (wb_match),
      .match_id_o     (wb_match_id),
      .busy_o         (wb_busy),
      .wr_valid_o     (wb_wr_valid),
      .wr_o           (wb_wr),
      .wr_take_i      (wb_wr_take),
      .bret_i         (mem_bret_i),
      .poison_o       (wb_poison),
      .poison_line_o  (wb_poison_line),
      .b_line_o       (wb_b_line)
  );

  // STATISTICS AND ERRORS
  // verilator lint_off UNUSEDSIGNAL
  line_addr_t b_line;  // low bits go to the error log
  // verilator lint_on UNUSEDSIGNAL

  assign b_line = !b_here ? wb_b_line :
      (vic_q[b_idx] == VicWaitB ? vic_line_q[b_idx] : line_q[b_idx]);

  always_comb begin
    hit_o = commit_k1 && is_request && !stale && (act == ActReadHit || act == ActWriteHit ||
                                                 (act == ActMerge && !alloc_new));
    hit_pid_o = op.pid;
    miss_o = commit_k1 && is_request && !stale && (alloc_new || act == ActTagErr);
    miss_pid_o = op.pid;
    wback_o = (wr_take && wr_offer_victim_q) || (wb_wr_take && wb_wr_maint);
    wback_pid_o = wb_wr_take ? wb_wr.pid : pid_q[wr_offer_idx_q];
    mem_err_o = (mem_rret_i.valid && mem_rret_i.resp != RespOkay) ||
        (mem_bret_i.valid && mem_bret_i.resp != RespOkay);
    err_o = '0;
    if (r_here && mem_rret_i.resp != RespOkay) begin
      err_o = '{valid: 1'b1, kind: ErrMemRead, where: line_q[r_idx][31:0]};
    end else if (mem_bret_i.valid && mem_bret_i.resp != RespOkay) begin
      err_o = '{valid: 1'b1, kind: ErrMemWrite, where: b_line[31:0]};
    end else if (wb_poison) begin
      err_o = '{valid: 1'b1, kind: ErrPoisonWb, where: wb_poison_line[31:0]};
    end else if (wr_take && wr_offer_victim_q && vic_poison_q[wr_offer_idx_q]) begin
      err_o = '{valid: 1'b1, kind: ErrPoisonWb, where: vic_line_q[wr_offer_idx_q][31:0]};
    end
  end

  // ASSERTIONS
  one_miss_per_line_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_k1 && alloc_new |-> !any_fill_match);

  merge_into_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_k1 && act == ActMerge && !alloc_new |-> valid_q[match_idx] && !targets_full);

  install_issued_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_k1 && op.kind == OpInstall |-> valid_q[inst_idx] && inst_q[inst_idx] == InstIssued);

  fill_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_here |-> valid_q[r_idx] && fetch_wait_q[r_idx]);

  b_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_here |-> valid_q[b_idx] && (vic_q[b_idx] == VicWaitB || wr_wait_q[b_idx]));

  victim_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      victim_i.valid && victim_i.kind == VictimMiss |-> vic_q[victim_i.mshr] == VicWait);

  one_take_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(inst_take_i));

  maint_take_alone_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      maint_wb_take_i |-> !take_any && wb_free_any);

  take_offered_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_any |-> inst_offer_o[take_pid].valid);

  give_back_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_here |-> !give_back_q[r_idx]);

  write_pick_vectors_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_pick_vec_q == (wr_pick_q ? (Entries'(1) << wr_pick_idx_q) : '0) &&
      wr_offer_vec_q == (wr_offer_q ? (Entries'(1) << wr_offer_idx_q) : '0));

  allocation_has_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_k1 && alloc_new |-> !valid_q[new_idx]);

endmodule
