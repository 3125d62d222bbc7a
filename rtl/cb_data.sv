// Data stages D1 to D3 of a slice: data and reverse-pointer banks, cluster map and free lines.
module cb_data
  import cb_pkg::*;
#(
    parameter cb_cfg_t Cfg = CbCfgFull
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  cb_pipe_t                        k_i,
    input  logic                            hold_back_i,
    output cb_pipe_t                        d3_o,
    input  cb_part_cfg_t  [   NumParts-1:0] part_cfg_i,
    input  logic          [MaxClusters-1:0] draining_i,
    output cb_free_cand_t [   NumParts-1:0] free_cand_o,
    output logic          [   NumParts-1:0] free_any_o,
    input  logic          [   ClusterW-1:0] walk_cluster_i,    // free-bitmap word for maintenance
    input  logic          [            4:0] walk_word_i,
    output logic          [           31:0] walk_free_o,
    input  logic                            claim_i,
    input  line_idx_t                       claim_line_i,
    input  line_idx_t                       k_hit_line_i,
    output logic                            decl_hit_o,
    input  line_idx_t                       k_inst_line_i,
    input  pid_t                            k_inst_pid_i,
    input  mshr_id_t                        k_inst_mshr_i,
    input  logic                            fill_fail_i,
    input  mshr_id_t                        fill_fail_mshr_i,
    output logic                            line_ok_o,
    output cb_tinv_req_t                    tinv_req_o,
    input  cb_tinv_rsp_t                    tinv_rsp_i,
    output cb_victim_t                      victim_o,
    output logic                            rd_valid_o,
    output cb_slc_rdrsp_t                   rd_o,
    output logic                            wr_valid_o,
    output cb_slc_wrack_t                   wr_o,
    output logic                            rd_pending_o,      // D3 will respond when it advances
    output logic                            wr_pending_o,
    output cb_occ_evt_t                     occ_o,
    output logic                            hold_o,
    output logic                            init_done_o,
    output logic                            ecc_corr_o,
    output logic                            ecc_uncorr_o,
    output cb_err_evt_t                     err_o
);

  localparam int unsigned Clusters = Cfg.Clusters;
  localparam int unsigned Lines = Cfg.LinesPerCluster;
  localparam int unsigned LineBits = $clog2(Lines);
  localparam int unsigned WordW = DataW / WordsPerLine;
  localparam int unsigned WordCodeW = WordW + secded_check_width(WordW);
  localparam int unsigned LineCodeW = WordCodeW * WordsPerLine;
  localparam int unsigned RptrW = $bits(cb_rptr_t);
  localparam int unsigned RptrCodeW = RptrW + secded_check_width(RptrW);

  typedef logic [ClusterW-1:0] cluster_t;
  typedef logic [LineBits-1:0] offset_t;
  typedef logic [WordsPerLine-1:0] word_flags_t;
  typedef logic [LineCodeW-1:0] line_code_t;
  typedef logic [RptrCodeW-1:0] rptr_code_t;

  // The helpers read a few fields of a whole line index or pipe struct.
  // verilator lint_off UNUSEDSIGNAL
  function automatic cluster_t cluster_of(line_idx_t line);
    return line[LineInClusterW+:ClusterW];
  endfunction

  function automatic offset_t offset_of(line_idx_t line);
    return line[LineBits-1:0];
  endfunction

  // OP DECODE
  function automatic logic is_act(cb_pipe_t op, k_act_e act);
    return op.valid && (op.act == act);
  endfunction

  function automatic logic evicts(cb_pipe_t op);
    return is_act(op, ActAlloc) && op.avictim;
  endfunction

  // A dropped install has had its tag written at T3 and its SAE victim
  // chosen, so both are undone or carried out here. Its line is not written.
  function automatic logic drops(cb_pipe_t op);
    return is_act(op, ActDrop) && (op.op.kind == OpInstall);
  endfunction

  function automatic logic frees_sae(cb_pipe_t op);
    return (is_act(op, ActInstall) || drops(op) || is_act(op, ActReloc)) && op.sae;
  endfunction

  function automatic logic drops_tag(cb_pipe_t op);
    return drops(op) && op.ins_valid;
  endfunction

  function automatic logic maintains(cb_pipe_t op);
    return is_act(op, ActMaint);
  endfunction

  function automatic logic cleans(cb_pipe_t op);
    return maintains(op) && op.op.mop != MaintInval;
  endfunction

  function automatic line_idx_t main_line(cb_pipe_t op);
    case (op.act)
      ActReadHit, ActWriteHit: return op.hit_line;
      ActAlloc: return op.aline;
      ActInstall, ActDrop, ActReloc: return op.op.dline;
      ActMaint: return (op.op.kind == OpMaintAddr) ? op.hit_line : op.op.dline;
      default: return '0;
    endcase
  endfunction

  function automatic line_idx_t read_line(cb_pipe_t op);
    return frees_sae(op) ? op.sae_dline : main_line(op);
  endfunction

  function automatic logic reads_rptr(cb_pipe_t op);
    return is_act(op, ActReadHit) || is_act(op, ActWriteHit) || is_act(op, ActReloc) ||
        evicts(op) || frees_sae(op) || maintains(op);
  endfunction

  // A full-line write does not need the old data.
  function automatic logic reads_data(cb_pipe_t op);
    return is_act(op, ActReadHit) || (is_act(op, ActWriteHit) && !(&op.op.mask)) || evicts(op) ||
        frees_sae(op) || cleans(op);
  endfunction

  function automatic logic declares(cb_pipe_t op, line_idx_t line);
    return (evicts(op) && op.aline == line) || (frees_sae(op) && op.sae_dline == line) ||
        (drops_tag(op) && op.op.dline == line) || (is_act(op, ActReloc) && op.op.dline == line) ||
        (maintains(op) && main_line(op) == line);
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  // STAGES
  logic     advance;
  cb_pipe_t d1_q;
  cb_pipe_t d2_q;
  cb_pipe_t d3_q;

  assign advance = !hold_back_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d1_q <= '0;
      d2_q <= '0;
      d3_q <= '0;
    end else if (advance) begin
      d1_q <= k_i;
      d2_q <= d1_q;
      d3_q <= d2_q;
    end
  end

  assign d3_o = d3_q;

  // Decoded D3 op
  logic d3_read_hit;
  logic d3_write_hit;
  logic d3_tag_err;
  logic d3_reloc;
  logic d3_install;
  logic d3_evicts;
  logic d3_frees;
  logic d3_tracked;
  logic d3_drops_tag;
  logic d3_maint;
  logic d3_maint_found;  // the line is resident, and by address it is the one that hit
  logic d3_maint_frees;

  assign d3_read_hit  = is_act(d3_q, ActReadHit);
  assign d3_write_hit = is_act(d3_q, ActWriteHit);
  assign d3_tag_err   = is_act(d3_q, ActTagErr);
  assign d3_reloc     = is_act(d3_q, ActReloc) && !d3_q.sae;  // an SAE relocation moves nothing
  assign d3_install   = is_act(d3_q, ActInstall);
  assign d3_evicts    = evicts(d3_q);
  assign d3_frees     = frees_sae(d3_q);
  assign d3_drops_tag = drops_tag(d3_q);
  assign d3_maint     = maintains(d3_q);

  // CLUSTER MAP
  logic [MaxClusters-1:0] owned_q;
  pid_t [MaxClusters-1:0] owner_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
      owner_q <= '0;
    end else begin
      for (int unsigned c = 0; c < MaxClusters; c++) begin
        owned_q[c] <= 1'b0;
        owner_q[c] <= '0;
        for (int unsigned p = 0; p < NumParts; p++) begin
          if (part_cfg_i[p].clusters[c] && c < Clusters) begin
            owned_q[c] <= 1'b1;
            owner_q[c] <= pid_t'(p);
          end
        end
      end
    end
  end

  // INIT WALK
  logic    init_done_q;
  offset_t walk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      walk_q      <= '0;
    end else if (!init_done_q) begin
      walk_q <= walk_q + 1'b1;
      if (walk_q == offset_t'(Lines - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // D3 RESULTS
  // The line read at D1, corrected at D2 and held in D3.
  line_t       d3_data_q;
  word_flags_t d3_bad_q;
  logic        d3_data_corr_q;
  cb_rptr_t    d3_rptr_q;
  logic        d3_rptr_bad_q;
  logic        d3_rptr_corr_q;

  logic        hit_rptr_ok;
  logic        hit_op;
  logic        hit_error;
  logic        d3_hit_drops;  // a refused hit gives its line back
  logic        sae_rptr_ok;
  logic        victim_live;
  word_flags_t merge_bad;
  word_flags_t poison;
  cb_rptr_t    main_rptr;
  logic        write_data;
  logic        write_main_rptr;
  logic        write_sae_rptr;
  line_t       write_value;
  line_code_t  write_code;
  rptr_code_t  main_rptr_code;
  rptr_code_t  clear_rptr_code;

  // D3 WRITES
  cb_data_merge u_merge (
      .op_i             (d3_q),
      .read_hit_i       (d3_read_hit),
      .write_hit_i      (d3_write_hit),
      .reloc_i          (d3_reloc),
      .install_i        (d3_install),
      .evicts_i         (d3_evicts),
      .frees_i          (d3_frees),
      .maint_i          (d3_maint_found),
      .maint_keep_i     (d3_q.op.mop == MaintClean),
      .data_i           (d3_data_q),
      .bad_i            (d3_bad_q),
      .rptr_i           (d3_rptr_q),
      .rptr_bad_i       (d3_rptr_bad_q),
      .hit_rptr_ok_o    (hit_rptr_ok),
      .hit_drop_o       (d3_hit_drops),
      .sae_rptr_ok_o    (sae_rptr_ok),
      .victim_live_o    (victim_live),
      .merge_bad_o      (merge_bad),
      .poison_o         (poison),
      .write_data_o     (write_data),
      .write_main_rptr_o(write_main_rptr),
      .write_sae_rptr_o (write_sae_rptr),
      .write_value_o    (write_value),
      .write_code_o     (write_code),
      .main_rptr_o      (main_rptr),
      .main_rptr_code_o (main_rptr_code)
  );

  assign d3_maint_found = d3_maint && victim_live &&
      (d3_q.op.kind != OpMaintAddr || d3_rptr_q.loc == d3_q.hit_loc);
  assign d3_maint_frees = d3_maint_found && d3_q.op.mop != MaintClean;

  assign hit_op = d3_read_hit || d3_write_hit || d3_reloc;
  assign hit_error = hit_op && !hit_rptr_ok;

  // The init walk clears data lines as well, so that no array word is ever
  // read before it is written.
  logic       [WordCodeW-1:0] clear_word_code;
  line_code_t                 clear_line_code;

  cb_secded_enc #(
      .DataWidth(WordW)
  ) u_clear_word_enc (
      .data_i(WordW'(0)),
      .code_o(clear_word_code)
  );

  assign clear_line_code = {WordsPerLine{clear_word_code}};

  cb_secded_enc #(
      .DataWidth(RptrW)
  ) u_clear_enc (
      .data_i(RptrW'(0)),
      .code_o(clear_rptr_code)
  );

  // A frozen cycle makes the D3 writes that are due, so they are not
  // repeated. After one frozen cycle nothing is left but a second
  // reverse-pointer write into the same bank, which takes one more.
  logic data_done_q;
  logic main_rptr_done_q;
  logic sae_rptr_done_q;
  logic data_due;
  logic main_rptr_due;
  logic sae_rptr_due;
  logic sae_rptr_offered;
  logic same_rptr_bank;

  assign data_due         = write_data && !data_done_q;
  assign main_rptr_due    = write_main_rptr && !main_rptr_done_q;
  assign sae_rptr_due     = write_sae_rptr && !sae_rptr_done_q;
  assign same_rptr_bank   = cluster_of(main_line(d3_q)) == cluster_of(d3_q.sae_dline);
  assign sae_rptr_offered = sae_rptr_due && !(main_rptr_due && same_rptr_bank);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_done_q      <= 1'b0;
      main_rptr_done_q <= 1'b0;
      sae_rptr_done_q  <= 1'b0;
    end else if (advance) begin
      data_done_q      <= 1'b0;
      main_rptr_done_q <= 1'b0;
      sae_rptr_done_q  <= 1'b0;
    end else begin
      data_done_q      <= 1'b1;
      main_rptr_done_q <= 1'b1;
      sae_rptr_done_q  <= sae_rptr_done_q || sae_rptr_offered || !write_sae_rptr;
    end
  end

  // BANKS
  line_code_t [Clusters-1:0] data_rdata;
  rptr_code_t [Clusters-1:0] rptr_rdata;
  logic       [Clusters-1:0] data_conflict;
  logic       [Clusters-1:0] rptr_conflict;
  logic       [Clusters-1:0] rptr_double;
  logic       [Clusters-1:0] data_pending;
  logic       [Clusters-1:0] rptr_pending;
  logic       [Clusters-1:0] d1_data_read_q;
  logic       [Clusters-1:0] d1_rptr_read_q;
  (* keep = "true" *)offset_t    [Clusters-1:0] read_offset_q;  // one per bank, not joined
  (* keep = "true" *)offset_t    [Clusters-1:0] write_offset_q;

  localparam int unsigned DataCopies = LineCodeW / 64;  // one per column of 64-bit tiles

  for (genvar c = 0; c < Clusters; c++) begin : g_cluster
    logic       data_read;
    logic       data_write;
    logic       rptr_read;
    logic       main_here;
    logic       sae_here;
    logic       rptr_write;
    offset_t    rptr_addr;
    rptr_code_t rptr_wdata;

    assign data_read  = d1_data_read_q[c];
    assign rptr_read  = d1_rptr_read_q[c];
    assign data_write = (data_due && cluster_of(main_line(d3_q)) == cluster_t'(c)) || !init_done_q;
    assign main_here  = main_rptr_due && cluster_of(main_line(d3_q)) == cluster_t'(c);
    assign sae_here   = sae_rptr_due && cluster_of(d3_q.sae_dline) == cluster_t'(c);

    always_comb begin
      rptr_write = main_here || sae_here || !init_done_q;
      rptr_addr  = offset_of(d3_q.sae_dline);
      rptr_wdata = clear_rptr_code;
      if (!init_done_q) begin
        rptr_addr = walk_q;
      end else if (main_here) begin
        rptr_addr  = offset_of(main_line(d3_q));
        rptr_wdata = main_rptr_code;
      end
    end

    assign rptr_double[c] = main_here && sae_here;

    cb_data_bank #(
        .Depth (Lines),
        .Width (LineCodeW),
        .Copies(DataCopies)
    ) u_data_bank (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .advance_i   (advance),
        .read_i      (data_read),
        .read_addr_i (read_offset_q[c]),
        .write_i     (data_write),
        .write_addr_i(write_offset_q[c]),
        .write_data_i(init_done_q ? write_code : clear_line_code),
        .read_data_o (data_rdata[c]),
        .conflict_o  (data_conflict[c]),
        .pending_o   (data_pending[c])
    );

    cb_data_bank #(
        .Depth(Lines),
        .Width(RptrCodeW)
    ) u_rptr_bank (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .advance_i   (advance),
        .read_i      (rptr_read),
        .read_addr_i (read_offset_q[c]),
        .write_i     (rptr_write),
        .write_addr_i(rptr_addr),
        .write_data_i(rptr_wdata),
        .read_data_o (rptr_rdata[c]),
        .conflict_o  (rptr_conflict[c]),
        .pending_o   (rptr_pending[c])
    );
  end

  // D2 CHECK AND CORRECT
  // Banks that were not read feed zeros, which keeps their stale output out
  // of the decoders.
  cluster_t   d2_cluster;
  logic       d2_reads_data;
  logic       d2_reads_rptr;
  line_code_t d2_code;
  rptr_code_t d2_rptr_code;

  assign d2_cluster    = cluster_of(read_line(d2_q));
  assign d2_reads_data = reads_data(d2_q) && 32'(d2_cluster) < Clusters;
  assign d2_reads_rptr = reads_rptr(d2_q) && 32'(d2_cluster) < Clusters;
  assign d2_code       = d2_reads_data ? data_rdata[d2_cluster] : '0;
  assign d2_rptr_code  = d2_reads_rptr ? rptr_rdata[d2_cluster] : '0;

  line_idx_t   d2_line;
  logic        fwd_data;
  logic        fwd_main_rptr;
  logic        fwd_sae_rptr;
  line_t       d2_data_next;
  word_flags_t d2_bad_next;
  logic        d2_data_corr_next;
  cb_rptr_t    d2_rptr_next;
  logic        d2_rptr_bad_next;
  logic        d2_rptr_corr_next;

  assign d2_line       = read_line(d2_q);
  assign fwd_data      = write_data && main_line(d3_q) == d2_line;
  assign fwd_main_rptr = write_main_rptr && main_line(d3_q) == d2_line;
  assign fwd_sae_rptr  = write_sae_rptr && d3_q.sae_dline == d2_line;

  cb_data_check u_check (
      .data_code_i     (d2_code),
      .rptr_code_i     (d2_rptr_code),
      .reads_data_i    (d2_reads_data),
      .reads_rptr_i    (d2_reads_rptr),
      .fwd_data_i      (fwd_data),
      .fwd_value_i     (write_value),
      .fwd_poison_i    (poison),
      .fwd_rptr_i      (fwd_main_rptr || fwd_sae_rptr),
      .fwd_rptr_value_i(fwd_main_rptr ? main_rptr : '0),
      .data_o          (d2_data_next),
      .bad_o           (d2_bad_next),
      .data_corr_o     (d2_data_corr_next),
      .rptr_o          (d2_rptr_next),
      .rptr_bad_o      (d2_rptr_bad_next),
      .rptr_corr_o     (d2_rptr_corr_next)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d3_bad_q       <= '0;
      d3_data_corr_q <= 1'b0;
      d3_rptr_q      <= '0;
      d3_rptr_bad_q  <= 1'b0;
      d3_rptr_corr_q <= 1'b0;
    end else if (advance) begin
      d3_bad_q       <= d2_bad_next;
      d3_data_corr_q <= d2_data_corr_next;
      d3_rptr_q      <= d2_rptr_next;
      d3_rptr_bad_q  <= d2_rptr_bad_next;
      d3_rptr_corr_q <= d2_rptr_corr_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      d3_data_q <= d2_data_next;
    end
  end

  // RESERVED LINES
  // The first free port serves an SAE victim, a line that maintenance
  // invalidates or the line of a refused hit, which never come from one op.
  line_idx_t       d3_free_line;
  logic            k_claim;
  logic            k_release;
  logic      [1:0] line_busy;
  logic      [1:0] line_held;
  logic            fail_free;
  line_idx_t       fail_line;

  assign d3_free_line = (d3_maint || hit_op) ? main_line(d3_q) : d3_q.sae_dline;
  assign k_claim = advance && is_act(k_i, ActAlloc);
  assign k_release = advance && k_i.valid && (k_i.op.kind == OpInstall) &&
                     (k_i.act == ActInstall || k_i.act == ActDrop);

  cb_data_resv #(
      .Cfg(Cfg)
  ) u_resv (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .claim_i       (k_claim),
      .claim_mshr_i  (k_i.kmshr),
      .claim_line_i  (k_i.aline),
      .release_i     (k_release),
      .release_mshr_i(k_i.op.mshr),
      .fail_i        (fill_fail_i),
      .fail_mshr_i   (fill_fail_mshr_i),
      .fail_free_o   (fail_free),
      .fail_line_o   (fail_line),
      .held_mshr_i   ({k_i.op.mshr, k_inst_mshr_i}),
      .held_line_i   ({k_i.op.dline, k_inst_line_i}),
      .held_o        (line_held),
      .busy_line_i   ({d3_q.op.dline, d3_free_line}),
      .busy_o        (line_busy)
  );

  // A line taken in this same cycle by the alloc leaving K is no longer held.
  logic     inst_line_stolen;
  cluster_t inst_cluster;

  assign inst_cluster = cluster_of(k_inst_line_i);
  assign inst_line_stolen = is_act(
      k_i, ActAlloc
  ) && k_i.aline == k_inst_line_i && k_i.kmshr != k_inst_mshr_i;
  assign line_ok_o = owned_q[inst_cluster] && owner_q[inst_cluster] == k_inst_pid_i &&
                     !draining_i[inst_cluster] && line_held[0] && !inst_line_stolen;

  // FREE LINES
  // A dropped install whose line was still its own gives the line back, as
  // a draining cluster empties, unless a later claim holds it by D3.
  logic       d1_drop_free_q;
  logic       d2_drop_free_q;
  logic       d3_drop_free_q;
  logic [2:0] release_line;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d1_drop_free_q <= 1'b0;
      d2_drop_free_q <= 1'b0;
      d3_drop_free_q <= 1'b0;
    end else if (advance) begin
      d1_drop_free_q <= drops(k_i) && line_held[1];
      d2_drop_free_q <= d1_drop_free_q;
      d3_drop_free_q <= d2_drop_free_q;
    end
  end

  assign release_line[0] = advance &&
      ((d3_frees && sae_rptr_ok) || d3_maint_frees || d3_hit_drops) && !line_busy[0];
  assign release_line[1] = advance && d3_drop_free_q && !line_busy[1];
  assign release_line[2] = fail_free;

  cb_data_free #(
      .Cfg(Cfg)
  ) u_free (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .owned_i       (owned_q),
      .owner_i       (owner_q),
      .draining_i    (draining_i),
      .claim_i       (claim_i),
      .claim_line_i  (claim_line_i),
      .take_i        (advance && evicts(k_i)),
      .take_line_i   (k_i.aline),
      .release_i     (release_line),
      .release_line_i({fail_line, d3_q.op.dline, d3_free_line}),
      .free_cand_o   (free_cand_o),
      .free_any_o    (free_any_o),
      .walk_cluster_i(walk_cluster_i),
      .walk_word_i   (walk_word_i),
      .walk_free_o   (walk_free_o)
  );

  // TAG INVALIDATION AND VICTIMS
  logic               track_push;
  logic               track_full;
  logic               track_need_rsp;
  logic               track_victim;
  logic               track_decl;
  logic               track_dirty;
  logic               track_uncorr;
  victim_kind_e       track_kind;
  cb_err_evt_t        track_err;
  logic               track_uncorr_evt;
  logic         [1:0] track_decl_hit;
  logic               sae_declared;
  logic               sae_mismatch;

  assign d3_tracked = hit_error || d3_evicts || d3_frees || d3_drops_tag || d3_maint;

  always_comb begin
    tinv_req_o     = '0;
    track_need_rsp = 1'b0;
    track_victim   = 1'b0;
    track_decl     = 1'b0;
    track_kind     = VictimMiss;
    track_dirty    = 1'b0;
    track_uncorr   = 1'b0;
    if (hit_error) begin
      // A relocation has already moved the tag, so its new entry is the one cleared
      tinv_req_o = '{
          valid: 1'b1,
          loc: d3_reloc ? d3_q.ins_loc : d3_q.hit_loc,
          line: d3_q.hit_line,
          force_inv: 1'b1,
          check_addr: 1'b0,
          addr: '0,
          keep: 1'b0
      };
      track_need_rsp = 1'b1;
      track_decl = d3_hit_drops;
    end else if (d3_evicts) begin
      track_need_rsp = victim_live;
      track_victim   = 1'b1;
      track_decl     = 1'b1;
      track_dirty    = victim_live && d3_rptr_q.dirty;
      track_uncorr   = d3_rptr_bad_q || (victim_live && (|d3_bad_q));
      if (victim_live) begin
        tinv_req_o = '{
            valid: 1'b1,
            loc: d3_rptr_q.loc,
            line: d3_q.aline,
            force_inv: 1'b0,
            check_addr: 1'b0,
            addr: '0,
            keep: 1'b0
        };
      end
    end else if (d3_maint) begin
      // A CLEAN only reads the tag, for the address of its writeback
      if (d3_maint_found) begin
        tinv_req_o = '{
            valid: 1'b1,
            loc: d3_rptr_q.loc,
            line: main_line(d3_q),
            force_inv: 1'b0,
            check_addr: d3_q.op.kind == OpMaintAddr,
            addr: d3_q.op.line,
            keep: d3_q.op.mop == MaintClean
        };
      end
      track_need_rsp = d3_maint_found;
      track_victim   = d3_q.op.wb_valid;
      track_decl     = 1'b1;
      track_kind     = VictimMaint;
      track_dirty    = d3_maint_found && d3_rptr_q.dirty && d3_q.op.mop != MaintInval;
      track_uncorr   = d3_maint_found && (|d3_bad_q);
    end else begin
      if (d3_drops_tag) begin
        // Matched by address as well: a younger SAE install may already
        // have put its own tag at this location, even for the same line.
        tinv_req_o = '{
            valid: 1'b1,
            loc: d3_q.ins_loc,
            line: d3_q.op.dline,
            force_inv: 1'b0,
            check_addr: 1'b1,
            addr: d3_q.op.line,
            keep: 1'b0
        };
        track_need_rsp = 1'b1;
        track_decl = 1'b1;
      end
      if (d3_frees) begin
        track_victim = 1'b1;
        track_decl   = 1'b1;
        track_kind   = VictimSae;
        track_dirty  = sae_rptr_ok && d3_rptr_q.dirty;
        track_uncorr = d3_rptr_bad_q || sae_mismatch || (sae_rptr_ok && (|d3_bad_q));
      end
    end
    tinv_req_o.valid = tinv_req_o.valid && advance;
  end

  assign track_push = advance && d3_tracked;

  localparam int unsigned Watchers = 4;

  logic        [Watchers-1:0] sae_valid;
  cb_tag_loc_t [Watchers-1:0] sae_loc;
  line_idx_t   [Watchers-1:0] sae_dline;
  line_addr_t  [Watchers-1:0] sae_addr;

  assign sae_valid = {d3_frees, frees_sae(d2_q), frees_sae(d1_q), frees_sae(k_i)};
  assign sae_loc   = {d3_q.sae_loc, d2_q.sae_loc, d1_q.sae_loc, k_i.sae_loc};
  assign sae_dline = {d3_q.sae_dline, d2_q.sae_dline, d1_q.sae_dline, k_i.sae_dline};
  assign sae_addr  = {d3_q.sae_line, d2_q.sae_line, d1_q.sae_line, k_i.sae_line};

  cb_data_track #(
      .Watchers(Watchers)
  ) u_track (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .advance_i       (advance),
      .push_i          (track_push),
      .push_need_rsp_i (track_need_rsp),
      .push_victim_i   (track_victim),
      .push_kind_i     (track_kind),
      .push_mshr_i     (d3_q.kmshr),
      .push_wb_i       (d3_q.op.wb),
      .push_dirty_i    (track_dirty),
      .push_uncorr_i   (track_uncorr),
      .push_pid_i      (owner_q[cluster_of(read_line(d3_q))]),
      .push_addr_i     (d3_maint ? d3_q.op.line : d3_q.sae_line),
      .push_loc_i      (d3_rptr_q.loc),
      .push_data_i     (track_dirty ? d3_data_q : '0),
      .push_decl_i     (track_decl),
      .push_decl_line_i(d3_drops_tag ? d3_q.op.dline : read_line(d3_q)),
      .full_o          (track_full),
      .tinv_rsp_i      (tinv_rsp_i),
      .sae_valid_i     (sae_valid),
      .sae_loc_i       (sae_loc),
      .sae_dline_i     (sae_dline),
      .sae_addr_i      (sae_addr),
      .victim_o        (victim_o),
      .err_o           (track_err),
      .uncorr_o        (track_uncorr_evt),
      .decl_query_i    ({d3_q.sae_dline, k_hit_line_i}),
      .decl_hit_o      (track_decl_hit)
  );

  // DECLARED LINES
  logic [3:0] stage_declares;

  assign stage_declares = {
    declares(d3_q, k_hit_line_i),
    declares(d2_q, k_hit_line_i),
    declares(d1_q, k_hit_line_i),
    declares(k_i, k_hit_line_i)
  };
  assign decl_hit_o = (|stage_declares) || track_decl_hit[0];
  assign sae_declared = track_decl_hit[1];

  // An SAE victim whose reverse pointer names another tag is an error,
  // unless an older op has declared the line: the victim tag was then an
  // install's tag that a drop is taking back, or a miss is evicting the line.
  assign sae_mismatch = d3_rptr_q.valid && !sae_rptr_ok && !sae_declared;

  // HOLD
  // hold_o stops the whole slice, so it comes from a few bits registered
  // for it. The clusters of D3 are kept one-hot beside the one-hot bank reads
  // of D1, so a bank conflict is an AND-OR of registers with no cluster
  // select. It assumes that a D3 op of a writing kind writes, and that a
  // full pending entry holds another line, so it can stop a cycle that the
  // bank would have handled. The exact conflicts of the banks are asserted
  // to be covered.
  logic [Clusters-1:0] d3_main_at_q;  // cluster of the D3 line
  logic [Clusters-1:0] d3_sae_at_q;  // cluster of the D3 SAE victim
  logic                d3_same_cluster_q;
  logic                d3_data_kind_q;
  logic                d3_rptr_kind_q;
  logic                d3_frees_q;
  logic                d3_tracks_q;
  logic                d3_rptr_pair_q;
  logic                d2_tracks;
  logic                d2_hit_drops;  // the hit will clear its line's pointer at D3

  assign d2_hit_drops = d2_q.valid && (d2_q.act inside {ActReadHit, ActWriteHit}) &&
      (d2_rptr_bad_next || (d2_rptr_next.valid && d2_rptr_next.loc != d2_q.hit_loc));

  assign d2_tracks = is_act(
      d2_q, ActReadHit
  ) || is_act(
      d2_q, ActWriteHit
  ) || is_act(
      d2_q, ActReloc
  ) || evicts(
      d2_q
  ) || frees_sae(
      d2_q
  ) || drops_tag(
      d2_q
  ) || maintains(
      d2_q
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d3_main_at_q      <= '0;
      d3_sae_at_q       <= '0;
      d3_same_cluster_q <= 1'b0;
      d3_data_kind_q    <= 1'b0;
      d3_rptr_kind_q    <= 1'b0;
      d3_frees_q        <= 1'b0;
      d3_tracks_q       <= 1'b0;
      d3_rptr_pair_q    <= 1'b0;
    end else if (advance) begin
      for (int unsigned c = 0; c < Clusters; c++) begin
        d3_main_at_q[c] <= cluster_of(main_line(d2_q)) == cluster_t'(c);
        d3_sae_at_q[c]  <= cluster_of(d2_q.sae_dline) == cluster_t'(c);
      end
      d3_same_cluster_q <= cluster_of(main_line(d2_q)) == cluster_of(d2_q.sae_dline);
      d3_data_kind_q <= is_act(d2_q, ActWriteHit) || is_act(d2_q, ActInstall);
      d3_rptr_kind_q <= (is_act(
          d2_q, ActWriteHit
      ) && !d2_rptr_next.dirty) || d2_hit_drops || is_act(
          d2_q, ActInstall
      ) || (is_act(
          d2_q, ActReloc
      ) && !d2_q.sae) || evicts(
          d2_q
      ) || maintains(
          d2_q
      );
      d3_frees_q <= frees_sae(d2_q);
      d3_rptr_pair_q <= is_act(d2_q, ActInstall) && d2_q.sae;
      d3_tracks_q <= d2_tracks;
    end
  end

  // BANK SELECT
  // Each bank has registers of its own for the D1 read and the D3 write address,
  // loaded a stage early, so that the array pins hang off registers with few
  // readers. During the init walk the write address follows walk_q.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d1_data_read_q <= '0;
      d1_rptr_read_q <= '0;
      read_offset_q  <= '0;
      write_offset_q <= '0;
    end else begin
      if (!init_done_q) begin
        write_offset_q <= {Clusters{walk_q + 1'b1}};
      end else if (advance) begin
        write_offset_q <= {Clusters{offset_of(main_line(d2_q))}};
      end
      if (advance) begin
        for (int unsigned c = 0; c < Clusters; c++) begin
          d1_data_read_q[c] <= reads_data(k_i) && cluster_of(read_line(k_i)) == cluster_t'(c);
          d1_rptr_read_q[c] <= reads_rptr(k_i) && cluster_of(read_line(k_i)) == cluster_t'(c);
        end
        read_offset_q <= {Clusters{offset_of(read_line(k_i))}};
      end
    end
  end

  logic data_busy;
  logic rptr_busy;
  logic sae_busy;
  logic two_rptr_writes;

  assign data_busy = d3_data_kind_q && !data_done_q &&
                     (|(d1_data_read_q & d3_main_at_q & data_pending));
  assign rptr_busy = d3_rptr_kind_q && !main_rptr_done_q &&
                     (|(d1_rptr_read_q & d3_main_at_q & rptr_pending));
  assign sae_busy = d3_frees_q && !sae_rptr_done_q &&
                    (|(d1_rptr_read_q & d3_sae_at_q & rptr_pending));
  assign two_rptr_writes = d3_rptr_pair_q && !main_rptr_done_q && !sae_rptr_done_q &&
                           d3_same_cluster_q;

  assign hold_o = data_busy || rptr_busy || sae_busy || two_rptr_writes ||
                  (track_full && d3_tracks_q);

  // RESPONSES
  logic read_bad;
  logic write_bad;

  assign read_bad  = !hit_rptr_ok || (|d3_bad_q);
  assign write_bad = !hit_rptr_ok || (|merge_bad);

  logic tag_err_read;
  logic tag_err_write;

  assign tag_err_read  = d3_tag_err && d3_q.op.kind == OpRead;
  assign tag_err_write = d3_tag_err && d3_q.op.kind != OpRead;
  assign rd_pending_o  = d3_read_hit || tag_err_read;
  assign wr_pending_o  = d3_write_hit || tag_err_write;

  // A refused read carries zeros, not the data register of an older op
  always_comb begin
    rd_valid_o = advance && rd_pending_o;
    rd_o = '{
        port: d3_q.op.port,
        tag: d3_q.op.tag,
        resp: (read_bad || tag_err_read) ? RespSlvErr : RespOkay,
        data: tag_err_read ? '0 : d3_data_q
    };
    wr_valid_o = advance && wr_pending_o;
    wr_o = '{
        port: d3_q.op.port,
        tag: d3_q.op.tag,
        resp: (write_bad || tag_err_write) ? RespSlvErr : RespOkay
    };
  end

  // OCCUPANCY
  always_comb begin
    occ_o          = '0;
    occ_o.inc      = advance && d3_install;
    occ_o.inc_pid  = owner_q[cluster_of(d3_q.op.dline)];
    occ_o.dec      = advance && ((d3_evicts && victim_live) || d3_maint_frees || d3_hit_drops);
    occ_o.dec_pid  = owner_q[cluster_of(main_line(d3_q))];
    occ_o.dec2     = advance && d3_frees && sae_rptr_ok;
    occ_o.dec2_pid = owner_q[cluster_of(d3_q.sae_dline)];
  end

  // ERRORS
  cb_err_evt_t d3_err;
  logic        d3_corr;

  always_comb begin
    d3_err  = '0;
    d3_corr = 1'b0;
    if (advance && d3_q.valid) begin
      d3_corr = d3_data_corr_q || d3_rptr_corr_q;
      if (hit_error || (d3_evicts && d3_rptr_bad_q) ||
          (d3_frees && (d3_rptr_bad_q || sae_mismatch))) begin
        d3_err = '{valid: 1'b1, kind: ErrRptr, where: 32'(read_line(d3_q))};
      end else if ((d3_read_hit && (|d3_bad_q)) || (d3_write_hit && (|merge_bad))) begin
        d3_err = '{valid: 1'b1, kind: ErrData, where: 32'(read_line(d3_q))};
      end
    end
  end

  // One log entry per cycle, D3 first; the tracker's event is still counted.
  assign err_o        = d3_err.valid ? d3_err : track_err;
  assign ecc_uncorr_o = d3_err.valid || track_uncorr_evt;
  assign ecc_corr_o   = d3_corr;

  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET
  // The reset in disable iff looks like a synchronous use to the linter, so that warning is
  // off for the assertions only.
  if (Clusters > MaxClusters || (1 << LineBits) != Lines || LineBits > LineInClusterW)
  begin : g_size_check
    $error("cb_data supports up to 64 clusters of a power-of-two line count up to 1,024");
  end

  no_op_during_init_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !init_done_q |-> !k_i.valid);

  hold_freezes_data_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_o |-> hold_back_i);

  bank_conflicts_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (|data_conflict) || (|rptr_conflict) || (|rptr_double) |-> hold_o);

  one_rptr_write_per_bank_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) advance |-> !(|rptr_double));

  logic k_touches_line;
  logic k_lines_in_range;

  assign k_touches_line = reads_rptr(k_i) || is_act(k_i, ActInstall);
  assign k_lines_in_range = 32'(cluster_of(
      read_line(k_i)
  )) < Clusters && 32'(cluster_of(
      main_line(k_i)
  )) < Clusters;

  line_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) k_touches_line |-> k_lines_in_range);

  install_line_owned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance && d3_install |-> owned_q[cluster_of(
      d3_q.op.dline
  )]);

  // A hit whose reverse pointer does not name its tag is refused and its tag cleared.
  hit_pointers_agree_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance && hit_op && !hit_rptr_ok |-> tinv_req_o.valid && tinv_req_o.force_inv &&
      d3_err.valid && d3_err.kind == ErrRptr);

  // The bank registers follow the D1 and D3 ops.
  offset_t  d1_offset;
  cluster_t d1_cluster;
  logic     d1_reads_data;
  logic     d1_reads_rptr;
  offset_t  d3_offset;

  assign d1_offset     = offset_of(read_line(d1_q));
  assign d1_cluster    = cluster_of(read_line(d1_q));
  assign d1_reads_data = reads_data(d1_q);
  assign d1_reads_rptr = reads_rptr(d1_q);
  assign d3_offset     = offset_of(main_line(d3_q));

  for (genvar c = 0; c < Clusters; c++) begin : g_select_check
    d1_read_select_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        d1_data_read_q[c] == (d1_reads_data && d1_cluster == cluster_t'(c)) &&
        d1_rptr_read_q[c] == (d1_reads_rptr && d1_cluster == cluster_t'(c)) &&
        read_offset_q[c] == d1_offset);

    d3_write_address_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        write_offset_q[c] == (!init_done_q ? walk_q : d3_q.valid ? d3_offset : write_offset_q[c]));
  end

  // verilator lint_on SYNCASYNCNET

endmodule
