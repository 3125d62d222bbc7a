// Tag probes of the op at the buffer head, split reads and the tag-stage conflict.
module cb_tag_probe
  import cb_pkg::*;
#(
    parameter cb_cfg_t Cfg = CbCfgFull,
    parameter int unsigned WbufDepth = 32,
    localparam int unsigned Groups = 2,
    localparam int unsigned WbufCountWidth = $clog2(WbufDepth + 1)
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // Only valid, kind, indices and the old location are read.
    input  cb_pipe_t                                       head_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                           hold_back_i,
    input  logic                                           rekey_mode_i,
    input  logic                                           init_busy_i,
    // ops that declare sets
    // verilator lint_off UNUSEDSIGNAL
    // Only valid, kind, indices and old locations are read.
    input  cb_pipe_t                                       t1_i,
    input  cb_pipe_t                                       t2_i,
    input  cb_pipe_t                                       t3_i,
    // verilator lint_on UNUSEDSIGNAL
    // bank users ahead of a lookup
    // verilator lint_off UNUSEDSIGNAL
    // Locations are compared by bank or by set, never by way.
    input  logic                                           tinv_read_i,
    input  cb_tag_loc_t                                    tinv_read_loc_i,
    input  logic                                           tinv_pending_i,
    input  cb_tag_loc_t                                    tinv_pending_loc_i,
    input  logic                                           wbuf_pop_i,
    input  cb_tag_loc_t                                    wbuf_head_loc_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [WbufCountWidth-1:0]               wbuf_count_i,
    input  logic        [        Groups-1:0][NumSkews-1:0] wbuf_probe_hit_i,
    input  logic                                           draw_short_i,
    // probes
    output set_t        [      NumSkews-1:0]               head_set_o,
    output logic        [        Groups-1:0][NumSkews-1:0] probe_en_o,
    output set_t        [        Groups-1:0][NumSkews-1:0] probe_set_o,
    output logic        [        Groups-1:0][NumSkews-1:0] probe_skew_o,
    output logic        [        Groups-1:0][NumSkews-1:0] probe_read_o,
    output logic                                           split_o,
    output logic                                           early_read_o,
    output logic                                           bank_try_o,
    output logic                                           bank_access_o,
    // the head enters T1, and reads the tags as it does
    output logic                                           go_o,
    output logic                                           read_o,
    output logic                                           stop_o
);

  // RESET
  logic rst_n;

  cb_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned Sets = Cfg.TagSets;
  localparam int unsigned Banks = Cfg.TagBanks;
  localparam int unsigned BankWidth = $clog2(Banks);
  localparam set_t SetMask = set_t'(Sets - 1);
  localparam int unsigned GroupOld = 0;
  localparam int unsigned GroupNew = 1;

  // After the conflict stops the buffer, each op already in T1 to D3 can still
  // post up to two writes (a relocation moves one tag and clears another), as
  // can every invalidation waiting in cb_data and the two in cb_tag_inv. The
  // buffer therefore stops while fewer free entries remain than that bound.
  localparam int unsigned OpsPastFront = 7;
  localparam int unsigned WritesPerOp = 2;
  localparam int unsigned TinvBacklog = 4;  // invalidations cb_data may hold back
  localparam int unsigned TinvStages = 2;
  localparam int unsigned WbufHoldLevel =
      WbufDepth - WritesPerOp * OpsPastFront - TinvBacklog - TinvStages;

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [BankWidth-1:0] bank_of(set_t set);
    return set[BankWidth-1:0];
  endfunction

  function automatic logic reads_tags(op_kind_e kind);
    return kind inside {OpRead, OpWrite, OpStash, OpInstall, OpMaintAddr, OpWalk, OpReloc};
  endfunction

  // Installs declare their candidate sets. A relocation declares its old set
  // and both new candidate sets until its writes are posted from K.
  function automatic logic declares(cb_pipe_t stage, logic dual, logic skew, set_t set);
    if (!stage.valid) return 1'b0;
    unique case (stage.op.kind)
      OpInstall: return (dual ? stage.nidx[skew] : stage.idx[skew]) == set;
      OpReloc:
      return stage.nidx[skew] == set || (stage.op.tloc.skew == skew && stage.op.tloc.set == set);
      default: return 1'b0;
    endcase
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // PROBES
  // A lookup reads its old-key sets, and during a rekey also its next-key
  // sets. An install reads the sets it may go to. A walk-read reads one old
  // set, and a relocation its old set and both next-key sets.
  logic head_reads;
  logic [Groups-1:0][NumSkews-1:0] probe_en;
  set_t [Groups-1:0][NumSkews-1:0] probe_set;

  assign head_reads = head_i.valid && reads_tags(head_i.op.kind);

  always_comb begin
    for (int unsigned skew = 0; skew < NumSkews; skew++) begin
      head_set_o[skew] = head_i.idx[skew] & SetMask;
      probe_set[GroupOld][skew] = head_i.idx[skew] & SetMask;
      probe_set[GroupNew][skew] = head_i.nidx[skew] & SetMask;
      probe_skew_o[GroupOld][skew] = skew[0];
      probe_skew_o[GroupNew][skew] = skew[0];
    end
    probe_en = '0;
    unique case (head_i.op.kind)
      OpWalk, OpReloc: begin
        probe_en[GroupOld][head_i.op.tloc.skew]  = 1'b1;
        probe_set[GroupOld][head_i.op.tloc.skew] = head_i.op.tloc.set & SetMask;
        if (head_i.op.kind == OpReloc) probe_en[GroupNew] = '1;
      end
      OpInstall: begin
        if (rekey_mode_i) probe_en[GroupNew] = '1;
        else probe_en[GroupOld] = '1;
      end
      default: begin
        probe_en[GroupOld] = '1;
        if (rekey_mode_i) probe_en[GroupNew] = '1;
      end
    endcase
    if (!head_reads) probe_en = '0;
  end

  assign probe_en_o  = probe_en;
  assign probe_set_o = probe_set;

  // SPLIT READS
  // Old and new sets of one skew in the same bank but different rows take two
  // reads. The old sets are read first while the head waits, and their codes
  // are kept until the op enters T1 with the new sets.
  logic [NumSkews-1:0] split_skew;
  logic split;
  logic phase_q;  // old sets of the head already read
  logic [Groups-1:0] read_group;
  logic [Groups-1:0][NumSkews-1:0] probe_read;

  always_comb begin
    for (int unsigned skew = 0; skew < NumSkews; skew++) begin
      split_skew[skew] = probe_en[GroupOld][skew] && probe_en[GroupNew][skew] &&
          bank_of(probe_set[GroupOld][skew]) == bank_of(probe_set[GroupNew][skew]) &&
          probe_set[GroupOld][skew] != probe_set[GroupNew][skew];
    end
  end

  assign split = |split_skew;
  assign split_o = split;

  // The old sets are read unless their half of a split read is done. The split
  // itself is left out of this select because phase_q is only set on a split,
  // and so the bank addresses do not wait for the set compare.
  assign read_group[GroupOld] = !phase_q;
  assign read_group[GroupNew] = !split || phase_q;

  always_comb begin
    for (int unsigned group = 0; group < Groups; group++) begin
      probe_read[group] = probe_en[group] & {NumSkews{read_group[group]}};
    end
  end

  assign probe_read_o = probe_read;

  // RELOCATIONS PAST T3
  // Relocations in K1 and in the K register still declare their sets.
  typedef struct packed {
    logic                valid;
    cb_tag_loc_t         tloc;
    set_t [NumSkews-1:0] nidx;
  } reloc_shadow_t;

  reloc_shadow_t k1_reloc_q;
  reloc_shadow_t kreg_reloc_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      k1_reloc_q   <= '0;
      kreg_reloc_q <= '0;
    end else if (!hold_back_i) begin
      k1_reloc_q <= '{
          valid: t3_i.valid && t3_i.op.kind == OpReloc,
          tloc: t3_i.op.tloc,
          nidx: t3_i.nidx
      };
      kreg_reloc_q <= k1_reloc_q;
    end
  end

  function automatic logic shadow_declares(reloc_shadow_t shadow, logic skew, set_t set);
    return shadow.valid &&
        (shadow.nidx[skew] == set || (shadow.tloc.skew == skew && shadow.tloc.set == set));
  endfunction

  // CONFLICT
  logic [Groups-1:0][NumSkews-1:0] bank_busy;
  logic [Groups-1:0][NumSkews-1:0] declared;
  logic [Groups-1:0][NumSkews-1:0] tinv_pending;
  logic wbuf_near_full;
  logic read_stall;
  logic stop;
  logic early_read;

  always_comb begin
    for (int unsigned group = 0; group < Groups; group++) begin
      for (int unsigned skew = 0; skew < NumSkews; skew++) begin
        set_t set;
        set = probe_set[group][skew];
        bank_busy[group][skew] = probe_read[group][skew] &&
            ((tinv_read_i && tinv_read_loc_i.skew == skew[0] &&
              bank_of(tinv_read_loc_i.set) == bank_of(set)) ||
            (wbuf_pop_i && wbuf_head_loc_i.skew == skew[0] &&
             bank_of(wbuf_head_loc_i.set) == bank_of(set)));
        declared[group][skew] = probe_en[group][skew] && (
            declares(t1_i, rekey_mode_i, skew[0], set) || declares(t2_i, rekey_mode_i, skew[0], set)
                || declares(t3_i, rekey_mode_i, skew[0], set) || shadow_declares(
                k1_reloc_q, skew[0], set) || shadow_declares(kreg_reloc_q, skew[0], set));
        tinv_pending[group][skew] = probe_en[group][skew] && tinv_pending_i &&
            tinv_pending_loc_i.skew == skew[0] && tinv_pending_loc_i.set == set;
      end
    end
  end

  assign wbuf_near_full = wbuf_count_i >= WbufCountWidth'(WbufHoldLevel);
  assign read_stall = head_reads && ((|bank_busy) || (|declared) ||
      (|(wbuf_probe_hit_i & probe_en)) || (|tinv_pending) || draw_short_i);
  assign stop = init_busy_i || wbuf_near_full || read_stall || (head_reads && split && !phase_q);
  assign stop_o = stop;

  assign early_read = head_reads && split && !phase_q && !hold_back_i && !init_busy_i &&
      !wbuf_near_full && !read_stall;
  assign early_read_o = early_read;
  assign go_o = head_i.valid && !hold_back_i && !stop;
  assign read_o = go_o && head_reads;
  assign bank_access_o = read_o || early_read;

  // The banks are read for the head whether or not it advances, which keeps
  // the conflict off the RAM address path. A read that is not used is made
  // again, and only the cycle after an advance takes the data.
  assign bank_try_o = head_reads && !init_busy_i;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= 1'b0;
    end else if (early_read) begin
      phase_q <= 1'b1;
    end else if (go_o) begin
      phase_q <= 1'b0;
    end
  end

  // ASSERTIONS
  split_read_completes_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) phase_q |-> head_reads && split);

  read_after_posted_writes_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      bank_access_o |-> !(|(wbuf_probe_hit_i & probe_en)) && !(|tinv_pending) && !(|declared));

  walk_outside_rekey_never_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      head_reads && (head_i.op.kind inside {OpWalk, OpReloc}) |-> rekey_mode_i);

  stopped_during_init_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) init_busy_i |-> stop_o);

  if (WbufDepth <= WritesPerOp * OpsPastFront + TinvBacklog + TinvStages) begin : g_size_check
    $error("cb_tag_probe: the write buffer cannot cover the ops past the front");
  end

endmodule
