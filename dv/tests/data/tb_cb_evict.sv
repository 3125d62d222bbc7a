// Unit testbench of the victim draw, free-line choice and occupancy counters.
module tb_cb_evict;
  timeunit 1ns; timeprecision 10ps;

  import cb_pkg::*;

  import "DPI-C" function void exit(int status);

  localparam cb_cfg_t Cfg = CbCfgFull;
  localparam int unsigned Watchdog = 400_000;
  localparam int unsigned Draws = 100_000;
  localparam int unsigned LineGroups = 16;  // line bins per cluster for the second test

  logic                                      clk;
  logic                                      rst_n;
  cb_part_cfg_t  [   NumParts-1:0]           part_cfg;
  logic          [MaxClusters-1:0]           draining;
  cb_free_cand_t [   NumParts-1:0]           free_cand;
  logic          [   NumParts-1:0]           free_any;
  cb_alloc_req_t                             alloc_req;
  rand_t         [   NumParts-1:0]           part_draw;
  rand_t         [   NumParts-1:0]           other_draws;  // heads of the other streams
  cb_alloc_rsp_t                             alloc_rsp;
  cb_occ_evt_t                               occ_evt;
  logic          [   NumParts-1:0][OccW-1:0] occ;

  cb_evict #(
      .Cfg(Cfg)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .part_cfg_i (part_cfg),
      .draining_i (draining),
      .free_cand_i(free_cand),
      .free_any_i (free_any),
      .part_draw_i(part_draw),
      .alloc_req_i(alloc_req),
      .alloc_rsp_o(alloc_rsp),
      .occ_i      (occ_evt),
      .occ_o      (occ)
  );

  // The requester's draw is the head of its stream
  always_comb begin
    part_draw = other_draws;
    part_draw[alloc_req.pid] = alloc_req.draw;
  end

  // CLOCK AND WATCHDOG
  int unsigned cycles;

  initial clk = 1'b0;
  always #1 clk = !clk;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > Watchdog) fail("watchdog expired");
  end

  task automatic fail(string reason);
    $display("FAIL tb_cb_evict: %s", reason);
    exit(1);
  endtask

  // REFERENCE MODEL
  // Victim cluster: k = floor(draw * n / 2^21), then the k-th eligible
  // cluster counting from cluster 0.
  function automatic logic [MaxClusters-1:0] model_mask(int unsigned pid);
    return part_cfg[pid].clusters & ~draining;
  endfunction

  function automatic int model_victim_cluster(logic [MaxClusters-1:0] mask, rand_t draw);
    longint unsigned n;
    longint unsigned k;
    longint unsigned seen;
    n = $countones(mask);
    k = (longint'(draw[31:11]) * n) >> 21;
    seen = 0;
    for (int c = 0; c < MaxClusters; c++) begin
      if (mask[c]) begin
        if (seen == k) return c;
        seen++;
      end
    end
    return -1;
  endfunction

  // Upper 1% point of chi-square by the Wilson-Hilferty approximation.
  function automatic real chi2_limit(int unsigned df);
    real z;
    real term;
    z = 2.3263;
    term = 1.0 - 2.0 / (9.0 * df) + z * $sqrt(2.0 / (9.0 * df));
    return df * term * term * term;
  endfunction

  task automatic settle();
    @(posedge clk);
    @(posedge clk);
    #0.5;
  endtask

  task automatic check_victim(int unsigned pid, rand_t draw);
    logic [MaxClusters-1:0] mask;
    int                     cluster;
    for (int p = 0; p < NumParts; p++) other_draws[p] = $urandom();
    alloc_req = '{valid: 1'b1, pid: pid_t'(pid), draw: draw};
    #0.1;
    mask = model_mask(pid);
    if (mask == '0) begin
      if (!alloc_rsp.no_cluster || alloc_rsp.ok) fail("no_cluster expected");
      return;
    end
    cluster = model_victim_cluster(mask, draw);
    if (alloc_rsp.no_cluster || !alloc_rsp.ok || !alloc_rsp.victim) begin
      fail($sformatf("victim expected for pid %0d", pid));
    end
    if (alloc_rsp.line !== line_idx_t'({cluster[ClusterW-1:0], draw[10:1]})) begin
      fail($sformatf(
           "victim line %h, model cluster %0d line %0d", alloc_rsp.line, cluster, draw[10:1]));
    end
  endtask

  // TESTS
  int unsigned                   model_occ   [   NumParts];
  int unsigned                   cluster_hits[MaxClusters];
  int unsigned                   group_hits  [MaxClusters] [LineGroups];
  logic        [MaxClusters-1:0] mask;

  initial begin
    void'($urandom(32'd20261));
    cycles    = 0;
    // Fall from high, so that the reset stages see an edge whatever the
    // random start value of rst_n
    rst_n = 1'b1;
    #0 rst_n = 1'b0;
    part_cfg  = '0;
    draining  = '0;
    free_cand = '0;
    free_any  = '0;
    alloc_req = '0;
    other_draws = '0;
    occ_evt   = '0;
    // Release between edges, so that the unit sees it at the third edge
    repeat (2) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    // k-th owned cluster against the model, random maps and drains
    for (int trial = 0; trial < 3000; trial++) begin
      for (int p = 0; p < NumParts; p++) part_cfg[p].clusters = '0;
      for (int c = 0; c < MaxClusters; c++) begin
        if ($urandom_range(0, 3) != 0) part_cfg[$urandom_range(0, NumParts-1)].clusters[c] = 1'b1;
      end
      draining = {$urandom(), $urandom()} & {$urandom(), $urandom()} & {$urandom(), $urandom()};
      if (trial % 7 == 0) part_cfg[trial%NumParts].clusters = '0;
      if (trial % 11 == 0) begin
        int unsigned only;
        only = $urandom_range(0, 63);
        for (int p = 0; p < NumParts; p++) part_cfg[p].clusters[only] = 1'b0;
        part_cfg[trial%NumParts].clusters = 64'(1) << only;
      end
      settle();
      for (int i = 0; i < 8; i++) begin
        check_victim(trial % NumParts, $urandom());
      end
      check_victim(trial % NumParts, 32'hFFFF_FFFF);
      check_victim(trial % NumParts, 32'h0000_0000);
    end

    // Every count of owned clusters, with draws on both sides of each rank boundary
    draining = '0;
    for (int unsigned owned = 1; owned <= MaxClusters; owned++) begin
      int unsigned pid;
      int unsigned placed;

      pid = owned % NumParts;
      for (int p = 0; p < NumParts; p++) part_cfg[p].clusters = '0;
      placed = 0;
      while (placed < owned) begin
        int unsigned c;
        c = $urandom_range(0, MaxClusters - 1);
        if (!part_cfg[pid].clusters[c]) begin
          part_cfg[pid].clusters[c] = 1'b1;
          placed++;
        end
      end
      settle();

      for (int unsigned rank = 1; rank < owned; rank++) begin
        longint unsigned boundary;
        boundary = ((longint'(rank) << 21) + owned - 1) / owned;
        check_victim(pid, {21'(boundary), 11'($urandom())});
        check_victim(pid, {21'(boundary - 1), 11'($urandom())});
      end
      check_victim(pid, $urandom());
      check_victim(pid, 32'hFFFF_FFFF);
      check_victim(pid, 32'h0000_0000);
    end

    // Free-line choice
    for (int p = 0; p < NumParts; p++) part_cfg[p].clusters = '0;
    part_cfg[5].clusters = 64'h0000_00F0_0000_0F00;
    draining = '0;
    draining[9] = 1'b1;
    settle();
    free_any[5] = 1'b1;
    free_cand[5] = '{valid: 1'b1, line: line_idx_t'({6'd10, 10'd77})};
    alloc_req = '{valid: 1'b1, pid: 4'd5, draw: $urandom()};
    #0.1;
    if (!alloc_rsp.ok || alloc_rsp.victim || alloc_rsp.line !== line_idx_t'({6'd10, 10'd77})) begin
      fail("free candidate not taken");
    end
    free_cand[5].valid = 1'b0;
    #0.1;
    if (alloc_rsp.ok || alloc_rsp.no_cluster) fail("ok without a ready candidate");
    free_cand[5] = '{valid: 1'b1, line: line_idx_t'({6'd9, 10'd3})};
    #0.1;
    if (alloc_rsp.ok) fail("candidate in a draining cluster taken");
    free_any[5] = 1'b0;
    #0.1;
    if (!alloc_rsp.ok || !alloc_rsp.victim || alloc_rsp.line[15:10] == 6'd9) begin
      fail("victim in a draining cluster");
    end

    // Uniformity of the victim draw over a partition of five clusters
    part_cfg[5].clusters = 64'h8000_0100_0006_0008;
    draining = '0;
    settle();
    mask = model_mask(5);
    for (int c = 0; c < MaxClusters; c++) begin
      cluster_hits[c] = 0;
      for (int g = 0; g < LineGroups; g++) group_hits[c][g] = 0;
    end
    for (int i = 0; i < Draws; i++) begin
      alloc_req = '{valid: 1'b1, pid: 4'd5, draw: $urandom()};
      #0.1;
      cluster_hits[alloc_rsp.line[15:10]]++;
      group_hits[alloc_rsp.line[15:10]][alloc_rsp.line[9:6]]++;
      if (!mask[alloc_rsp.line[15:10]]) fail("victim outside the partition");
    end
    begin
      real expect_cluster;
      real expect_group;
      real stat_cluster;
      real stat_group;
      int unsigned owned;
      owned = $countones(mask);
      expect_cluster = real'(Draws) / owned;
      expect_group = expect_cluster / LineGroups;
      stat_cluster = 0.0;
      stat_group = 0.0;
      for (int c = 0; c < MaxClusters; c++) begin
        if (mask[c]) begin
          stat_cluster += (cluster_hits[c] - expect_cluster) ** 2 / expect_cluster;
          for (int g = 0; g < LineGroups; g++) begin
            stat_group += (group_hits[c][g] - expect_group) ** 2 / expect_group;
          end
        end
      end
      $display("chi-square over %0d clusters: %f (1%% limit %f)", owned, stat_cluster, chi2_limit(
               owned - 1));
      $display("chi-square over %0d line groups: %f (1%% limit %f)", owned * LineGroups,
               stat_group, chi2_limit(owned * LineGroups - 1));
      if (stat_cluster > chi2_limit(owned - 1)) fail("cluster draw rejected at 1%");
      if (stat_group > chi2_limit(owned * LineGroups - 1)) fail("line draw rejected at 1%");
    end
    alloc_req = '0;

    // Occupancy against a counter model
    for (int p = 0; p < NumParts; p++) model_occ[p] = 0;
    for (int i = 0; i < 20000; i++) begin
      occ_evt = '0;
      @(negedge clk);
      occ_evt.inc = 1'($urandom_range(0, 1));
      occ_evt.inc_pid = pid_t'($urandom_range(0, 3));
      occ_evt.dec = $urandom_range(0, 2) == 0;
      occ_evt.dec_pid = pid_t'($urandom_range(0, 3));
      occ_evt.dec2 = $urandom_range(0, 4) == 0;
      occ_evt.dec2_pid = pid_t'($urandom_range(0, 3));
      if (occ_evt.inc) model_occ[occ_evt.inc_pid]++;
      if (occ_evt.dec && model_occ[occ_evt.dec_pid] > 0) begin
        model_occ[occ_evt.dec_pid]--;
      end else begin
        occ_evt.dec = 1'b0;
      end
      if (occ_evt.dec2 && model_occ[occ_evt.dec2_pid] > 0) begin
        model_occ[occ_evt.dec2_pid]--;
      end else begin
        occ_evt.dec2 = 1'b0;
      end
      @(posedge clk);
      #0.1;
      for (int p = 0; p < NumParts; p++) begin
        if (occ[p] != OccW'(model_occ[p])) begin
          fail($sformatf("occupancy of %0d is %0d, model %0d", p, occ[p], model_occ[p]));
        end
      end
    end

    // Reset in the middle of occupancy traffic clears the counters
    occ_evt = '{inc: 1'b1, inc_pid: 4'd2, dec: 1'b0, dec_pid: '0, dec2: 1'b0, dec2_pid: '0};
    @(negedge clk);
    rst_n = 1'b0;
    #0.1;
    if (occ != '0) fail("occupancy not cleared by reset");
    occ_evt = '0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    // The unit's reset stage holds it in reset for one more edge
    @(negedge clk);
    occ_evt = '{inc: 1'b1, inc_pid: 4'd2, dec: 1'b0, dec_pid: '0, dec2: 1'b0, dec2_pid: '0};
    @(posedge clk);
    #0.1;
    if (occ[2] != OccW'(1)) fail("first event after reset lost");

    $display("PASS tb_cb_evict");
    $finish(0);
  end

endmodule
