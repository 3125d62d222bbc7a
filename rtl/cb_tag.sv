// Skewed tag store of one slice, pipeline stages T1 to T3.
module cb_tag
  import cb_pkg::*;
#(
    parameter cb_cfg_t Cfg = CbCfgFull
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  cb_pipe_t                c11_i,
    input  logic                    hold_back_i,
    output logic                    hold_front_o,
    output cb_pipe_t                t3_o,
    input  logic         [WayW-1:0] rsv_ways_i,
    input  logic                    epoch_i,
    input  logic                    rekey_mode_i,
    input  logic                    sys_avail_i,
    input  rand_t                   sys_draw_i,
    output logic                    sys_pop_o,
    input  logic                    rand_key_load_i,
    // invalidation: answered two cycles after the request, in any cycle
    input  cb_tinv_req_t            tinv_req_i,
    output cb_tinv_rsp_t            tinv_rsp_o,
    output logic                    init_done_o,
    output logic                    sae_o,
    output cb_err_evt_t             err_o,
    output logic                    ecc_corr_o,
    // rekey
    // verilator lint_off UNUSEDSIGNAL
    // Only a relocation's act, SAE flag, locations, line and data line are used.
    input  cb_pipe_t                k_i,
    // verilator lint_on UNUSEDSIGNAL
    output cb_walk_rsp_t            walk_rsp_o,
    output logic                    empty_o      // no op in T1 to T3
);

  // SIZES
  localparam int unsigned Ways = Cfg.BaseWays + Cfg.ReserveWays;
  localparam int unsigned Sets = Cfg.TagSets;
  localparam int unsigned Banks = Cfg.TagBanks;
  localparam int unsigned Rows = Sets / Banks;
  localparam int unsigned SetIndexWidth = $clog2(Sets);
  localparam int unsigned BankWidth = $clog2(Banks);
  localparam int unsigned RowWidth = $clog2(Rows);
  localparam int unsigned EntryWidth = $bits(cb_tag_entry_t);
  localparam int unsigned CheckWidth = secded_check_width(EntryWidth);
  localparam int unsigned CodeWidth = EntryWidth + CheckWidth;
  localparam int unsigned WayIndexWidth = $clog2(Ways);
  localparam set_t SetMask = set_t'(Sets - 1);

  // Probe groups: old-key sets, and next-key sets during a rekey
  localparam int unsigned Groups = 2;
  localparam int unsigned GroupOld = 0;
  localparam int unsigned GroupNew = 1;
  localparam int unsigned Probes = Groups * NumSkews;
  localparam int unsigned DeferLevel = Ways - 2;  // 12 of 14 at full size
  localparam int unsigned WayCountWidth = $clog2(Ways + 1);

  // After the front holds, each op already in T1 to D3 can still post up to two
  // writes (a relocation moves one tag and clears another), as can every
  // invalidation waiting in cb_data and the two in this unit. The front therefore
  // holds while fewer free entries remain than that bound.
  localparam int unsigned OpsPastFront = 7;
  localparam int unsigned WritesPerOp = 2;
  localparam int unsigned TinvBacklog = 4;  // invalidations cb_data may hold back
  localparam int unsigned TinvStages = 2;
  localparam int unsigned WbufDepth = 32;
  localparam int unsigned WbufLanes = 4;
  localparam int unsigned WbufHoldLevel =
      WbufDepth - WritesPerOp * OpsPastFront - TinvBacklog - TinvStages;
  localparam int unsigned WbufCountWidth = $clog2(WbufDepth + 1);

  // Three draws cover installs in C11, T1 and T2, and the fourth lets the
  // store refill while they are held.
  localparam int unsigned DrawDepth = 4;
  localparam int unsigned DrawCountWidth = $clog2(DrawDepth + 1);

  // The helpers read a few fields of a set or pipe struct.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [RowWidth-1:0] row_of(set_t set);
    return RowWidth'(set >> BankWidth);
  endfunction

  function automatic logic [BankWidth-1:0] bank_of(set_t set);
    return set[BankWidth-1:0];
  endfunction

  function automatic logic reads_tags(op_kind_e kind);
    return kind inside {OpRead, OpWrite, OpStash, OpInstall, OpMaintAddr, OpWalk, OpReloc};
  endfunction

  // Installs declare their candidate sets. A relocation declares its old set and
  // both new candidate sets until its writes are posted from K.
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

  function automatic logic [31:0] tag_where(cb_tag_loc_t loc);
    return {15'b0, loc.skew, loc.set, loc.way};
  endfunction

  // PIPELINE REGISTERS
  cb_pipe_t t1_q;
  logic t1_read_q;
  cb_pipe_t t2_q;
  logic t2_read_q;
  cb_tag_entry_t [Groups-1:0][NumSkews-1:0][Ways-1:0] t2_entry_q;
  logic [Groups-1:0][NumSkews-1:0][Ways-1:0] t2_uncorr_q;
  set_t [Groups-1:0][NumSkews-1:0] t2_set_q;
  logic t2_corr_q;
  cb_pipe_t t3_q;
  logic t3_epoch_q;
  logic t3_corr_q;
  logic t3_err_q;
  logic [31:0] t3_where_q;

  // BANK PORTS
  logic [NumSkews-1:0][Banks-1:0] bank_req;
  logic [NumSkews-1:0][Banks-1:0] bank_we;
  logic [NumSkews-1:0][Banks-1:0][Ways-1:0] bank_way_en;
  logic [NumSkews-1:0][Banks-1:0][RowWidth-1:0] bank_row;
  logic [NumSkews-1:0][Banks-1:0][Ways-1:0][CodeWidth-1:0] bank_rdata;
  logic [CodeWidth-1:0] write_code;

  // INIT WALK
  logic init_busy_q;
  logic [RowWidth-1:0] init_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_busy_q <= 1'b1;
      init_row_q  <= '0;
    end else if (init_busy_q) begin
      init_row_q <= init_row_q + 1'b1;
      if (init_row_q == RowWidth'(Rows - 1)) begin
        init_busy_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !init_busy_q;

  // INVALIDATION READ
  logic tinv_read;
  cb_tinv_req_t tinv_q;

  assign tinv_read = tinv_req_i.valid && !init_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tinv_q <= '0;
    end else begin
      tinv_q.valid <= tinv_read;
      if (tinv_read) begin
        tinv_q.loc       <= tinv_req_i.loc;
        tinv_q.line      <= tinv_req_i.line;
        tinv_q.force_inv  <= tinv_req_i.force_inv;
        tinv_q.check_addr <= tinv_req_i.check_addr;
        tinv_q.addr       <= tinv_req_i.addr;
        tinv_q.keep       <= tinv_req_i.keep;
      end
    end
  end

  // WRITE BUFFER
  logic [WbufLanes-1:0] wbuf_push;
  cb_tag_loc_t [WbufLanes-1:0] wbuf_push_loc;
  cb_tag_entry_t [WbufLanes-1:0] wbuf_push_entry;
  logic wbuf_pop;
  logic wbuf_head_valid;
  cb_tag_loc_t wbuf_head_loc;
  cb_tag_entry_t wbuf_head_entry;
  logic [WbufCountWidth-1:0] wbuf_count;
  logic wbuf_find_hit;
  cb_tag_entry_t wbuf_find_entry;
  set_t [NumSkews-1:0] c11_set;
  logic [Groups-1:0][NumSkews-1:0] probe_en;
  set_t [Groups-1:0][NumSkews-1:0] probe_set;
  logic [Groups-1:0][NumSkews-1:0] probe_skew;
  logic [Groups-1:0][NumSkews-1:0] wbuf_probe_hit;

  cb_tag_wbuf #(
      .Depth (WbufDepth),
      .Lanes (WbufLanes),
      .Probes(Probes)
  ) u_wbuf (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (wbuf_push),
      .push_loc_i  (wbuf_push_loc),
      .push_entry_i(wbuf_push_entry),
      .pop_i       (wbuf_pop),
      .head_valid_o(wbuf_head_valid),
      .head_loc_o  (wbuf_head_loc),
      .head_entry_o(wbuf_head_entry),
      .count_o     (wbuf_count),
      .find_loc_i  (tinv_q.loc),
      .find_hit_o  (wbuf_find_hit),
      .find_entry_o(wbuf_find_entry),
      .probe_skew_i(probe_skew),
      .probe_set_i (probe_set),
      .probe_hit_o (wbuf_probe_hit)
  );

  // The head retires unless an invalidation reads its bank this cycle.
  assign wbuf_pop = wbuf_head_valid && !(tinv_read && tinv_req_i.loc.skew == wbuf_head_loc.skew &&
      tinv_req_i.loc.set[BankWidth-1:0] == wbuf_head_loc.set[BankWidth-1:0]);

  cb_secded_enc #(
      .DataWidth(EntryWidth)
  ) u_write_enc (
      .data_i(init_busy_q ? '0 : wbuf_head_entry),
      .code_o(write_code)
  );

  // INVALIDATION CHECK
  // A posted write to the same location is newer than the RAM, so it is used
  // instead. Writes posted in the same cycle as this one come after it.
  logic [CodeWidth-1:0] tinv_code;
  cb_tag_entry_t tinv_ram_entry;
  logic tinv_ram_corr;
  logic tinv_ram_uncorr;
  cb_tag_entry_t tinv_entry;
  logic tinv_uncorr;
  logic tinv_corr;
  logic tinv_match;
  logic tinv_write;
  cb_tinv_rsp_t tinv_rsp_q;
  logic tinv_corr_q;

  // The read's bank and way are kept one-hot, so the code is picked without a
  // decode. Decoder inputs are held at zero while unused, which also keeps
  // unknown RAM outputs out of simulation before the first read.
  logic [NumSkews-1:0][Banks-1:0] tinv_bank_q;
  logic [Ways-1:0] tinv_way_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tinv_bank_q <= '0;
      tinv_way_q  <= '0;
    end else begin
      tinv_bank_q <= '0;
      tinv_way_q  <= '0;
      if (tinv_read) begin
        tinv_bank_q[tinv_req_i.loc.skew][tinv_req_i.loc.set[BankWidth-1:0]] <= 1'b1;
        tinv_way_q[WayIndexWidth'(tinv_req_i.loc.way)] <= 1'b1;
      end
    end
  end

  always_comb begin
    tinv_code = '0;
    for (int unsigned skew = 0; skew < NumSkews; skew++) begin
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        for (int unsigned way = 0; way < Ways; way++) begin
          if (tinv_bank_q[skew][bank] && tinv_way_q[way]) begin
            tinv_code = tinv_code | bank_rdata[skew][bank][way];
          end
        end
      end
    end
  end

  cb_secded_dec #(
      .DataWidth(EntryWidth)
  ) u_tinv_dec (
      .code_i         (tinv_code),
      .data_o         (tinv_ram_entry),
      .corrected_o    (tinv_ram_corr),
      .uncorrectable_o(tinv_ram_uncorr)
  );

  assign tinv_entry = wbuf_find_hit ? wbuf_find_entry : tinv_ram_entry;
  assign tinv_uncorr = !wbuf_find_hit && tinv_ram_uncorr;
  assign tinv_corr = !wbuf_find_hit && tinv_ram_corr;
  assign tinv_match = !tinv_uncorr && tinv_entry.valid && tinv_entry.fwd == tinv_q.line &&
      (!tinv_q.check_addr || tinv_entry.line == tinv_q.addr);
  assign tinv_write  = tinv_q.valid && !tinv_q.keep &&
      (tinv_uncorr || (tinv_entry.valid && (tinv_match || tinv_q.force_inv)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tinv_rsp_q  <= '0;
      tinv_corr_q <= 1'b0;
    end else begin
      tinv_rsp_q.valid <= tinv_q.valid;
      tinv_corr_q      <= tinv_q.valid && tinv_corr;
      if (tinv_q.valid) begin
        tinv_rsp_q.entry  <= tinv_entry;
        tinv_rsp_q.uncorr <= tinv_uncorr;
        tinv_rsp_q.match  <= tinv_match;
      end
    end
  end

  assign tinv_rsp_o = tinv_rsp_q;

  // POSTED WRITES
  // Lanes in age order: invalidations, the relocation leaving K (old entry
  // cleared, then the new one written), and the install leaving T3. A relocation
  // that stays in its own way writes both to one location, and the younger wins.
  logic reloc_post;

  assign reloc_post = k_i.valid && k_i.act == ActReloc && !hold_back_i;

  assign wbuf_push[0] = tinv_write;
  assign wbuf_push_loc[0] = tinv_q.loc;
  assign wbuf_push_entry[0] = '0;

  assign wbuf_push[1] = reloc_post;
  assign wbuf_push_loc[1] = k_i.op.tloc;
  assign wbuf_push_entry[1] = '0;

  assign wbuf_push[2] = reloc_post && !k_i.sae;
  assign wbuf_push_loc[2] = k_i.ins_loc;
  assign wbuf_push_entry[2] = '{valid: 1'b1, epoch: !epoch_i, line: k_i.op.line, fwd: k_i.op.dline};

  assign wbuf_push[3] = t3_q.valid && t3_q.op.kind == OpInstall && t3_q.ins_valid && !hold_back_i;
  assign wbuf_push_loc[3] = t3_q.ins_loc;
  assign wbuf_push_entry[3] = '{
          valid: 1'b1,
          epoch: t3_epoch_q,
          line: t3_q.op.line,
          fwd: t3_q.op.dline
      };

  // SYSTEM DRAWS
  // Prefetched draws sit in a shift store with the head in entry 0. A RAND_KEY
  // load keeps only the draws owed to the installs that T1 and T2 will hold next,
  // so every later SAE uses a draw of the new key. An install held in C11 is
  // counted as if it advanced, which keeps the front stall off the store.
  logic draw_full;
  logic draw_empty;
  logic draw_pop;
  logic [DrawCountWidth-1:0] draw_count;
  rand_t [DrawDepth-1:0] draw_q;
  logic [DrawCountWidth-1:0] draw_keep;
  logic [DrawCountWidth-1:0] draw_base;

  assign draw_full  = draw_count == DrawCountWidth'(DrawDepth);
  assign draw_empty = draw_count == '0;
  assign sys_pop_o  = sys_avail_i && !draw_full && !rand_key_load_i;

  always_comb begin
    draw_base = draw_count - DrawCountWidth'(draw_pop);
    if (rand_key_load_i && draw_base > draw_keep) draw_base = draw_keep;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      draw_count <= '0;
    end else begin
      draw_count <= draw_base + DrawCountWidth'(sys_pop_o);
    end
  end

  always_ff @(posedge clk_i) begin
    if (draw_pop) begin
      for (int unsigned entry = 0; entry + 1 < DrawDepth; entry++) begin
        draw_q[entry] <= draw_q[entry+1];
      end
    end
    if (sys_pop_o) draw_q[draw_base[DrawCountWidth-2:0]] <= sys_draw_i;
  end

  // PROBES
  // A lookup reads its old-key sets, and during a rekey also its next-key sets.
  // An install reads the sets it may go to. A walk-read reads one old set, and a
  // relocation its old set and both next-key sets.
  logic c11_reads;
  logic c11_install;

  assign c11_reads   = c11_i.valid && reads_tags(c11_i.op.kind);
  assign c11_install = c11_i.valid && c11_i.op.kind == OpInstall;

  always_comb begin
    for (int unsigned skew = 0; skew < NumSkews; skew++) begin
      c11_set[skew] = c11_i.idx[skew] & SetMask;
      probe_set[GroupOld][skew] = c11_set[skew];
      probe_set[GroupNew][skew] = c11_i.nidx[skew] & SetMask;
      probe_skew[GroupOld][skew] = skew[0];
      probe_skew[GroupNew][skew] = skew[0];
    end
    probe_en = '0;
    unique case (c11_i.op.kind)
      OpWalk, OpReloc: begin
        probe_en[GroupOld][c11_i.op.tloc.skew]  = 1'b1;
        probe_set[GroupOld][c11_i.op.tloc.skew] = c11_i.op.tloc.set & SetMask;
        if (c11_i.op.kind == OpReloc) probe_en[GroupNew] = '1;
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
    if (!c11_reads) probe_en = '0;
  end

  // SPLIT READS
  // Old and new sets of one skew in the same bank but different rows take two
  // reads. The old sets are read first while C11 holds, and their codes are kept
  // until the op enters T1 with the new sets.
  logic [NumSkews-1:0] split_skew;
  logic split;
  logic phase_q;  // old sets of the op in C11 already read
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
  assign read_group[GroupOld] = !split || !phase_q;
  assign read_group[GroupNew] = !split || phase_q;

  always_comb begin
    for (int unsigned group = 0; group < Groups; group++) begin
      probe_read[group] = probe_en[group] & {NumSkews{read_group[group]}};
    end
  end

  // FRONT STALL
  logic [Groups-1:0][NumSkews-1:0] bank_busy;
  logic [Groups-1:0][NumSkews-1:0] declared;
  logic [Groups-1:0][NumSkews-1:0] tinv_pending;
  logic [DrawCountWidth-1:0] installs_ahead;
  logic draw_short;
  logic read_stall;
  logic front_stall;
  logic early_read;
  logic c11_go;
  logic c11_read;
  logic bank_access;
  logic bank_try;

  typedef struct packed {
    logic                valid;
    cb_tag_loc_t         tloc;
    set_t [NumSkews-1:0] nidx;
  } reloc_shadow_t;

  // Relocations in K1 and in the K register still declare their sets
  reloc_shadow_t k1_reloc_q;
  reloc_shadow_t kreg_reloc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      k1_reloc_q   <= '0;
      kreg_reloc_q <= '0;
    end else if (!hold_back_i) begin
      k1_reloc_q <= '{
          valid: t3_q.valid && t3_q.op.kind == OpReloc,
          tloc: t3_q.op.tloc,
          nidx: t3_q.nidx
      };
      kreg_reloc_q <= k1_reloc_q;
    end
  end

  function automatic logic shadow_declares(reloc_shadow_t shadow, logic skew, set_t set);
    return shadow.valid &&
        (shadow.nidx[skew] == set || (shadow.tloc.skew == skew && shadow.tloc.set == set));
  endfunction

  always_comb begin
    for (int unsigned group = 0; group < Groups; group++) begin
      for (int unsigned skew = 0; skew < NumSkews; skew++) begin
        set_t set;
        set = probe_set[group][skew];
        bank_busy[group][skew] = probe_read[group][skew] &&
            ((tinv_read && tinv_req_i.loc.skew == skew[0] &&
              bank_of(tinv_req_i.loc.set) == bank_of(set)) ||
             (wbuf_pop && wbuf_head_loc.skew == skew[0] &&
              bank_of(wbuf_head_loc.set) == bank_of(set)));
        declared[group][skew] = probe_en[group][skew] &&
            (declares(t1_q, rekey_mode_i, skew[0], set) ||
             declares(t2_q, rekey_mode_i, skew[0], set) ||
             declares(t3_q, rekey_mode_i, skew[0], set) ||
             shadow_declares(k1_reloc_q, skew[0], set) ||
             shadow_declares(kreg_reloc_q, skew[0], set));
        tinv_pending[group][skew] = probe_en[group][skew] && tinv_q.valid &&
            tinv_q.loc.skew == skew[0] && tinv_q.loc.set == set;
      end
    end
  end

  // Each install in T1 or T2 may still take one prefetched draw at its SAE.
  assign installs_ahead = DrawCountWidth'(t1_q.valid && t1_q.op.kind == OpInstall) +
      DrawCountWidth'(t2_q.valid && t2_q.op.kind == OpInstall);
  assign draw_short = c11_install && (draw_count <= installs_ahead);
  assign draw_keep = hold_back_i ? installs_ahead :
      DrawCountWidth'(t1_q.valid && t1_q.op.kind == OpInstall) + DrawCountWidth'(c11_install);

  assign read_stall = c11_reads && ((|bank_busy) || (|declared) || (|(wbuf_probe_hit & probe_en)) ||
      (|tinv_pending) || draw_short);
  assign front_stall = init_busy_q || (wbuf_count >= WbufCountWidth'(WbufHoldLevel)) ||
      read_stall || (c11_reads && split && !phase_q);
  assign hold_front_o = hold_back_i || front_stall;

  assign early_read = c11_reads && split && !phase_q && !hold_back_i && !init_busy_q &&
      (wbuf_count < WbufCountWidth'(WbufHoldLevel)) && !read_stall;
  assign c11_go = c11_i.valid && !hold_back_i && !front_stall;
  assign c11_read = c11_go && c11_reads;
  assign bank_access = c11_read || early_read;

  // The banks are read for the op in C11 whether or not it advances, which
  // keeps the stall logic off the RAM address path. A read that is not used is
  // made again, and only the cycle after an advance takes the data.
  assign bank_try = c11_reads && !init_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= 1'b0;
    end else if (early_read) begin
      phase_q <= 1'b1;
    end else if (c11_go) begin
      phase_q <= 1'b0;
    end
  end

  // BANKS
  for (genvar skew = 0; skew < NumSkews; skew++) begin : g_skew
    for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
      logic tinv_here;
      logic head_here;
      logic drain_here;
      logic read_old;
      logic read_new;
      logic read_here;
      logic other_req;
      logic other_we;
      logic [Ways-1:0] other_way_en;
      logic [RowWidth-1:0] other_row;

      assign tinv_here = tinv_read && tinv_req_i.loc.skew == 1'(skew) &&
          tinv_req_i.loc.set[BankWidth-1:0] == BankWidth'(bank);
      assign head_here = wbuf_head_valid && wbuf_head_loc.skew == 1'(skew) &&
          wbuf_head_loc.set[BankWidth-1:0] == BankWidth'(bank);
      assign drain_here = head_here && !tinv_here;

      assign read_old = bank_try && probe_read[GroupOld][skew] &&
          bank_of(probe_set[GroupOld][skew]) == BankWidth'(bank);
      assign read_new = bank_try && probe_read[GroupNew][skew] &&
          bank_of(probe_set[GroupNew][skew]) == BankWidth'(bank);
      assign read_here = read_old || read_new;

      // Priority: init walk, invalidation read, posted write, lookup read. The
      // invalidation, which arrives late in the cycle, is the last select before
      // the RAM, and the init walk never meets one.
      always_comb begin
        other_req    = 1'b0;
        other_we     = 1'b0;
        other_way_en = '0;
        other_row    = read_old ? row_of(probe_set[GroupOld][skew]) :
            row_of(probe_set[GroupNew][skew]);
        if (init_busy_q) begin
          other_req    = 1'b1;
          other_we     = 1'b1;
          other_way_en = '1;
          other_row    = init_row_q;
        end else if (head_here) begin
          other_req    = 1'b1;
          other_we     = 1'b1;
          other_way_en = Ways'(1) << wbuf_head_loc.way;
          other_row    = row_of(wbuf_head_loc.set);
        end else if (read_here) begin
          other_req    = 1'b1;
          other_way_en = '1;
        end
      end

      assign bank_req[skew][bank] = tinv_here || other_req;
      assign bank_we[skew][bank] = !tinv_here && other_we;
      assign bank_way_en[skew][bank] = tinv_here ? Ways'(1) << tinv_req_i.loc.way : other_way_en;
      assign bank_row[skew][bank] = tinv_here ? row_of(tinv_req_i.loc.set) : other_row;

      cb_tag_bank #(
          .Depth    (Rows),
          .Ways     (Ways),
          .CodeWidth(CodeWidth)
      ) u_bank (
          .clk_i   (clk_i),
          .req_i   (bank_req[skew][bank]),
          .we_i    (bank_we[skew][bank]),
          .way_en_i(bank_way_en[skew][bank]),
          .row_i   (bank_row[skew][bank]),
          .wdata_i (write_code),
          .rdata_o (bank_rdata[skew][bank])
      );

      access_names_ways_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          bank_req[skew][bank] |-> bank_way_en[skew][bank] != '0);

      write_one_or_all_ways_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          bank_req[skew][bank] && bank_we[skew][bank] |->
          $onehot(
          bank_way_en[skew][bank]
      ) || (&bank_way_en[skew][bank]));

      drain_when_popped_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          drain_here == (wbuf_pop && head_here));

      one_access_per_bank_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
          {tinv_here, drain_here, read_here && bank_access}
      ) && !(init_busy_q && (tinv_here || read_here)));
    end
  end

  // T1
  logic [Groups-1:0][NumSkews-1:0] t1_en_q;
  set_t [Groups-1:0][NumSkews-1:0] t1_set_q;
  logic t1_split_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t1_q       <= '0;
      t1_read_q  <= 1'b0;
      t1_en_q    <= '0;
      t1_set_q   <= '0;
      t1_split_q <= 1'b0;
    end else if (!hold_back_i) begin
      t1_q       <= c11_i;
      t1_q.valid <= c11_go;
      t1_q.idx   <= c11_set;
      t1_read_q  <= c11_read;
      t1_en_q    <= c11_read ? probe_en : '0;
      t1_set_q   <= probe_set;
      t1_split_q <= split;
    end
  end

  // Old-set codes of a split read, taken in the cycle after their read
  logic pre_fresh_q;
  logic [NumSkews-1:0][Ways-1:0][CodeWidth-1:0] pre_code_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_fresh_q <= 1'b0;
    end else begin
      pre_fresh_q <= early_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pre_fresh_q) begin
      for (int unsigned skew = 0; skew < NumSkews; skew++) begin
        pre_code_q[skew] <= bank_rdata[skew][bank_of(probe_set[GroupOld][skew])];
      end
    end
  end

  // T2: DECODE
  // The RAM outputs are fresh only in the first cycle of T1. An invalidation
  // may read a bank while T1 is frozen, so the decoded sets are saved in that
  // first cycle and used until T1 advances.
  logic t1_fresh_q;
  logic [Groups-1:0][NumSkews-1:0][Ways-1:0][CodeWidth-1:0] t1_code;
  cb_tag_entry_t [Groups-1:0][NumSkews-1:0][Ways-1:0] t1_live_entry;
  logic [Groups-1:0][NumSkews-1:0][Ways-1:0] t1_live_corr;
  logic [Groups-1:0][NumSkews-1:0][Ways-1:0] t1_live_uncorr;
  cb_tag_entry_t [Groups-1:0][NumSkews-1:0][Ways-1:0] t1_saved_entry_q;
  logic [Groups-1:0][NumSkews-1:0][Ways-1:0] t1_saved_uncorr_q;
  logic t1_saved_corr_q;
  cb_tag_entry_t [Groups-1:0][NumSkews-1:0][Ways-1:0] t1_entry;
  logic [Groups-1:0][NumSkews-1:0][Ways-1:0] t1_uncorr;
  logic t1_corr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t1_fresh_q <= 1'b0;
    end else begin
      t1_fresh_q <= !hold_back_i && c11_read;
    end
  end

  always_comb begin
    for (int unsigned group = 0; group < Groups; group++) begin
      for (int unsigned skew = 0; skew < NumSkews; skew++) begin
        if (!t1_en_q[group][skew]) begin
          t1_code[group][skew] = '0;
        end else if (group == GroupOld && t1_split_q) begin
          t1_code[group][skew] = pre_code_q[skew];
        end else begin
          t1_code[group][skew] = t1_fresh_q ? bank_rdata[skew][bank_of(t1_set_q[group][skew])] : '0;
        end
      end
    end
  end

  for (genvar group = 0; group < Groups; group++) begin : g_decode_group
    for (genvar skew = 0; skew < NumSkews; skew++) begin : g_decode
      for (genvar way = 0; way < Ways; way++) begin : g_way
        cb_secded_dec #(
            .DataWidth(EntryWidth)
        ) u_dec (
            .code_i         (t1_code[group][skew][way]),
            .data_o         (t1_live_entry[group][skew][way]),
            .corrected_o    (t1_live_corr[group][skew][way]),
            .uncorrectable_o(t1_live_uncorr[group][skew][way])
        );
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t1_saved_entry_q  <= '0;
      t1_saved_uncorr_q <= '0;
      t1_saved_corr_q   <= 1'b0;
    end else if (t1_fresh_q && hold_back_i) begin
      t1_saved_entry_q  <= t1_live_entry;
      t1_saved_uncorr_q <= t1_live_uncorr;
      t1_saved_corr_q   <= |t1_live_corr;
    end
  end

  assign t1_entry  = t1_fresh_q ? t1_live_entry : t1_saved_entry_q;
  assign t1_uncorr = t1_fresh_q ? t1_live_uncorr : t1_saved_uncorr_q;
  assign t1_corr   = t1_fresh_q ? (|t1_live_corr) : t1_saved_corr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t2_q        <= '0;
      t2_read_q   <= 1'b0;
      t2_entry_q  <= '0;
      t2_uncorr_q <= '0;
      t2_set_q    <= '0;
      t2_corr_q   <= 1'b0;
    end else if (!hold_back_i) begin
      t2_q      <= t1_q;
      t2_read_q <= t1_read_q;
      t2_corr_q <= t1_read_q && t1_corr;
      t2_set_q  <= t1_set_q;
      if (t1_read_q) begin
        t2_entry_q  <= t1_entry;
        t2_uncorr_q <= t1_uncorr;
      end
    end
  end

  // T3: SELECT
  // The ways in use come from RSV_WAYS, which the register block drives across
  // the die. They are decoded and registered here, off the free-way counts.
  logic [WayW:0] usable_d;
  logic [WayW:0] usable_q;
  logic [Ways-1:0] usable_mask_q;

  assign usable_d = (WayW + 1)'(Cfg.BaseWays) +
      ((32'(rsv_ways_i) > Cfg.ReserveWays) ? (WayW + 1)'(Cfg.ReserveWays) : (WayW + 1)'(rsv_ways_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      usable_q      <= (WayW + 1)'(Ways);
      usable_mask_q <= '1;
    end else begin
      usable_q <= usable_d;
      for (int unsigned way = 0; way < Ways; way++) begin
        usable_mask_q[way] <= (WayW + 1)'(way) < usable_d;
      end
    end
  end

  // SAE CANDIDATE
  // Multiply-shift maps the head draw onto the 2W candidates. It is worked out a
  // cycle ahead for each draw that can be the next head, so the multiply stays
  // out of T3.
  localparam int unsigned CandWidth = $clog2(NumSkews * Ways + 1);

  function automatic logic [CandWidth-1:0] candidate(rand_t draw, logic [WayW:0] usable);
    logic [RandW+CandWidth-1:0] scaled;
    scaled = (RandW + CandWidth)'(draw) * (RandW + CandWidth)'({usable, 1'b0});
    return CandWidth'(scaled >> RandW);
  endfunction

  logic [CandWidth-1:0] head_candidate_q;

  always_ff @(posedge clk_i) begin
    if (sys_pop_o && draw_base == '0) begin
      head_candidate_q <= candidate(sys_draw_i, usable_d);
    end else if (draw_pop) begin
      head_candidate_q <= candidate(draw_q[1], usable_d);
    end else begin
      head_candidate_q <= candidate(draw_q[0], usable_d);
    end
  end

  // Tags of the current epoch are found only in old-key sets and tags of the next
  // epoch only in next-key sets, so a set read in both roles never matches twice.
  logic [Groups-1:0][NumSkews-1:0][Ways-1:0] sel_match;
  logic [Groups-1:0] sel_hit;
  logic [Groups-1:0] sel_hit_skew;
  way_t [Groups-1:0] sel_hit_way;
  line_idx_t [Groups-1:0] sel_hit_line;
  logic [Groups-1:0] sel_ins_skew;
  way_t [Groups-1:0] sel_ins_way;
  logic [Groups-1:0] sel_sae;
  line_addr_t [Groups-1:0] sel_sae_line;
  line_idx_t [Groups-1:0] sel_sae_dline;
  logic [Groups-1:0] group_epoch;
  logic t2_install;
  logic t2_reloc;
  logic t2_walk;
  logic place_group;

  assign group_epoch[GroupOld] = epoch_i;
  assign group_epoch[GroupNew] = !epoch_i;
  assign t2_install = t2_read_q && t2_q.op.kind == OpInstall;
  assign t2_reloc = t2_read_q && t2_q.op.kind == OpReloc;
  assign t2_walk = t2_read_q && t2_q.op.kind == OpWalk;
  assign place_group = rekey_mode_i;

  // The tie bit is gated because a bubble's payload is not reset and may be
  // unknown, which would reach the placement check.
  for (genvar group = 0; group < Groups; group++) begin : g_sel
    cb_tag_sel #(
        .BaseWays   (Cfg.BaseWays),
        .ReserveWays(Cfg.ReserveWays)
    ) u_sel (
        .entry_i    (t2_entry_q[group]),
        .uncorr_i   (t2_uncorr_q[group]),
        .line_i     (t2_q.op.line),
        .epoch_i    (group_epoch[group]),
        .usable_i     (usable_q),
        .usable_mask_i(usable_mask_q),
        .tie_i      ((t2_install || t2_reloc) && t2_q.op.tie),
        .victim_i     (head_candidate_q),
        .match_o    (sel_match[group]),
        .hit_o      (sel_hit[group]),
        .hit_skew_o (sel_hit_skew[group]),
        .hit_way_o  (sel_hit_way[group]),
        .hit_line_o (sel_hit_line[group]),
        .ins_skew_o (sel_ins_skew[group]),
        .ins_way_o  (sel_ins_way[group]),
        .sae_o      (sel_sae[group]),
        .sae_line_o (sel_sae_line[group]),
        .sae_dline_o(sel_sae_dline[group])
    );
  end

  assign draw_pop = t2_install && sel_sae[place_group] && !hold_back_i;

  // RELOCATION CHECK
  // The old entry must still hold the line the walk-read saw. The move is
  // deferred while both new sets are nearly full, except on the last pass. With
  // both new sets full it stays where it is when its old set is also a new
  // candidate. Otherwise it waits for a later pass, and on the last pass it
  // evicts its own line as an SAE.
  cb_tag_entry_t reloc_old;
  logic reloc_old_uncorr;
  logic reloc_still;
  logic [NumSkews-1:0][WayCountWidth-1:0] new_valid_count;
  logic reloc_full;
  logic reloc_defer;
  logic reloc_in_place;
  logic reloc_move;
  logic reloc_sae;
  cb_tag_loc_t reloc_loc;

  assign reloc_old = t2_entry_q[GroupOld][t2_q.op.tloc.skew][WayIndexWidth'(t2_q.op.tloc.way)];
  assign reloc_old_uncorr =
      t2_uncorr_q[GroupOld][t2_q.op.tloc.skew][WayIndexWidth'(t2_q.op.tloc.way)];
  assign reloc_still = t2_reloc && reloc_old.valid && !reloc_old_uncorr &&
      reloc_old.epoch == epoch_i && reloc_old.line == t2_q.op.line &&
      reloc_old.fwd == t2_q.op.dline;

  always_comb begin
    for (int unsigned skew = 0; skew < NumSkews; skew++) begin
      new_valid_count[skew] = '0;
      for (int unsigned way = 0; way < Ways; way++) begin
        new_valid_count[skew] += WayCountWidth'(t2_entry_q[GroupNew][skew][way].valid &&
                                                !t2_uncorr_q[GroupNew][skew][way]);
      end
    end
  end

  assign reloc_full = sel_sae[GroupNew];
  assign reloc_in_place = t2_set_q[GroupNew][t2_q.op.tloc.skew] == t2_q.op.tloc.set;
  assign reloc_defer = !t2_q.op.no_defer && ((reloc_full && !reloc_in_place) ||
      (new_valid_count[0] >= WayCountWidth'(DeferLevel) &&
       new_valid_count[1] >= WayCountWidth'(DeferLevel)));
  assign reloc_move = reloc_still && !reloc_defer;
  assign reloc_sae = reloc_move && reloc_full && !reloc_in_place;
  assign reloc_loc = reloc_full ? t2_q.op.tloc : '{
          skew: sel_ins_skew[GroupNew],
          set: t2_set_q[GroupNew][sel_ins_skew[GroupNew]],
          way: sel_ins_way[GroupNew]
      };

  // WALK ANSWER
  // The walker takes the set's current-epoch tags as the walk-read leaves T2.
  always_comb begin
    walk_rsp_o       = '0;
    walk_rsp_o.valid = t2_walk && !hold_back_i;
    walk_rsp_o.skew  = t2_q.op.tloc.skew;
    walk_rsp_o.set   = t2_q.op.tloc.set;
    for (int unsigned way = 0; way < Ways; way++) begin
      cb_tag_entry_t entry;
      entry = t2_entry_q[GroupOld][t2_q.op.tloc.skew][way];
      walk_rsp_o.ways[way] = entry.valid && entry.epoch == epoch_i &&
          !t2_uncorr_q[GroupOld][t2_q.op.tloc.skew][way];
      walk_rsp_o.line[way] = entry.line;
      walk_rsp_o.fwd[way] = entry.fwd;
    end
  end

  cb_pipe_t t3_d;
  cb_tag_loc_t t2_err_loc;

  always_comb begin
    t3_d            = t2_q;
    t3_d.hit        = 1'b0;
    t3_d.hit_loc    = '0;
    t3_d.hit_line   = '0;
    t3_d.tag_uncorr = 1'b0;
    t3_d.ins_valid  = 1'b0;
    t3_d.ins_loc    = '0;
    t3_d.sae        = 1'b0;
    t3_d.sae_loc    = '0;
    t3_d.sae_line   = '0;
    t3_d.sae_dline  = '0;
    if (t2_read_q) begin
      t3_d.tag_uncorr = |t2_uncorr_q;
    end
    if (t2_reloc) begin
      t3_d.hit       = reloc_still;
      t3_d.hit_loc   = t2_q.op.tloc;
      t3_d.hit_line  = t2_q.op.dline;
      t3_d.ins_valid = reloc_move;
      t3_d.ins_loc   = reloc_loc;
      if (reloc_sae) begin
        t3_d.sae       = 1'b1;
        t3_d.sae_loc   = t2_q.op.tloc;
        t3_d.sae_line  = t2_q.op.line;
        t3_d.sae_dline = t2_q.op.dline;
      end
    end else if (t2_read_q && !t2_walk) begin
      for (int unsigned group = 0; group < Groups; group++) begin
        if (sel_hit[group]) begin
          t3_d.hit     = 1'b1;
          t3_d.hit_loc = '{
              skew: sel_hit_skew[group],
              set: t2_set_q[group][sel_hit_skew[group]],
              way: sel_hit_way[group]
          };
          t3_d.hit_line = sel_hit_line[group];
        end
      end
    end
    if (t2_install) begin
      t3_d.ins_valid = 1'b1;
      t3_d.ins_loc = '{
          skew: sel_ins_skew[place_group],
          set: t2_set_q[place_group][sel_ins_skew[place_group]],
          way: sel_ins_way[place_group]
      };
      if (sel_sae[place_group]) begin
        t3_d.sae       = 1'b1;
        t3_d.sae_loc   = t3_d.ins_loc;
        t3_d.sae_line  = sel_sae_line[place_group];
        t3_d.sae_dline = sel_sae_dline[place_group];
      end
    end
  end

  // First uncorrectable entry, old sets before new, skew 0 and low ways first
  always_comb begin
    t2_err_loc = '0;
    for (int group = Groups - 1; group >= 0; group--) begin
      for (int skew = NumSkews - 1; skew >= 0; skew--) begin
        for (int way = Ways - 1; way >= 0; way--) begin
          if (t2_uncorr_q[group][skew][way]) begin
            t2_err_loc = '{skew: skew[0], set: t2_set_q[group][skew], way: WayW'(way)};
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t3_q       <= '0;
      t3_epoch_q <= 1'b0;
      t3_corr_q  <= 1'b0;
      t3_err_q   <= 1'b0;
      t3_where_q <= '0;
    end else if (!hold_back_i) begin
      t3_q       <= t3_d;
      t3_epoch_q <= place_group ? !epoch_i : epoch_i;
      t3_corr_q  <= t2_corr_q;
      t3_err_q   <= t2_read_q && (|t2_uncorr_q);
      t3_where_q <= tag_where(t2_err_loc);
    end
  end

  assign t3_o = t3_q;
  assign empty_o = !t1_q.valid && !t2_q.valid && !t3_q.valid;

  // EVENTS
  // An uncorrectable entry met by an invalidation is answered with uncorr and
  // reported by the requester, so err_o carries one event per op. Corrections
  // met by invalidations are owed when a lookup correction takes the cycle.
  logic t3_advance;
  logic [2:0] corr_owed_q;
  logic [3:0] corr_total;
  logic install_sae;
  logic reloc_sae_commit;
  logic [1:0] sae_owed_q;
  logic [2:0] sae_total;

  assign t3_advance = t3_q.valid && !hold_back_i;

  // An install's SAE counts as it leaves T3, a relocation's only once K has
  // kept it. When both fall in one cycle the second is signalled a cycle later.
  assign install_sae = t3_advance && t3_q.sae && t3_q.op.kind == OpInstall;
  assign reloc_sae_commit = reloc_post && k_i.sae;
  assign sae_total = 3'(sae_owed_q) + 3'(install_sae) + 3'(reloc_sae_commit);
  assign sae_o = sae_total != '0;

  assign err_o = '{valid: t3_advance && t3_err_q, kind: ErrTag, where: t3_where_q};

  assign corr_total = 4'(corr_owed_q) + 4'(t3_advance && t3_corr_q) + 4'(tinv_corr_q);
  assign ecc_corr_o = (corr_total != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_owed_q <= '0;
      sae_owed_q  <= '0;
    end else begin
      corr_owed_q <= (corr_total > 4'd8) ? 3'd7 : 3'(corr_total - 4'(ecc_corr_o));
      sae_owed_q  <= (sae_total > 3'd4) ? 2'd3 : 2'(sae_total - 3'(sae_o));
    end
  end

  // ASSERTIONS
  if (Banks < 2 || (1 << BankWidth) != Banks || Rows < 2 || (1 << SetIndexWidth) != Sets)
  begin : g_size_check
    $error("cb_tag needs a power-of-two set count and at least two banks of two rows");
  end

  back_hold_reaches_front_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_back_i |-> hold_front_o);

  front_held_during_init_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_busy_q |-> hold_front_o);

  tinv_after_init_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tinv_req_i.valid |-> init_done_o);

  tinv_location_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tinv_req_i.valid |-> 32'(tinv_req_i.loc.way) < Ways && (tinv_req_i.loc.set & ~SetMask) == '0);

  tinv_answer_latency_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tinv_read |-> ##2 tinv_rsp_o.valid);

  hit_in_one_way_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) t2_read_q |-> $onehot0(sel_match));

  install_line_absent_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) t2_install |-> !(|sel_hit));

  install_into_free_way_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      t2_install && !sel_sae[place_group] |->
      !t2_entry_q[place_group][sel_ins_skew[place_group]][WayIndexWidth'(sel_ins_way[place_group])].valid ||
      t2_uncorr_q[place_group][sel_ins_skew[place_group]][WayIndexWidth'(sel_ins_way[place_group])]);

  usable_ways_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(usable_q) >= Cfg.BaseWays && 32'(usable_q) <= Ways &&
      usable_mask_q == Ways'((32'd1 << usable_q) - 1));

  sae_candidate_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      t2_install && sel_sae[place_group] |-> 32'(head_candidate_q) < 2 * 32'(usable_q));

  sae_victim_usable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      t2_install && sel_sae[place_group] |-> 32'(sel_ins_way[place_group]) < 32'(usable_q));

  walk_outside_rekey_never_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      c11_reads && (c11_i.op.kind inside {OpWalk, OpReloc}) |-> rekey_mode_i);

  relocation_keeps_its_line_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      t2_reloc && reloc_still |-> !sel_hit[GroupNew]);

  split_read_completes_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) phase_q |-> c11_reads && split);

  sae_has_draw_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) draw_pop |-> !draw_empty);

  draws_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(draw_count) <= DrawDepth);

  sys_pop_when_available_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sys_pop_o |-> sys_avail_i);

  fresh_read_in_t1_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) t1_fresh_q |-> t1_read_q && t1_q.valid);

  saved_read_after_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) t1_read_q && !t1_fresh_q |-> $past(
      hold_back_i
  ));

  read_after_posted_writes_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_access |-> !(|(wbuf_probe_hit & probe_en)) && !(|tinv_pending) && !(|declared));

  install_leaves_with_placement_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      t3_q.valid && t3_q.op.kind == OpInstall |-> t3_q.ins_valid);

  known_outputs_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {hold_front_o, t3_o.valid, sae_o, err_o.valid, ecc_corr_o, tinv_rsp_o.valid}
  ));

endmodule
