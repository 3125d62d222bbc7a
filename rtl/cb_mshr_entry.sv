// MSHR entry state, install offers and failed-fill release of one slice.
module cb_mshr_entry
  import cb_pkg::*;
#(
    parameter cb_cfg_t Cfg = CbCfgFull,
    localparam int unsigned Entries = Cfg.NumMshr,
    localparam int unsigned Targets = Cfg.MshrTargets,
    localparam int unsigned IdxW = (Entries > 1) ? $clog2(Entries) : 1,
    localparam int unsigned TgtW = (Targets > 1) ? $clog2(Targets) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    // commit at K1
    input logic commit_i,
    input k_act_e act_i,
    // Only the kind, partition, line, mask and requester of the op are used.
    // verilator lint_off UNUSEDSIGNAL
    input cb_op_t op_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic alloc_i,
    input mshr_kind_e alloc_kind_i,
    input logic [IdxW-1:0] new_idx_i,
    input line_idx_t alloc_line_i,
    input logic alloc_victim_i,
    // Only the tie bit of the requester's stream head is used.
    // verilator lint_off UNUSEDSIGNAL
    input rand_t [NumStreams-1:0] rand_head_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic merge_read_i,
    input logic merge_write_i,
    input logic [IdxW-1:0] match_idx_i,
    input logic [TgtW-1:0] next_target_i,
    input logic [IdxW-1:0] inst_idx_i,
    // the op in D1, which may take a line that an older miss reserved
    input logic ahead_valid_i,
    input k_act_e ahead_act_i,
    input line_idx_t ahead_line_i,
    input mshr_id_t ahead_mshr_i,
    // the op leaving D1 with its write bytes lost
    input logic d1_lost_i,
    input logic d1_merge_bad_i,  // or landing in part of a damaged word
    input logic d1_alloc_i,  // the op in D1 allocated its entry
    input logic [IdxW-1:0] d1_idx_i,
    input logic [TgtW-1:0] d1_tgt_i,
    input strb_t d1_new_bytes_i,  // bytes the op added to the written mask
    input logic [Entries-1:0] d1_new_i,  // one-hot of d1_idx_i when d1_alloc_i
    // memory
    // The read data goes to the line buffers.
    // verilator lint_off UNUSEDSIGNAL
    input cb_mem_rret_t mem_rret_i,
    // verilator lint_on UNUSEDSIGNAL
    input cb_mem_bret_t mem_bret_i,
    output logic r_here_o,  // a read return for an entry of this unit
    input logic rd_take_i,
    input logic [IdxW-1:0] rd_idx_i,
    input logic wr_take_i,
    input logic wr_take_bad_i,  // the line held an uncorrectable word
    input logic wr_victim_i,
    input logic [IdxW-1:0] wr_idx_i,
    // data unit
    // The victim's data goes to the line buffers.
    // verilator lint_off UNUSEDSIGNAL
    input cb_victim_t victim_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic victim_we_o,
    input logic [Entries-1:0] line_busy_i,
    output logic fill_fail_o,
    output mshr_id_t fill_fail_mshr_o,
    // installs
    input logic wb_free_any_i,
    input wb_id_t wb_free_id_i,
    output cb_inst_offer_t [NumParts-1:0] inst_offer_o,
    input logic [NumParts-1:0] inst_take_i,
    output logic take_any_o,
    // answers sent
    input logic rd_clear_i,
    input logic [IdxW-1:0] rd_clear_idx_i,
    input logic [TgtW-1:0] rd_clear_tgt_i,
    input logic wr_clear_i,
    input logic [IdxW-1:0] wr_clear_idx_i,
    input logic [TgtW-1:0] wr_clear_tgt_i,
    // state
    input logic [IdxW-1:0] ans_idx_i,
    output strb_t ans_mask_o,  // written bytes of the answered entry
    output strb_t mw_mask_o,  // written bytes of the entry offered to memory
    output logic [Entries-1:0] vic_send_o,
    output logic [Entries-1:0] vic_none_o,
    output logic [MaxMshr-1:0] mshr_valid_o,
    output logic [Entries-1:0] valid_o,
    output pid_t [Entries-1:0] pid_o,
    output line_addr_t [Entries-1:0] line_o,
    output mshr_kind_e [Entries-1:0] kind_o,
    output logic [Entries-1:0] active_o,
    output logic [Entries-1:0] taken_o,
    output logic [Entries-1:0] fetch_need_o,
    output logic [Entries-1:0] fetch_wait_o,
    output logic [Entries-1:0] filled_o,
    output logic [Entries-1:0][1:0] resp_o,
    output mshr_inst_e [Entries-1:0] inst_o,
    output strb_t [Entries-1:0] mask_o,
    output line_idx_t [Entries-1:0] dline_o,
    output logic [Entries-1:0] wr_need_o,
    output logic [Entries-1:0] wr_wait_o,
    output logic [Entries-1:0][1:0] wr_resp_o,
    output mshr_vic_e [Entries-1:0] vic_o,
    output line_addr_t [Entries-1:0] vic_line_o,
    output logic [Entries-1:0] vic_poison_o,
    output logic [Entries-1:0][Targets-1:0] tgt_valid_o,
    output cb_mshr_target_t [Entries-1:0][Targets-1:0] tgt_o,
    output logic [Entries-1:0][Targets-1:0] tgt_due_o,
    output logic [Entries-1:0][Targets-1:0] tgt_lost_o,
    output logic [Entries-1:0] retire_o
);

  // RESET
  logic rst_n;

  cb_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // STATE
  logic [Entries-1:0] valid_q;
  pid_t [Entries-1:0] pid_q;
  line_addr_t [Entries-1:0] line_q;
  mshr_kind_e [Entries-1:0] kind_q;
  logic [Entries-1:0] active_q;  // lookups of line_q meet this entry
  logic [Entries-1:0] taken_q;  // a later miss took the reserved line
  logic [Entries-1:0] fetch_need_q;
  logic [Entries-1:0] fetch_wait_q;
  logic [Entries-1:0] filled_q;
  logic [Entries-1:0][1:0] resp_q;  // answer code of read targets
  mshr_inst_e [Entries-1:0] inst_q;
  strb_t [Entries-1:0] mask_q;
  line_idx_t [Entries-1:0] dline_q;
  logic [Entries-1:0] tie_q;
  logic [Entries-1:0] wr_need_q;
  logic [Entries-1:0] wr_wait_q;
  logic [Entries-1:0][1:0] wr_resp_q;  // answer code of write targets
  mshr_vic_e [Entries-1:0] vic_q;
  line_addr_t [Entries-1:0] vic_line_q;
  logic [Entries-1:0] vic_poison_q;
  logic [Entries-1:0] give_back_q;  // a failed fill still holds its data line
  logic [Entries-1:0][Targets-1:0] tgt_valid_q;
  cb_mshr_target_t [Entries-1:0][Targets-1:0] tgt_q;
  logic [Entries-1:0][Targets-1:0] tgt_due_q;
  logic [Entries-1:0][Targets-1:0] tgt_lost_q;  // the write target is answered SLVERR

  // INPUT DECODE
  logic alloc_tie;
  logic ahead_alloc;
  logic r_here;
  logic [IdxW-1:0] r_idx;
  logic [1:0] r_resp;
  logic b_here;
  logic [IdxW-1:0] b_idx;
  logic [1:0] b_resp;

  assign alloc_tie = rand_head_i[$clog2(NumStreams)'(op_i.pid)][DrawTieBit];
  assign ahead_alloc = ahead_valid_i && ahead_act_i == ActAlloc;
  assign r_here = mem_rret_i.valid && (mem_rret_i.id < MemIdW'(Entries));
  assign r_idx = IdxW'(mem_rret_i.id);
  assign r_resp = mem_rret_i.resp;
  assign b_here = mem_bret_i.valid && (mem_bret_i.id < MemIdW'(Entries));
  assign b_idx = IdxW'(mem_bret_i.id);
  assign b_resp = mem_bret_i.resp;
  assign r_here_o = r_here;
  assign victim_we_o = victim_i.valid && victim_i.kind == VictimMiss;

  // INSTALL OFFERS
  // An entry is not offered while its allocating op is in D1, because a
  // full-line stash whose bytes were lost turns back into a memory read there.
  // Picks stay one-hot to keep index logic off the crossbar's grant loop.
  logic [Entries-1:0] offer_ready;
  logic [NumParts-1:0][Entries-1:0] offer_pick;  // lowest ready entry of the partition
  logic [Entries-1:0] offer_lead;  // the entry its partition offers
  logic [NumParts-1:0] offer_any;
  logic [Entries-1:0] take_entry;
  logic take_any;

  for (genvar i = 0; i < Entries; i++) begin : gen_offer_ready
    assign offer_ready[i] = valid_q[i] && kind_q[i] == KindInstall && filled_q[i] &&
        resp_q[i] == RespOkay && inst_q[i] == InstWait && !d1_new_i[i];
  end

  always_comb begin
    logic [Entries-1:0] part_ready;
    offer_lead = '0;
    for (int p = 0; p < NumParts; p++) begin
      for (int i = 0; i < Entries; i++) begin
        part_ready[i] = offer_ready[i] && pid_q[i] == pid_t'(p);
      end
      offer_any[p] = |part_ready;
      offer_pick[p] = Entries'(lowest_one(64'(part_ready)));
      offer_lead = offer_lead | offer_pick[p];
      inst_offer_o[p] = '0;
      inst_offer_o[p].valid = offer_any[p] && wb_free_any_i;
      inst_offer_o[p].wb = wb_free_id_i;
      for (int i = 0; i < Entries; i++) begin
        if (offer_pick[p][i]) begin
          inst_offer_o[p].line  |= line_q[i];
          inst_offer_o[p].mshr  |= mshr_id_t'(i);
          inst_offer_o[p].dline |= dline_q[i];
          inst_offer_o[p].tie   |= tie_q[i];
          inst_offer_o[p].dirty |= |mask_q[i];
        end
      end
    end
  end

  for (genvar i = 0; i < Entries; i++) begin : gen_take
    assign take_entry[i] = offer_lead[i] && inst_take_i[pid_q[i]];
  end

  assign take_any = |inst_take_i;
  assign take_any_o = take_any;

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

  // RETIREMENT
  logic [Entries-1:0] retire;

  for (genvar i = 0; i < Entries; i++) begin : gen_retire
    always_comb begin
      retire[i] = valid_q[i] && !(|tgt_due_q[i]) && !wr_need_q[i] && !wr_wait_q[i] &&
          vic_q[i] == VicNone && !fetch_need_q[i] && !fetch_wait_q[i] && !give_back_q[i] &&
          !line_busy_i[i];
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
        ahead_alloc && ahead_line_i == dline_q[i] && mshr_id_t'(i) != ahead_mshr_i;
  end

  // UPDATE
  // Returns are decoded per entry so that no entry state is selected by the
  // returned ID on the way to the registers.
  logic full_line;
  logic [Entries-1:0] r_entry;
  logic [Entries-1:0] b_entry;

  for (genvar i = 0; i < Entries; i++) begin : gen_returns
    assign r_entry[i] = r_here && r_idx == IdxW'(i);
    assign b_entry[i] = b_here && b_idx == IdxW'(i);
  end

  assign full_line = &op_i.mask;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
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
      tgt_lost_q <= '0;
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
      for (int i = 0; i < Entries; i++) begin
        if (r_entry[i]) begin
          if (r_resp != RespOkay && kind_q[i] == KindInstall) give_back_q[i] <= 1'b1;
          fetch_wait_q[i] <= 1'b0;
          filled_q[i] <= 1'b1;
          for (int t = 0; t < Targets; t++) begin
            // read targets are answered now; write targets too when the fill failed
            if (tgt_valid_q[i][t] && (!tgt_q[i][t].write || r_resp != RespOkay)) begin
              tgt_due_q[i][t] <= 1'b1;
            end
          end
        end
      end

      // memory transfers
      if (rd_take_i) begin
        fetch_need_q[rd_idx_i] <= 1'b0;
        fetch_wait_q[rd_idx_i] <= 1'b1;
      end
      if (wr_take_i) begin
        if (wr_victim_i) vic_q[wr_idx_i] <= VicWaitB;
        else begin
          wr_need_q[wr_idx_i] <= 1'b0;
          wr_wait_q[wr_idx_i] <= 1'b1;
        end
      end
      for (int i = 0; i < Entries; i++) begin
        if (b_entry[i]) begin
          if (vic_q[i] == VicWaitB) begin
            vic_q[i] <= VicNone;
          end else begin
            wr_wait_q[i] <= 1'b0;
            for (int t = 0; t < Targets; t++) begin
              if (tgt_valid_q[i][t] && tgt_q[i][t].write) tgt_due_q[i][t] <= 1'b1;
            end
          end
        end
      end

      // victims of allocating misses
      if (victim_i.valid && victim_i.kind == VictimMiss) begin
        vic_q[IdxW'(victim_i.mshr)] <= victim_i.dirty ? VicSend : VicNone;
      end

      // installs taken by the issue arbiter
      for (int i = 0; i < Entries; i++) begin
        if (take_entry[i]) inst_q[i] <= InstIssued;
      end

      // answers sent
      if (rd_clear_i) tgt_due_q[rd_clear_idx_i][rd_clear_tgt_i] <= 1'b0;
      if (wr_clear_i) tgt_due_q[wr_clear_idx_i][wr_clear_tgt_i] <= 1'b0;

      // lost write bytes, at the edge the op leaves D1
      if (d1_lost_i || d1_merge_bad_i) tgt_lost_q[d1_idx_i][d1_tgt_i] <= 1'b1;
      if (d1_lost_i && kind_q[d1_idx_i] == KindAround) begin
        // A write-around keeps one target, so nothing is left to send
        wr_need_q[d1_idx_i] <= 1'b0;
        tgt_due_q[d1_idx_i][0] <= 1'b1;
      end
      if (d1_lost_i && d1_alloc_i && kind_q[d1_idx_i] == KindInstall && filled_q[d1_idx_i]) begin
        // A full-line stash without its bytes reads the line from memory
        filled_q[d1_idx_i] <= 1'b0;
        fetch_need_q[d1_idx_i] <= 1'b1;
      end

      // commit at K1
      if (commit_i) begin
        if (op_i.kind == OpInstall) begin
          inst_q[inst_idx_i] <= InstDone;
          if (act_i == ActInstall) begin
            active_q[inst_idx_i] <= 1'b0;
            for (int t = 0; t < Targets; t++) begin
              if (tgt_valid_q[inst_idx_i][t] && tgt_q[inst_idx_i][t].write) begin
                tgt_due_q[inst_idx_i][t] <= 1'b1;
              end
            end
          end else if (|mask_q[inst_idx_i]) begin
            wr_need_q[inst_idx_i] <= 1'b1;
          end
        end
        if (act_i == ActMerge && !alloc_i) begin
          tgt_valid_q[match_idx_i][next_target_i] <= 1'b1;
          tgt_lost_q[match_idx_i][next_target_i] <= 1'b0;
          // A merge in the cycle its fill arrives counts as filled, since the
          // fill's own pass over the targets does not see the new one.
          if ((merge_read_i && (filled_q[match_idx_i] || (r_here && r_idx == match_idx_i))) ||
              (merge_write_i && r_here && r_idx == match_idx_i && r_resp != RespOkay)) begin
            tgt_due_q[match_idx_i][next_target_i] <= 1'b1;
          end
        end
        if (alloc_i) begin
          valid_q[new_idx_i] <= 1'b1;
          active_q[new_idx_i] <= 1'b1;
          taken_q[new_idx_i] <= 1'b0;
          inst_q[new_idx_i] <= InstWait;
          vic_q[new_idx_i] <= (alloc_kind_i == KindInstall && alloc_victim_i) ? VicWait : VicNone;
          tgt_valid_q[new_idx_i] <= Targets'(1);
          tgt_due_q[new_idx_i] <= '0;
          tgt_lost_q[new_idx_i] <= '0;
          unique case (alloc_kind_i)
            KindAround: begin
              fetch_need_q[new_idx_i] <= 1'b0;
              fetch_wait_q[new_idx_i] <= 1'b0;
              filled_q[new_idx_i] <= 1'b0;
              wr_need_q[new_idx_i] <= 1'b1;
            end
            default: begin
              // A full-line stash has all its bytes and skips the memory read
              fetch_need_q[new_idx_i] <= !(op_i.kind == OpStash && full_line);
              fetch_wait_q[new_idx_i] <= 1'b0;
              filled_q[new_idx_i] <= op_i.kind == OpStash && full_line;
              wr_need_q[new_idx_i] <= 1'b0;
            end
          endcase
          wr_wait_q[new_idx_i] <= 1'b0;
        end
      end
    end
  end

  // PAYLOADS
  // The bytes of a lost write leave the written mask as the op leaves D1, also
  // when the op behind merges into the same entry at that edge.
  strb_t [Entries-1:0] mask_kept;

  always_comb begin
    mask_kept = mask_q;
    if (d1_lost_i) mask_kept[d1_idx_i] = mask_q[d1_idx_i] & ~d1_new_bytes_i;
  end

  // A write sent with an uncorrectable word is answered SLVERR unless
  // memory's own B is worse.
  always_ff @(posedge clk_i) begin
    if (r_here) resp_q[r_idx] <= r_resp;
    if (wr_take_i && !wr_victim_i && wr_take_bad_i) wr_resp_q[wr_idx_i] <= RespSlvErr;
    for (int i = 0; i < Entries; i++) begin
      if (b_entry[i] && vic_q[i] != VicWaitB && b_resp != RespOkay) wr_resp_q[i] <= b_resp;
    end
    if (r_here && r_resp != RespOkay) wr_resp_q[r_idx] <= RespSlvErr;
    if (victim_i.valid && victim_i.kind == VictimMiss) begin
      vic_line_q[IdxW'(victim_i.mshr)]   <= victim_i.line;
      vic_poison_q[IdxW'(victim_i.mshr)] <= victim_i.uncorr;
    end
    if (d1_lost_i) mask_q[d1_idx_i] <= mask_kept[d1_idx_i];
    if (commit_i && act_i == ActMerge && !alloc_i) begin
      tgt_q[match_idx_i][next_target_i] <= '{
          write: merge_write_i,
          port: op_i.port,
          tag: op_i.tag
      };
      if (merge_write_i) mask_q[match_idx_i] <= mask_kept[match_idx_i] | op_i.mask;
    end
    if (commit_i && alloc_i) begin
      pid_q[new_idx_i] <= op_i.pid;
      line_q[new_idx_i] <= op_i.line;
      kind_q[new_idx_i] <= alloc_kind_i;
      dline_q[new_idx_i] <= alloc_line_i;
      tie_q[new_idx_i] <= alloc_tie;
      resp_q[new_idx_i] <= RespOkay;
      wr_resp_q[new_idx_i] <= RespOkay;
      tgt_q[new_idx_i][0] <= '{write: op_i.kind != OpRead, port: op_i.port, tag: op_i.tag};
      mask_q[new_idx_i] <= (op_i.kind == OpRead) ? '0 : op_i.mask;
    end
  end

  // OUTPUTS
  assign valid_o = valid_q;
  assign mshr_valid_o = MaxMshr'(valid_q);
  assign ans_mask_o = mask_q[ans_idx_i];
  assign mw_mask_o = mask_q[wr_idx_i];

  for (genvar i = 0; i < Entries; i++) begin : gen_vic_flags
    assign vic_send_o[i] = vic_q[i] == VicSend;
    assign vic_none_o[i] = vic_q[i] == VicNone;
  end
  assign pid_o = pid_q;
  assign line_o = line_q;
  assign kind_o = kind_q;
  assign active_o = active_q;
  assign taken_o = taken_q;
  assign fetch_need_o = fetch_need_q;
  assign fetch_wait_o = fetch_wait_q;
  assign filled_o = filled_q;
  assign resp_o = resp_q;
  assign inst_o = inst_q;
  assign mask_o = mask_q;
  assign dline_o = dline_q;
  assign wr_need_o = wr_need_q;
  assign wr_wait_o = wr_wait_q;
  assign wr_resp_o = wr_resp_q;
  assign vic_o = vic_q;
  assign vic_line_o = vic_line_q;
  assign vic_poison_o = vic_poison_q;
  assign tgt_valid_o = tgt_valid_q;
  assign tgt_o = tgt_q;
  assign tgt_due_o = tgt_due_q;
  assign tgt_lost_o = tgt_lost_q;
  assign retire_o = retire;

  // ASSERTIONS
  fill_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      r_here |-> valid_q[r_idx] && fetch_wait_q[r_idx]);

  b_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      b_here |-> valid_q[b_idx] && (vic_q[b_idx] == VicWaitB || wr_wait_q[b_idx]));

  victim_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      victim_i.valid && victim_i.kind == VictimMiss |-> vic_q[victim_i.mshr] == VicWait);

  one_take_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) $onehot0(inst_take_i));

  take_offered_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      take_any |-> $onehot(take_entry) && wb_free_any_i);

  give_back_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) r_here |-> !give_back_q[r_idx]);

  lost_write_entry_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      d1_lost_i || d1_merge_bad_i |-> valid_q[d1_idx_i] && tgt_valid_q[d1_idx_i][d1_tgt_i]);

  allocation_has_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) commit_i && alloc_i |-> !valid_q[new_idx_i]);

endmodule
