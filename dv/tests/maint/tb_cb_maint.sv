// Unit testbench of cb_maint: walk order, skipped lines, retries, REASSIGN wait and reset.
module tb_cb_maint;
  import cb_pkg::*;

`ifdef FULL
  localparam cb_cfg_t Cfg = CbCfgFull;
`else
  localparam cb_cfg_t Cfg = CbCfgReduced;
`endif
  localparam int unsigned SliceId = 1;
  localparam int unsigned Clusters = Cfg.Clusters;
  localparam int unsigned Lines = Cfg.LinesPerCluster;
  localparam int unsigned WordBits = (Lines < 32) ? Lines : 32;
  localparam int unsigned PipeLatency = 20;
  localparam int unsigned AddrRetries = 3;
  localparam int unsigned Watchdog = 5_000_000;

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned errors;
  string test_name;

  // DUT SIGNALS
  cb_maint_cmd_t cmd;
  cb_part_cfg_t [NumParts-1:0] part_cfg;
  logic svc_valid;
  cb_op_t svc_op;
  logic svc_take;
  logic wb_free_any;
  wb_id_t wb_free_id;
  logic wb_take;
  logic [ClusterW-1:0] walk_cluster;
  logic [4:0] walk_word;
  logic [31:0] walk_free;
  cb_pipe_t d3;
  logic d3_advance;
  logic [MaxMshr-1:0] mshr_valid;
  logic busy;

  cb_maint #(
      .Cfg    (Cfg),
      .SliceId(SliceId)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cmd_i         (cmd),
      .part_cfg_i    (part_cfg),
      .svc_valid_o   (svc_valid),
      .svc_op_o      (svc_op),
      .svc_take_i    (svc_take),
      .wb_free_any_i (wb_free_any),
      .wb_free_id_i  (wb_free_id),
      .wb_take_o     (wb_take),
      .walk_cluster_o(walk_cluster),
      .walk_word_o   (walk_word),
      .walk_free_i   (walk_free),
      .d3_i          (d3),
      .d3_advance_i  (d3_advance),
      .mshr_valid_i  (mshr_valid),
      .busy_o        (busy)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic void fail(string what);
    errors++;
    $display("ERROR %0d %s: %s", cycle, test_name, what);
  endfunction

  // FREE BITMAP
  // The word is registered from the fetch address, as cb_data gives it.
  bit free_map[Clusters][Lines];

  always @(posedge clk) begin
    walk_free <= '1;
    if (32'(walk_cluster) < Clusters && 32'(walk_word) * WordBits < Lines) begin
      for (int b = 0; b < WordBits; b++) begin
        walk_free[b] <= free_map[walk_cluster][32'(walk_word)*WordBits+b];
      end
    end
  end

  // SLOTS AND PIPELINE
  // Taken ops leave D3 after a fixed latency, stretched by random holds. An op
  // by address is retried a few times before it is done.
  int unsigned take_pct;
  int unsigned wb_pct;
  int unsigned hold_pct;
  cb_op_t      taken[$];
  cb_op_t      in_pipe[$];
  int unsigned due[$];
  int unsigned addr_exits;
  int unsigned mshr_life[MaxMshr];

  always @(negedge clk) begin
    wb_free_any = $urandom_range(99) < wb_pct;
    wb_free_id  = wb_id_t'($urandom_range(Cfg.NumWb - 1));
    d3_advance  = $urandom_range(99) >= hold_pct;
    d3          = '0;
    if (rst_n && in_pipe.size() != 0 && due[0] <= cycle) begin
      d3.valid = 1'b1;
      d3.op    = in_pipe[0];
      d3.act   = ActMaint;
      if (in_pipe[0].kind == OpMaintAddr && addr_exits < AddrRetries) d3.act = ActRetry;
    end
    for (int m = 0; m < MaxMshr; m++) begin
      if (mshr_life[m] != 0) mshr_life[m]--;
      mshr_valid[m] = mshr_life[m] != 0;
    end
    #1 svc_take = svc_valid && ($urandom_range(99) < take_pct);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (svc_take) begin
        if (!svc_valid) fail("take without an op");
        if (wb_take !== svc_op.wb_valid) fail("writeback take differs from the op's need");
        if (svc_op.wb_valid && !wb_free_any) fail("op that needs a writeback entry sent without one");
        if (svc_op.wb_valid && svc_op.wb !== wb_free_id) fail("op carries another writeback entry");
        taken.push_back(svc_op);
        in_pipe.push_back(svc_op);
        due.push_back(cycle + PipeLatency);
      end else if (wb_take) begin
        fail("writeback take without an op");
      end
      if (d3.valid && d3_advance) begin
        if (d3.op.kind == OpMaintAddr) addr_exits++;
        void'(in_pipe.pop_front());
        void'(due.pop_front());
      end
      if (cycle > Watchdog) begin
        $display("FAIL tb_cb_maint: cycle watchdog in %s", test_name);
        $finish;
      end
    end
  end

  // STIMULUS
  task automatic tick(int unsigned cycles = 1);
    repeat (cycles) @(posedge clk);
  endtask

  // Ops in flight are lost with the reset
  task automatic reset_dut();
    rst_n = 1'b0;
    taken.delete();
    in_pipe.delete();
    due.delete();
    foreach (mshr_life[m]) mshr_life[m] = 0;
    tick(3);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic random_map(int unsigned used_pct);
    foreach (free_map[c, l]) free_map[c][l] = $urandom_range(99) >= used_pct;
  endtask

  task automatic start(maint_op_e op, maint_scope_e scope, pid_t pid, line_addr_t line,
                       int unsigned cluster);
    @(negedge clk);
    taken.delete();
    addr_exits  = 0;
    cmd         = '0;
    cmd.start   = 1'b1;
    cmd.op      = op;
    cmd.scope   = scope;
    cmd.pid     = pid;
    cmd.line    = line;
    cmd.cluster = ClusterW'(cluster);
    @(negedge clk);
    cmd.start = 1'b0;
  endtask

  task automatic wait_idle(int unsigned limit);
    int unsigned waited = 0;
    tick(2);
    while (busy) begin
      tick();
      if (++waited > limit) begin
        fail("busy never fell");
        return;
      end
    end
    if (in_pipe.size() != 0) fail($sformatf("idle with %0d ops in the pipeline", in_pipe.size()));
  endtask

  // The ops of a walk are the used lines of the clusters in scope, ascending
  task automatic check_walk(logic [MaxClusters-1:0] scope, maint_op_e op);
    line_idx_t expected[$];
    for (int c = 0; c < Clusters; c++) begin
      if (!scope[c]) continue;
      for (int l = 0; l < Lines; l++) begin
        if (!free_map[c][l]) expected.push_back(line_idx_t'({6'(c), 10'(l)}));
      end
    end
    if (taken.size() != expected.size()) begin
      fail($sformatf("%0d ops for %0d used lines", taken.size(), expected.size()));
    end
    foreach (taken[i]) begin
      if (i >= expected.size()) break;
      if (taken[i].kind !== OpMaintLine || taken[i].dline !== expected[i] ||
          taken[i].mop !== (op == MaintReassign ? MaintCleanInval : op) ||
          taken[i].wb_valid !== (op != MaintInval)) begin
        fail($sformatf("op %0d: kind %s line %h op %s, expected line %h", i, taken[i].kind.name(),
                       taken[i].dline, taken[i].mop.name(), expected[i]));
        break;
      end
    end
  endtask

  function automatic line_addr_t line_in_slice(int unsigned slice);
    line_addr_t line;
    do line = {$urandom(), $urandom()}; while (slice_of(line) != slice_id_t'(slice));
    return line;
  endfunction

  // TESTS
  task automatic t_scopes();
    logic [MaxClusters-1:0] all_built;
    all_built = MaxClusters'((65'd1 << Clusters) - 1);
    test_name = "scopes";
    random_map(30);
    part_cfg = '0;
    part_cfg[3].clusters = all_built & 64'h5;
    for (int l = 0; l < Lines; l++) free_map[0][l] = 1'b1;  // an empty cluster in scope
    start(MaintClean, ScopeAll, '0, '0, 0);
    wait_idle(40 * Clusters * Lines);
    check_walk(all_built, MaintClean);
    start(MaintInval, ScopePart, 4'd3, '0, 0);
    wait_idle(40 * Clusters * Lines);
    check_walk(part_cfg[3].clusters, MaintInval);
    start(MaintCleanInval, ScopePart, 4'd9, '0, 0);
    wait_idle(100);
    check_walk('0, MaintCleanInval);
  endtask

  task automatic t_addr();
    line_addr_t line;
    test_name = "addr";
    line = line_in_slice(SliceId);
    start(MaintCleanInval, ScopeAddr, '0, line, 0);
    wait_idle(2000);
    if (taken.size() != AddrRetries + 1) begin
      fail($sformatf("%0d ops by address for %0d retries", taken.size(), AddrRetries));
    end
    foreach (taken[i]) begin
      if (taken[i].kind !== OpMaintAddr || taken[i].line !== line) fail("op by address");
    end
    line = line_in_slice(SliceId ^ 2);
    start(MaintClean, ScopeAddr, '0, line, 0);
    tick(3);
    if (busy) fail("busy for a line of another slice");
    wait_idle(10);
    if (taken.size() != 0) fail("op sent for a line of another slice");
  endtask

  // MSHRs valid in the first cycles of a REASSIGN hold it up, later ones do not
  task automatic t_reassign();
    int unsigned walk_limit;
    walk_limit = 40 * Lines + 2000;
    test_name  = "reassign";
    random_map(60);
    mshr_life[5] = walk_limit + 600;
    start(MaintReassign, ScopeAddr, '0, '0, Clusters - 1);
    tick(3);
    mshr_life[9] = walk_limit + 700;
    wait_idle(2 * walk_limit);
    if (mshr_life[9] != 0 || mshr_life[5] != 0) fail("REASSIGN finished before its MSHRs retired");
    check_walk(MaxClusters'(1) << (Clusters - 1), MaintReassign);
    start(MaintReassign, ScopeAddr, '0, '0, 0);
    tick(30);
    mshr_life[7] = 4 * walk_limit;
    wait_idle(walk_limit);
    if (mshr_life[7] == 0) fail("REASSIGN waited for an MSHR allocated after its start");
    check_walk(MaxClusters'(1), MaintReassign);
    foreach (mshr_life[m]) mshr_life[m] = 0;
  endtask

  task automatic t_reset_mid_walk();
    test_name = "reset_mid_walk";
    random_map(50);
    start(MaintClean, ScopeAll, '0, '0, 0);
    tick(40);
    if (!busy) fail("walk over too early for the test");
    reset_dut();
    if (busy || svc_valid) fail("engine not idle after reset");
    tick(50);
    if (busy || svc_valid) fail("engine restarted after reset");
    start(MaintInval, ScopeAll, '0, '0, 0);
    wait_idle(40 * Clusters * Lines);
    check_walk(MaxClusters'((65'd1 << Clusters) - 1), MaintInval);
  endtask

  initial begin
    // Fall from high, so that the reset stages see an edge whatever the
    // random start value of rst_n
    rst_n = 1'b1;
    #0 rst_n = 1'b0;
    errors    = 0;
    cycle     = 0;
    cmd       = '0;
    part_cfg  = '0;
    take_pct  = 40;
    wb_pct    = 80;
    hold_pct  = 10;
    test_name = "reset";
    reset_dut();
    t_scopes();
    t_addr();
    t_reassign();
    take_pct = 100;
    hold_pct = 0;
    t_scopes();
    t_reset_mid_walk();
    if (errors == 0) $display("PASS tb_cb_maint");
    else $display("FAIL tb_cb_maint: %0d errors", errors);
    $finish;
  end

endmodule
