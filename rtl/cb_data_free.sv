// Free-line bitmaps and the per-partition free-line candidates.
module cb_data_free
  import cb_pkg::*;
#(
    parameter cb_cfg_t Cfg = CbCfgFull
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic          [MaxClusters-1:0] owned_i,         // cluster has an owner
    input  pid_t          [MaxClusters-1:0] owner_i,
    input  logic          [MaxClusters-1:0] draining_i,
    input  logic                            claim_i,
    input  line_idx_t                       claim_line_i,
    input  logic                            take_i,          // a victim alloc leaves K
    input  line_idx_t                       take_line_i,
    input  logic          [            2:0] release_i,
    input  line_idx_t     [            2:0] release_line_i,
    output cb_free_cand_t [   NumParts-1:0] free_cand_o,
    output logic          [   NumParts-1:0] free_any_o,
    input  logic          [   ClusterW-1:0] walk_cluster_i,
    input  logic          [            4:0] walk_word_i,
    output logic          [           31:0] walk_free_o      // lines past the cluster read free
);

  // RESET
  logic rst_n;

  cb_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned Clusters = Cfg.Clusters;
  localparam int unsigned Lines = Cfg.LinesPerCluster;
  localparam int unsigned LineBits = $clog2(Lines);
  localparam int unsigned WordBits = (Lines < 32) ? Lines : 32;
  localparam int unsigned Words = Lines / WordBits;
  localparam int unsigned WordW = (Words > 1) ? $clog2(Words) : 1;

  typedef logic [WordBits-1:0] word_t;
  typedef logic [ClusterW-1:0] cluster_t;
  typedef logic [LineBits-1:0] line_t;

  // BITMAPS
  // Every line starts free; the reverse-pointer walk clears the matching
  // reverse pointers before any op is accepted.
  logic     [Clusters-1:0][Lines-1:0] free_q;
  logic     [Clusters-1:0][Lines-1:0] free_d;
  cluster_t                           claim_cluster;
  line_t                              claim_offset;
  cluster_t                           take_cluster;
  line_t                              take_offset;
  cluster_t [         2:0]            release_cluster;
  line_t    [         2:0]            release_offset;

  assign claim_cluster = claim_line_i[LineInClusterW+:ClusterW];
  assign claim_offset  = claim_line_i[LineBits-1:0];
  assign take_cluster  = take_line_i[LineInClusterW+:ClusterW];
  assign take_offset   = take_line_i[LineBits-1:0];

  // RELEASES
  // A released line is freed a cycle later, from registers, because a release
  // comes late from D3 and reaches every cluster. A line that a victim takes in
  // the cycle of its release is not freed.
  logic      [2:0] release_q;
  line_idx_t [2:0] release_line_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      release_q      <= '0;
      release_line_q <= '0;
    end else begin
      for (int unsigned r = 0; r < 3; r++) begin
        release_q[r] <= release_i[r] && !(take_i && take_line_i == release_line_i[r]);
      end
      release_line_q <= release_line_i;
    end
  end

  for (genvar r = 0; r < 3; r++) begin : g_release
    assign release_cluster[r] = release_line_q[r][LineInClusterW+:ClusterW];
    assign release_offset[r]  = release_line_q[r][LineBits-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned c = 0; c < Clusters; c++) begin
        free_q[c] <= '1;
      end
    end else begin
      free_q <= free_d;
    end
  end

  // CLUSTER FINDERS
  // Each cluster keeps a queue of up to QueueDepth free lines for its owner,
  // always its lowest free lines in ascending order. The finder adds one line
  // a cycle: stage 1 takes the first two words with a free bit from the
  // summary, stage 2 the first free bit of those words that is not queued
  // yet. A claim pops the head, so the next line is offered in the following
  // cycle. A release, or a victim taken from the cluster, flushes the queue,
  // and the finder waits one more cycle so that its summary includes the
  // change, which keeps the order ascending. A victim flushes whether or not
  // its line was free, because a look-up of that bit was behind the late
  // take on 64 selects of 1,024 bits each. The queue of a full cluster is
  // empty anyway.
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);

  typedef logic [QueueCountW-1:0] queue_count_t;

  logic         [Clusters-1:0]                 first_valid_q;
  logic         [Clusters-1:0][     WordW-1:0] first_word_q;
  logic         [Clusters-1:0]                 second_valid_q;
  logic         [Clusters-1:0][     WordW-1:0] second_word_q;
  line_t        [Clusters-1:0][QueueDepth-1:0] queue_q;
  queue_count_t [Clusters-1:0]                 count_q;
  logic         [Clusters-1:0]                 pop;
  logic         [Clusters-1:0]                 flush;
  logic         [Clusters-1:0]                 release_flush;  // flush without the late take
  logic         [Clusters-1:0]                 settle_q;  // the summary is a cycle behind a flush
  logic         [Clusters-1:0]                 push;
  line_t        [Clusters-1:0]                 found;

  // BITMAP UPDATE
  // The claim comes late from the K1 decision and always takes its cluster's
  // queue head, so the bitmaps without it are formed first and the claim only
  // clears the head's bit of its cluster.
  logic         [Clusters-1:0][     Lines-1:0] free_released;  // before the late take
  logic         [Clusters-1:0][     Lines-1:0] free_kept;
  logic         [Clusters-1:0][     Lines-1:0] head_bit;

  always_comb begin
    free_released = free_q;
    for (int unsigned r = 0; r < 3; r++) begin
      if (release_q[r] && 32'(release_cluster[r]) < Clusters) begin
        free_released[release_cluster[r]][release_offset[r]] = 1'b1;
      end
    end
    free_kept = free_released;
    // A victim drawn while the free count was a cycle old can be a free
    // line, and every allocation clears the bit of the line it takes.
    if (take_i && 32'(take_cluster) < Clusters) begin
      free_kept[take_cluster][take_offset] = 1'b0;
    end
    for (int unsigned c = 0; c < Clusters; c++) begin
      head_bit[c] = Lines'(1) << queue_q[c][0];
      free_d[c]   = pop[c] ? (free_kept[c] & ~head_bit[c]) : free_kept[c];
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < Clusters; c++) begin
      pop[c] = claim_i && (claim_cluster == cluster_t'(c));
      release_flush[c] = 1'b0;
      for (int unsigned r = 0; r < 3; r++) begin
        if (release_q[r] && release_cluster[r] == cluster_t'(c)) release_flush[c] = 1'b1;
      end
      flush[c] = release_flush[c] || (take_i && (take_cluster == cluster_t'(c)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else begin
      settle_q <= flush;
    end
  end

  // Stage 1: first two words with a free line
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      first_valid_q  <= '0;
      first_word_q   <= '0;
      second_valid_q <= '0;
      second_word_q  <= '0;
    end else begin
      for (int unsigned c = 0; c < Clusters; c++) begin
        logic [Words-1:0] summary;
        logic [Words-1:0] rest;
        for (int unsigned w = 0; w < Words; w++) begin
          summary[w] = |free_q[c][w*WordBits+:WordBits];
        end
        rest = summary & (summary - 1'b1);
        first_valid_q[c]  <= |summary;
        second_valid_q[c] <= |rest;
        first_word_q[c]   <= '0;
        second_word_q[c]  <= '0;
        for (int w = Words - 1; w >= 0; w--) begin
          if (summary[w]) first_word_q[c] <= WordW'(w);
          if (rest[w]) second_word_q[c] <= WordW'(w);
        end
      end
    end
  end

  // Stage 2: first free bit that is not queued
  localparam int unsigned BitW = $clog2(WordBits);

  function automatic logic [WordW-1:0] word_of(line_t line);
    return (Words > 1) ? WordW'(line >> BitW) : '0;
  endfunction

  function automatic word_t queued_mask(line_t [QueueDepth-1:0] queue, queue_count_t count,
                                        logic [WordW-1:0] word);
    word_t mask;
    mask = '0;
    for (int unsigned e = 0; e < QueueDepth; e++) begin
      if (e < 32'(count) && word_of(queue[e]) == word) begin
        mask[queue[e][BitW-1:0]] = 1'b1;
      end
    end
    return mask;
  endfunction

  always_comb begin
    for (int unsigned c = 0; c < Clusters; c++) begin
      word_t first_bits;
      word_t second_bits;
      first_bits = first_valid_q[c] ?
          free_q[c][32'(first_word_q[c])*WordBits+:WordBits] &
          ~queued_mask(queue_q[c], count_q[c], first_word_q[c]) : '0;
      second_bits = second_valid_q[c] ?
          free_q[c][32'(second_word_q[c])*WordBits+:WordBits] &
          ~queued_mask(queue_q[c], count_q[c], second_word_q[c]) : '0;
      found[c] = '0;
      for (int b = WordBits - 1; b >= 0; b--) begin
        if (second_bits[b]) found[c] = line_t'(32'(second_word_q[c]) * WordBits + 32'(b));
      end
      for (int b = WordBits - 1; b >= 0; b--) begin
        if (first_bits[b]) found[c] = line_t'(32'(first_word_q[c]) * WordBits + 32'(b));
      end
      push[c] = ((|first_bits) || (|second_bits)) && !flush[c] && !settle_q[c] &&
                (32'(count_q[c]) < QueueDepth || pop[c]);
    end
  end

  // Queues
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      queue_q <= '0;
      count_q <= '0;
    end else begin
      for (int unsigned c = 0; c < Clusters; c++) begin
        line_t        [QueueDepth-1:0] entries;
        queue_count_t                  count;
        entries = queue_q[c];
        count   = count_q[c];
        if (pop[c]) begin
          for (int unsigned e = 0; e + 1 < QueueDepth; e++) entries[e] = entries[e+1];
          count = count - 1'b1;
        end
        if (push[c]) begin
          entries[count] = found[c];
          count = count + 1'b1;
        end
        if (flush[c]) begin
          count = '0;
        end
        queue_q[c] <= entries;
        count_q[c] <= count;
      end
    end
  end

  // PARTITION CANDIDATES
  // The candidate is the queue head of the next owned, non-draining cluster
  // with a free line after the cluster of the partition's last claim, taken
  // after this cycle's claim. A cluster whose queue has no head yet gives no
  // candidate, and the miss retries. Falling back to another cluster would
  // make the choice depend on how closely the misses follow each other.
  // Rotating over the clusters spreads a small working set over the banks.
  // The usable clusters of each partition are registered, so that the search
  // starts at registers and sees the free lines and the ownership of the
  // previous cycle. A cluster that has just lost its last free line then gives
  // no candidate for a cycle, and one that has just gained a line is seen a
  // cycle later. A victim taken at K reaches the usable clusters a cycle late
  // as well, because the take comes late from the K1 decision. It flushes its
  // cluster's queue, so that cluster offers no candidate meanwhile. A claim
  // always takes its partition's candidate, so the next candidate is found
  // both with and without a claim, and the late claim only chooses between
  // the two.
  // The clusters after the last claim and after the candidate are kept as
  // masks, so no cluster number is compared at the start of the search. The
  // first usable cluster is found one-hot by a prefix OR of log depth, and its
  // queue head is taken by an AND-OR, so the search has no priority chain.
  // A victim taken at K flushes its cluster late in the cycle, so it only
  // clears the validity of a candidate in that cluster at the end.
  // The clusters above the first set flag of a mask are those above any of
  // its flags, so the mask after the candidate is taken from the search's
  // input and not from its one-hot result.
  localparam int unsigned Levels = $clog2(Clusters) > 0 ? $clog2(Clusters) : 1;

  typedef logic [Clusters-1:0] cluster_mask_t;

  cluster_mask_t [NumParts-1:0] usable_q;
  cluster_mask_t                any_kept;
  cluster_mask_t                any_after_pop;
  cluster_mask_t [NumParts-1:0] after_last_q;
  cluster_mask_t [NumParts-1:0] after_cand_q;
  cb_free_cand_t [NumParts-1:0] cand_q;
  logic          [NumParts-1:0] any_q;
  logic          [NumParts-1:0] claimed_by;
  cluster_mask_t                has_one;  // queue offers a head
  cluster_mask_t                has_two;  // and a line behind it
  cluster_mask_t                take_mask;  // cluster of a victim taken at K

  // Clusters above any set flag, by a log-depth prefix OR
  function automatic cluster_mask_t above_flag(cluster_mask_t flags);
    cluster_mask_t seen;
    seen = flags << 1;
    for (int unsigned level = 0; level < Levels; level++) begin
      seen = seen | (seen << (1 << level));
    end
    return seen;
  endfunction

  // First flag of after, or the first of usable when after has none. The two
  // masks are searched as one of twice the width, so no select waits for the
  // OR of after.
  function automatic cluster_mask_t first_wrapped(cluster_mask_t after, cluster_mask_t usable);
    logic [2*Clusters-1:0] flags;
    logic [2*Clusters-1:0] seen;
    logic [2*Clusters-1:0] first;
    flags = {usable, after};
    seen  = flags << 1;
    for (int unsigned level = 0; level <= Levels; level++) begin
      seen = seen | (seen << (1 << level));
    end
    first = flags & ~seen;
    return first[Clusters-1:0] | first[2*Clusters-1:Clusters];
  endfunction

  function automatic cluster_t onehot_index(cluster_mask_t onehot);
    onehot_index = '0;
    for (int unsigned c = 0; c < Clusters; c++) begin
      onehot_index |= onehot[c] ? cluster_t'(c) : '0;
    end
  endfunction

  function automatic line_t onehot_head(cluster_mask_t onehot, cluster_mask_t second);
    onehot_head = '0;
    for (int unsigned c = 0; c < Clusters; c++) begin
      onehot_head |= onehot[c] ? queue_q[c][second[c]] : '0;
    end
  endfunction

  always_comb begin
    for (int unsigned p = 0; p < NumParts; p++) begin
      claimed_by[p] = claim_i && cand_q[p].valid && claim_line_i == cand_q[p].line;
    end
    for (int unsigned c = 0; c < Clusters; c++) begin
      any_kept[c]      = |free_released[c];
      any_after_pop[c] = |(free_released[c] & ~head_bit[c]);
      has_one[c]       = count_q[c] != '0 && !release_flush[c];
      has_two[c]       = count_q[c] > queue_count_t'(1) && !release_flush[c];
      take_mask[c]     = take_i && take_cluster == cluster_t'(c);
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      usable_q     <= '0;
      after_last_q <= '0;  // the first claim takes the lowest usable cluster
      after_cand_q <= '0;
      cand_q       <= '0;
      any_q        <= '0;
    end else begin
      for (int unsigned p = 0; p < NumParts; p++) begin
        for (int unsigned c = 0; c < Clusters; c++) begin
          usable_q[p][c] <= owned_i[c] && (owner_i[c] == pid_t'(p)) && !draining_i[c] &&
              (pop[c] ? any_after_pop[c] : any_kept[c]);
        end
      end
      for (int unsigned p = 0; p < NumParts; p++) begin
        cluster_mask_t usable;
        cluster_mask_t after_last;
        cluster_mask_t after_claim;
        cluster_mask_t claimed;
        cluster_mask_t kept;
        cluster_mask_t moved;
        cluster_mask_t kept_found;  // kept, if its queue offers a line
        cluster_mask_t moved_found;

        usable = usable_q[p];
        after_last = usable & after_last_q[p];
        after_claim = usable & after_cand_q[p];
        claimed = cluster_mask_t'(1) << cand_q[p].line[LineInClusterW+:ClusterW];
        kept = first_wrapped(after_last, usable);
        moved = first_wrapped(after_claim, usable);
        kept_found = kept & has_one & ~take_mask;
        moved_found = moved & ((claimed & has_two) | (~claimed & has_one)) & ~take_mask;

        any_q[p] <= |usable;
        if (claimed_by[p]) begin
          after_last_q[p] <= after_cand_q[p];
          after_cand_q[p] <= (|after_claim) ? above_flag(after_claim) : above_flag(usable);
          cand_q[p].valid <= |moved_found;
          cand_q[p].line <= line_idx_t'({onehot_index(moved_found), LineInClusterW'(onehot_head(
              moved_found, claimed
          ))});
        end else begin
          after_cand_q[p] <= (|after_last) ? above_flag(after_last) : above_flag(usable);
          cand_q[p].valid <= |kept_found;
          cand_q[p].line <= line_idx_t'({onehot_index(kept_found), LineInClusterW'(onehot_head(
              kept_found, '0
          ))});
        end
      end
    end
  end

  assign free_cand_o = cand_q;
  assign free_any_o  = any_q;

  // WORD READ FOR MAINTENANCE
  // The word is registered, because its select spans every bitmap and its
  // address comes from registers of cb_maint. The engine therefore loads a
  // word only after its address has stood for a cycle.
  logic [31:0] walk_free_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      walk_free_q <= '1;
    end else begin
      walk_free_q <= '1;
      if (32'(walk_cluster_i) < Clusters && 32'(walk_word_i) < Words) begin
        walk_free_q[WordBits-1:0] <= free_q[walk_cluster_i][32'(walk_word_i)*WordBits+:WordBits];
      end
    end
  end

  assign walk_free_o = walk_free_q;

  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET
  // The reset in disable iff looks like a synchronous use to the linter, so that warning is
  // off for the assertions only.
  if (Words * WordBits != Lines || (1 << LineBits) != Lines) begin : g_size_check
    $error("cb_data_free needs a power-of-two line count per cluster");
  end

  claimed_line_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      claim_i |-> 32'(claim_cluster) < Clusters && free_q[claim_cluster][claim_offset]);

  for (genvar r = 0; r < 3; r++) begin : g_release_check
    released_line_used_a :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        release_q[r] |-> 32'(release_cluster[r]) < Clusters &&
                         !free_q[release_cluster[r]][release_offset[r]]);
  end

  if (LineBits < LineInClusterW) begin : g_offset_check
    claim_offset_in_range_a :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        claim_i |-> claim_line_i[LineInClusterW-1:LineBits] == '0);
  end

  claim_is_candidate_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) claim_i |-> $onehot(claimed_by));

  claim_is_head_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      claim_i |-> count_q[claim_cluster] != '0 && queue_q[claim_cluster][0] == claim_offset);

  for (genvar c = 0; c < Clusters; c++) begin : g_queue_check
    queued_lines_free_a :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        count_q[c] != '0 |-> free_q[c][queue_q[c][0]]);

    queue_bounded_a :
    assert property (@(posedge clk_i) disable iff (!rst_n) 32'(count_q[c]) <= QueueDepth);
  end

  for (genvar p = 0; p < NumParts; p++) begin : g_cand_check
    candidate_free_a :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        cand_q[p].valid |->
          free_q[cand_q[p].line[LineInClusterW+:ClusterW]][cand_q[p].line[LineBits-1:0]]);

    candidate_after_mask_a :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        cand_q[p].valid |-> after_cand_q[p] ==
          above_flag(cluster_mask_t'(1) << cand_q[p].line[LineInClusterW+:ClusterW]));
  end
  // verilator lint_on SYNCASYNCNET

endmodule
