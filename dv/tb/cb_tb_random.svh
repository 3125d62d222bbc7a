// LONG RANDOM TESTS
class cb_random_tests extends cb_store_tests;
  int stress_pids[$] = '{0, 1, 2, 3, 4, 5};
  int mshr_min[NumParts];
  int config_writes;

  function new(cb_env env);
    super.new(env);
  endfunction

  // Partitions 0 to 2 own a cluster each, 3 gets one in mid-traffic, and 4
  // and 5 never own one, so they read through and write around
  task stress_setup();
    env.bring_up();
    env.program_part(0, clusters(0, 1), 2);
    env.program_part(1, clusters(1, 1), 1, 1, 4);
    env.program_part(2, clusters(2, 1), 3, 0, env.cfg.NumMshr, 64, 32);
    foreach (mshr_min[p]) mshr_min[p] = 0;
    mshr_min[1] = 1;
  endtask

  // Backpressure on every channel, memory answers reordered and late, and
  // a few error responses
  function void stress_knobs(bit errors);
    foreach (env.up[i]) begin
      env.up[i].rready_pct = 50 + 15 * i;
      env.up[i].bready_pct = 95 - 15 * i;
      env.up[i].avalid_pct = 75;
      env.up[i].wvalid_pct = 65;
    end
    foreach (env.mem[i]) begin
      env.mem[i].ar_ready_pct = 60 + 10 * i;
      env.mem[i].aw_ready_pct = 85 - 10 * i;
      env.mem[i].w_ready_pct = 70;
      env.mem[i].reorder = 1;
      env.mem[i].latency_jitter = 240;
      env.mem[i].err_permille = errors ? 8 : 0;
    end
    env.stash_pct = 15;
    env.id_range = 6;
    env.max_len = 12;
  endfunction

  function void quiet_knobs();
    foreach (env.up[i]) begin
      env.up[i].rready_pct = 100;
      env.up[i].bready_pct = 100;
      env.up[i].avalid_pct = 100;
      env.up[i].wvalid_pct = 100;
    end
    foreach (env.mem[i]) begin
      env.mem[i].ar_ready_pct = 100;
      env.mem[i].aw_ready_pct = 100;
      env.mem[i].w_ready_pct = 100;
      env.mem[i].err_permille = 0;
      env.mem[i].write_delay = 0;
    end
  endfunction

  // CONFIGURATION UNDER TRAFFIC
  // Each write is one the register block must accept: MSHR minimums stay at
  // one or less, so their sum never passes the MSHR count.
  task reconfigure(bit with_rsv_ways);
    int pid = stress_pids[$urandom_range(2)];
    int choice = $urandom_range(with_rsv_ways ? 5 : 4);
    config_writes++;
    case (choice)
      0: env.reg_write(part_cfg_addr(pid, PartWeight), $urandom_range(9));
      1: begin
        int least = $urandom_range(1);
        int most = $urandom_range(env.cfg.NumMshr, 1);
        mshr_min[pid] = least;
        env.reg_write(part_cfg_addr(pid, PartMshr), {9'd0, 7'(most), 9'd0, 7'(least)});
      end
      2: begin
        int read_rate = $urandom_range(3) == 0 ? 0 : $urandom_range(256, 4);
        int write_rate = $urandom_range(3) == 0 ? 0 : $urandom_range(256, 4);
        env.reg_write(part_cfg_addr(pid, PartTokens), {7'd0, 9'(write_rate), 7'd0, 9'(read_rate)});
      end
      3: begin
        if (env.part_clusters[3] == 0) env.program_part(3, clusters(3, 1), 1);
        else env.reg_write(part_cfg_addr(3, PartWeight), $urandom_range(4));
      end
      4: env.reg_write(part_cfg_addr(pid, PartClustersLo), env.part_clusters[pid][31:0]);
      default: env.reg_write(RegCtrl, {20'd0, 4'($urandom_range(env.cfg.ReserveWays)), 8'd0});
    endcase
  endtask

  // Unregulated partitions with their full MSHR quota, so read-back is quick
  task restore_config();
    for (int p = 0; p < 3; p++) begin
      env.reg_write(part_cfg_addr(p, PartTokens), 32'h0);
      env.reg_write(part_cfg_addr(p, PartMshr), {9'd0, 7'(env.cfg.NumMshr), 16'd0});
    end
  endtask

  task stress_phase(int bursts, bit with_rsv_ways);
    background = 1;
    fork
      while (background) begin
        env.tick($urandom_range(600, 150));
        if (background) reconfigure(with_rsv_ways);
      end
    join_none
    env.random_traffic(bursts, 45, stress_pids, 16, 1_500_000);
    background = 0;
    env.tick(1);
  endtask

  function void pool_lines(ref bit [41:0] lines[$]);
    lines.delete();
    foreach (env.pages[i]) for (int l = 0; l < 64; l++) lines.push_back(env.pages[i][47:6] + 42'(l));
  endfunction

  // The run is meant to reach the MSHR and writeback-buffer limits in every
  // slice and fill partition queues. A run that does not is reported as a
  // failure of its stimulus.
  task check_limits(bit need_wb);
    logic [31:0] value;
    longint      queue_full = 0;
    string       peaks = "";
    foreach (env.mem[s]) begin
      peaks = {peaks, $sformatf(" slice %0d: %0d MSHRs, %0d writeback entries;", s,
                                env.mem[s].mshr_peak, env.mem[s].wb_peak)};
      if (env.mem[s].mshr_peak < int'(env.cfg.NumMshr)) begin
        fail($sformatf("slice %0d had at most %0d MSHRs at memory, %0d built", s,
                       env.mem[s].mshr_peak, env.cfg.NumMshr));
      end
      if (need_wb && env.mem[s].wb_peak < int'(env.cfg.NumWb)) begin
        fail($sformatf("slice %0d had at most %0d writeback entries at memory, %0d built", s,
                       env.mem[s].wb_peak, env.cfg.NumWb));
      end
    end
    env.tick(QuiesceCycles);
    foreach (stress_pids[i]) begin
      env.read_counter(stress_pids[i], CntRegStallQfull, value);
      queue_full += value;
    end
    figure = $sformatf("%s %0d queue-full cycles, %0d register writes in traffic", peaks,
                       queue_full, config_writes);
    if (queue_full == 0) fail("no partition queue was ever full");
  endtask

  // Each SAE starts a rekey that spreads later installs over other sets, so
  // SAE victims alone need not fill the writeback buffer. CLEAN of the whole
  // cache writes the dirty storm lines back through the same buffer.
  task clean_while_busy();
    bit ok = 1;
    while (background && ok) begin
      env.tick(200);
      maint_done(OpClean, ScopeAll, '0, 0, ok);
    end
  endtask

  // Misses of one partition held to one MSHR, sent from every port to one
  // slice, fill that partition's queue there
  task queue_squeeze();
    bit [41:0] cursor = 42'h2800_0000;
    env.reg_write(part_cfg_addr(1, PartMshr), {9'd0, 7'd1, 9'd0, 7'd1});
    for (int i = 0; i < 64; i++) begin
      int port = i % NumPorts;
      while (env.up[port].outstanding >= 24) env.tick();
      env.send(env.new_read(port, {env.line_in_slice(0, cursor), 6'd0}, 1, 0, 6, BurstIncr, i % 4));
    end
    env.wait_idle();
  endtask

  // Random traffic of every burst kind from four ports and six partitions
  // over shared lines, with a reset in the middle
  task rnd_stress(int bursts, bit force_sae);
    bit [41:0]   lines[$];
    longint      errors_before;
    bit          vary_rsv_ways = !force_sae;
    logic [31:0] value;
    cb_burst     first_read, first_write;
    env.track_limits = 1;
    stress_setup();
    if (force_sae) env.reg_write(RegCtrl, 32'h0);
    env.make_pool(5);
    stress_knobs(1);
    fork
      stress_phase(bursts, vary_rsv_ways);
    join_none
    env.tick(bursts * 4);
    disable fork;
    background = 0;

    // reset in mid-traffic, with a read and a write queued for its first cycle
    pool_lines(lines);
    env.reset_assert();
    errors_before = env.total_mem_errors();
    env.tick(6);
    first_read = env.new_read(2, {lines[5], 6'd0}, 0, 3, 4, BurstWrap, 1);
    first_write = env.new_write(3, {lines[9], 6'd0}, 4, 1, 5, BurstIncr, 2, 0, 0);
    env.send(first_read);
    env.send(first_write);
    env.reset_release();
    env.wait_done(first_read, 200_000);
    env.wait_done(first_write, 200_000);

    stress_setup();
    if (force_sae) env.reg_write(RegCtrl, 32'h0);
    stress_knobs(1);
    stress_phase(bursts, vary_rsv_ways);
    quiet_knobs();
    queue_squeeze();
    restore_config();
    if (force_sae) begin
      bit [41:0] storm[$];
      foreach (env.mem[i]) env.mem[i].write_delay = 1500;
      background = 1;
      fork
        begin
          set_storm(3, storm);
          background = 0;
        end
        clean_while_busy();
      join
      foreach (env.mem[i]) env.mem[i].write_delay = 0;
      foreach (storm[i]) lines.push_back(storm[i]);
    end
    env.read_back(lines, 0);
    read_global(RegMemErrCount, value);
    if (value != 32'(env.total_mem_errors() - errors_before)) begin
      fail($sformatf("MEM_ERR_COUNT %0d, memory sent %0d error responses since reset", value,
                     env.total_mem_errors() - errors_before));
    end
    read_global(RegSaeCount, value);
    $display("INFO: %0d SAEs after the reset", value);
    if (force_sae && value == 0) fail("no SAE with no reserve ways");
    env.check_request_counts();
    check_limits(force_sae);
  endtask

  // DISPATCH
  virtual task run(string name);
    case (name)
      "rnd_stress": rnd_stress(1200, 0);
      "rnd_stress_sae": rnd_stress(1200, 1);
      default: super.run(name);
    endcase
  endtask
endclass
