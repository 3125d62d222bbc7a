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
    input  cb_alloc_req_t                             alloc_req_i,
    output cb_alloc_rsp_t                             alloc_rsp_o,
    input  cb_occ_evt_t                               occ_i,
    output logic          [   NumParts-1:0][OccW-1:0] occ_o
);

  localparam int unsigned Clusters = Cfg.Clusters;
  localparam int unsigned LineBits = $clog2(Cfg.LinesPerCluster);
  localparam int unsigned CountW = $clog2(MaxClusters + 1);  // 0 .. 64 clusters
  localparam int unsigned ProductW = DrawClusterW + CountW;
  localparam logic [OccW-1:0] OccMax = OccW'(cfg_lines(Cfg));

  typedef logic [MaxClusters-1:0] cluster_mask_t;
  typedef logic [CountW-1:0] count_t;

  // ELIGIBLE CLUSTERS
  // The mask and count of each partition are registered because they change
  // only with the cluster map, which keeps popcounts off the K path.
  localparam cluster_mask_t Present = cluster_mask_t'((65'd1 << Clusters) - 65'd1);

  cluster_mask_t [NumParts-1:0] eligible_d;
  cluster_mask_t [NumParts-1:0] eligible_q;
  count_t        [NumParts-1:0] owned_count_d;
  count_t        [NumParts-1:0] owned_count_q;

  always_comb begin
    for (int unsigned p = 0; p < NumParts; p++) begin
      eligible_d[p]    = part_cfg_i[p].clusters & ~draining_i & Present;
      owned_count_d[p] = count_t'($countones(eligible_d[p]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eligible_q    <= '0;
      owned_count_q <= '0;
    end else begin
      eligible_q    <= eligible_d;
      owned_count_q <= owned_count_d;
    end
  end

  // VICTIM DRAW
  // k = floor(draw * n / 2^21) is uniform over 0 .. n-1 to within 2^-21.
  cluster_mask_t                    mask;
  count_t                           owned_count;
  logic          [DrawClusterW-1:0] cluster_draw;
  logic          [    ProductW-1:0] product;
  count_t                           target;

  assign mask         = eligible_q[alloc_req_i.pid];
  assign owned_count  = owned_count_q[alloc_req_i.pid];
  assign cluster_draw = alloc_req_i.draw[DrawClusterLsb+:DrawClusterW];
  assign product      = ProductW'(cluster_draw) * ProductW'(owned_count);
  assign target       = product[ProductW-1:DrawClusterW];

  logic unused_product;
  assign unused_product = ^product[DrawClusterW-1:0];

  // K-th owned cluster
  // Inclusive prefix counts by a log-depth tree, then the one owned cluster
  // whose count reaches k + 1.
  localparam int unsigned Levels = $clog2(MaxClusters);

  count_t [       Levels:0][MaxClusters-1:0] prefix;
  count_t                                    target_inclusive;
  logic   [MaxClusters-1:0]                  pick_onehot;
  logic   [   ClusterW-1:0]                  victim_cluster;

  always_comb begin
    prefix = '0;
    for (int unsigned c = 0; c < MaxClusters; c++) begin
      prefix[0][c] = count_t'(mask[c]);
    end
    for (int unsigned level = 0; level < Levels; level++) begin
      for (int unsigned c = 0; c < MaxClusters; c++) begin
        if (c >= (1 << level)) begin
          prefix[level+1][c] = prefix[level][c] + prefix[level][c-(1<<level)];
        end else begin
          prefix[level+1][c] = prefix[level][c];
        end
      end
    end
  end

  assign target_inclusive = target + 1'b1;

  always_comb begin
    for (int unsigned c = 0; c < MaxClusters; c++) begin
      pick_onehot[c] = mask[c] && (prefix[Levels][c] == target_inclusive);
    end
  end

  always_comb begin
    victim_cluster = '0;
    for (int unsigned c = 0; c < MaxClusters; c++) begin
      victim_cluster |= pick_onehot[c] ? ClusterW'(c) : '0;
    end
  end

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
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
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

  victim_one_cluster_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_req_i.valid && alloc_rsp_o.victim |-> $onehot(
      pick_onehot
  ));

  victim_owned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_req_i.valid && alloc_rsp_o.ok |->
        mask[alloc_rsp_o.line[LineInClusterW+:ClusterW]]);

  target_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_req_i.valid && owned_count != '0 |-> target < owned_count);

  for (genvar p = 0; p < NumParts; p++) begin : g_occ_check
    occupancy_no_underflow_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !occ_next[p][OccW+1]);

    occupancy_in_range_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) occ_next[p] <= (OccW + 2)'(OccMax));
  end

  // verilator lint_on SYNCASYNCNET

endmodule
