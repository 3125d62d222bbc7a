// Data line choice for an allocating miss and per-partition occupancy.
module cb_evict
  import cb_pkg::*;
#(
    parameter cb_cfg_t Cfg = CbCfgFull
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  cb_part_cfg_t  [   NumParts-1:0]           part_cfg_i,
    input  logic          [MaxClusters-1:0]           draining_i,
    input  cb_free_cand_t [   NumParts-1:0]           free_cand_i,
    input  logic          [   NumParts-1:0]           free_any_i,
    input  rand_t         [   NumParts-1:0]           part_draw_i,  // head of each partition stream
    input  cb_alloc_req_t                             alloc_req_i,
    output cb_alloc_rsp_t                             alloc_rsp_o,
    input  cb_occ_evt_t                               occ_i,
    output logic          [   NumParts-1:0][OccW-1:0] occ_o
);

  // RESET
  logic rst_n;

  cb_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned Clusters = Cfg.Clusters;
  localparam int unsigned LineBits = $clog2(Cfg.LinesPerCluster);
  localparam int unsigned CountW = $clog2(MaxClusters + 1);  // 0 .. 64 clusters
  localparam int unsigned ProductW = DrawClusterW + CountW;
  localparam logic [OccW-1:0] OccMax = OccW'(cfg_lines(Cfg));

  localparam int unsigned BoothDigits = (CountW + 2) / 2;
  localparam int unsigned NegW = $clog2(BoothDigits + 1);

  typedef logic [MaxClusters-1:0] cluster_mask_t;
  typedef logic [CountW-1:0] count_t;

  typedef struct packed {
    logic negative;
    logic twice;
    logic once;
  } booth_t;

  // Digit -2 * b[2] + b[1] + b[0] of the bits b = {2d+1, 2d, 2d-1} of a count
  function automatic booth_t booth_digit(logic [2:0] bits);
    booth_digit.negative = bits[2] && !(bits[1] && bits[0]);
    booth_digit.twice    = (bits == 3'b011) || (bits == 3'b100);
    booth_digit.once     = bits[1] ^ bits[0];
  endfunction

  // ELIGIBLE CLUSTERS
  // The map is registered twice. The second stage keeps, for every cluster, its
  // owner and its rank among the owner's eligible clusters, so the draw at K
  // compares a few bits per cluster and selects no mask by partition. Clusters
  // have one owner each, so the ranks of all partitions fit one table.
  localparam cluster_mask_t Present = cluster_mask_t'((65'd1 << Clusters) - 65'd1);

  cluster_mask_t [NumParts-1:0] eligible_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      eligible_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NumParts; p++) begin
        eligible_q[p] <= part_cfg_i[p].clusters & ~draining_i & Present;
      end
    end
  end

  cluster_mask_t                   usable_d;
  pid_t          [MaxClusters-1:0] owner_d;
  count_t        [MaxClusters-1:0] rank_d;
  count_t        [   NumParts-1:0] owned_count_d;

  always_comb begin
    for (int unsigned c = 0; c < MaxClusters; c++) begin
      usable_d[c] = 1'b0;
      owner_d[c]  = '0;
      for (int unsigned p = 0; p < NumParts; p++) begin
        if (eligible_q[p][c]) begin
          usable_d[c] = 1'b1;
          owner_d[c]  = pid_t'(p);
        end
      end
    end
    for (int unsigned c = 0; c < MaxClusters; c++) begin
      rank_d[c] = '0;
      for (int unsigned below = 0; below < c; below++) begin
        rank_d[c] += count_t'(usable_d[below] && owner_d[below] == owner_d[c]);
      end
    end
    for (int unsigned p = 0; p < NumParts; p++) begin
      owned_count_d[p] = count_t'($countones(eligible_q[p]));
    end
  end

  // Radix-4 recoding of each count, registered with it, so that the victim
  // multiply at K sums four rows of the draw instead of seven.
  booth_t [NumParts-1:0][BoothDigits-1:0] booth_d;

  always_comb begin
    for (int unsigned p = 0; p < NumParts; p++) begin
      logic [2*BoothDigits:0] count_bits;

      count_bits = (2 * BoothDigits + 1)'({owned_count_d[p], 1'b0});
      for (int unsigned d = 0; d < BoothDigits; d++) begin
        booth_d[p][d] = booth_digit(count_bits[2*d+:3]);
      end
    end
  end

  cluster_mask_t                                   usable_q;
  pid_t          [MaxClusters-1:0]                 owner_q;
  count_t        [MaxClusters-1:0]                 rank_q;
  count_t        [   NumParts-1:0]                 owned_count_q;
  booth_t        [   NumParts-1:0][BoothDigits-1:0] booth_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      usable_q      <= '0;
      owner_q       <= '0;
      rank_q        <= '0;
      owned_count_q <= '0;
      booth_q       <= '0;
    end else begin
      usable_q      <= usable_d;
      owner_q       <= owner_d;
      rank_q        <= rank_d;
      owned_count_q <= owned_count_d;
      booth_q       <= booth_d;
    end
  end

  cluster_mask_t mask;

  for (genvar c = 0; c < MaxClusters; c++) begin : g_mask
    assign mask[c] = usable_q[c] && owner_q[c] == alloc_req_i.pid;
  end

  // VICTIM DRAW
  // k = floor(draw * n / 2^21) is uniform over 0 .. n-1 to within 2^-21. The
  // victim cluster of every partition is found from the draw at the head of
  // its stream, which is the draw its next allocating miss takes, so the
  // partition of K only selects a result.
  for (genvar p = 0; p < NumParts; p++) begin : g_victim
    logic          [DrawClusterW-1:0]                 cluster_draw;
    logic          [ BoothDigits-1:0][ProductW-1:0] rows;
    logic          [        NegW-1:0]                 negatives;
    logic          [    ProductW-1:0]                 product;
    count_t                                           target;
    cluster_mask_t                                    pick;
    logic                                             unused_product;

    assign cluster_draw = part_draw_i[p][DrawClusterLsb+:DrawClusterW];

    // Partial products
    for (genvar d = 0; d < BoothDigits; d++) begin : g_row
      logic [ProductW-1:0] multiple;

      assign multiple = booth_q[p][d].twice ? ProductW'(cluster_draw) << (2 * d + 1) :
                        booth_q[p][d].once ? ProductW'(cluster_draw) << (2 * d) : '0;
      assign rows[d] = booth_q[p][d].negative ? ~multiple : multiple;
    end

    // Each negative row is added as its complement plus one. The product is
    // below 2^27, so the sum modulo 2^28 is exact.
    always_comb begin
      negatives = '0;
      product   = '0;
      for (int unsigned d = 0; d < BoothDigits; d++) begin
        negatives += NegW'(booth_q[p][d].negative);
        product   += rows[d];
      end
      product += ProductW'(negatives);
    end

    assign target         = product[ProductW-1:DrawClusterW];
    assign unused_product = ^product[DrawClusterW-1:0];

    for (genvar c = 0; c < MaxClusters; c++) begin : g_pick
      assign pick[c] = usable_q[c] && owner_q[c] == pid_t'(p) && rank_q[c] == target;
    end
  end

  // A cluster can be picked only by its owner, so the partition of K gates
  // each cluster once and one encoder serves every partition.
  cluster_mask_t                chosen;
  count_t                       owned_count;
  logic          [ClusterW-1:0] victim_cluster;

  for (genvar c = 0; c < MaxClusters; c++) begin : g_chosen
    logic [NumParts-1:0] owner_pick;

    for (genvar p = 0; p < NumParts; p++) begin : g_part
      assign owner_pick[p] = g_victim[p].pick[c];
    end

    assign chosen[c] = mask[c] && |owner_pick;
  end

  always_comb begin
    victim_cluster = '0;
    for (int unsigned c = 0; c < MaxClusters; c++) begin
      victim_cluster |= chosen[c] ? ClusterW'(c) : '0;
    end
  end

  assign owned_count = owned_count_q[alloc_req_i.pid];

  // RESPONSE
  cb_free_cand_t candidate;
  logic          candidate_ok;
  line_idx_t     victim_line;

  assign candidate    = free_cand_i[alloc_req_i.pid];
  assign candidate_ok = candidate.valid && mask[candidate.line[LineInClusterW+:ClusterW]];

  always_comb begin
    victim_line = '0;
    victim_line[LineInClusterW+:ClusterW] = victim_cluster;
    victim_line[LineBits-1:0] = alloc_req_i.draw[DrawLineLsb+:LineBits];
  end

  always_comb begin
    alloc_rsp_o = '0;
    alloc_rsp_o.no_cluster = (owned_count == '0);
    if (owned_count != '0) begin
      if (free_any_i[alloc_req_i.pid]) begin
        alloc_rsp_o.ok   = candidate_ok;
        alloc_rsp_o.line = candidate.line;
      end else begin
        alloc_rsp_o.ok     = 1'b1;
        alloc_rsp_o.victim = 1'b1;
        alloc_rsp_o.line   = victim_line;
      end
    end
  end

  // OCCUPANCY
  logic [NumParts-1:0][OccW-1:0] occ_q;
  logic [NumParts-1:0]           occ_inc;
  logic [NumParts-1:0][     1:0] occ_dec;
  logic [NumParts-1:0][OccW+1:0] occ_next;

  always_comb begin
    for (int unsigned p = 0; p < NumParts; p++) begin
      occ_inc[p] = occ_i.inc && (occ_i.inc_pid == pid_t'(p));
      occ_dec[p] = 2'(occ_i.dec && (occ_i.dec_pid == pid_t'(p))) +
                   2'(occ_i.dec2 && (occ_i.dec2_pid == pid_t'(p)));
      occ_next[p] = {2'b00, occ_q[p]} + (OccW + 2)'(occ_inc[p]) - (OccW + 2)'(occ_dec[p]);
    end
  end

  // Saturate both ways so that a line lost to an uncorrectable reverse
  // pointer cannot wrap the count. The assertions flag it in testing.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      occ_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NumParts; p++) begin
        if (occ_next[p][OccW+1]) begin
          occ_q[p] <= '0;
        end else if (occ_next[p] > (OccW + 2)'(OccMax)) begin
          occ_q[p] <= OccMax;
        end else begin
          occ_q[p] <= occ_next[p][OccW-1:0];
        end
      end
    end
  end

  assign occ_o = occ_q;

  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET
  // The reset in disable iff looks like a synchronous use to the linter, so that warning is
  // off for the assertions only.
  if (Cfg.Clusters > MaxClusters || Cfg.Clusters < 1) begin : g_cluster_check
    $error("cb_evict supports 1 to 64 clusters");
  end

  if ((1 << LineBits) != Cfg.LinesPerCluster || LineBits > LineInClusterW) begin : g_line_check
    $error("cb_evict needs a power-of-two line count of at most 1,024 per cluster");
  end

  // The register block gives every cluster one owner at most.
  for (genvar c = 0; c < MaxClusters; c++) begin : g_owner_check
    logic [NumParts-1:0] owners;

    for (genvar p = 0; p < NumParts; p++) begin : g_part
      assign owners[p] = eligible_q[p][c];
    end

    one_owner_a :
    assert property (@(posedge clk_i) disable iff (!rst_n) $onehot0(owners));
  end

  draw_is_stream_head_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      alloc_req_i.valid |-> alloc_req_i.draw == part_draw_i[alloc_req_i.pid]);

  victim_owned_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      alloc_req_i.valid && alloc_rsp_o.ok |->
        mask[alloc_rsp_o.line[LineInClusterW+:ClusterW]]);

  for (genvar p = 0; p < NumParts; p++) begin : g_victim_check
    victim_one_cluster_a :
    assert property (@(posedge clk_i) disable iff (!rst_n) owned_count_q[p] != '0 |-> $onehot(
        g_victim[p].pick
    ));

    target_in_range_a :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        owned_count_q[p] != '0 |-> g_victim[p].target < owned_count_q[p]);
  end

  for (genvar p = 0; p < NumParts; p++) begin : g_occ_check
    occupancy_no_underflow_a :
    assert property (@(posedge clk_i) disable iff (!rst_n) !occ_next[p][OccW+1]);

    occupancy_in_range_a :
    assert property (@(posedge clk_i) disable iff (!rst_n) occ_next[p] <= (OccW + 2)'(OccMax));
  end

  // verilator lint_on SYNCASYNCNET

endmodule
