// FLOW-CONTROL, DRAW AND PORT TESTS
class cb_flow_tests extends cb_service_tests;
  localparam int unsigned ScanLines = 48_000;  // lines indexed to find shared tag sets
  localparam int unsigned SaeWays = CbCfgReduced.BaseWays;  // ways in use with RSV_WAYS 0

  // Lines of one slice by candidate sets under one index key, keyed by
  // set0 * TagSets + set1
  bit [41:0] by_sets[NumSlices][int][$];
  longint    system_draws[NumSlices];  // next SAE victim draw of the system stream since the last RAND_KEY load
  bit [127:0] index_key[NumSlices];

  function new(cb_env env);
    super.new(env);
  endfunction

  // TAG SETS
  function void index_sets(bit [127:0] key, bit [41:0] line, output int set0, output int set1);
    bit [127:0] cipher;
    cbm_aes128(key, {86'd0, line}, cipher);
    set0 = int'(cipher[11:0]) & (int'(env.cfg.TagSets) - 1);
    set1 = int'(cipher[23:12]) & (int'(env.cfg.TagSets) - 1);
  endfunction

  function int pair_of(bit [127:0] key, bit [41:0] line);
    int set0, set1;
    index_sets(key, line, set0, set1);
    return set0 * int'(env.cfg.TagSets) + set1;
  endfunction

  // Sort ScanLines fresh lines from cursor on by slice and candidate sets
  function void scan_sets(bit [127:0] keys[NumSlices], ref bit [41:0] cursor);
    foreach (by_sets[s]) by_sets[s].delete();
    repeat (ScanLines) begin
      int slice;
      cursor++;
      slice = slice_of_line(cursor);
      by_sets[slice][pair_of(keys[slice], cursor)].push_back(cursor);
    end
  endfunction

  // The pair of slice with the most scanned lines, avoiding the given sets
  function int crowded_pair(int slice, bit used0[int], bit used1[int]);
    int best = -1;
    int best_count = 0;
    foreach (by_sets[slice][pair]) begin
      int set0 = pair / int'(env.cfg.TagSets);
      int set1 = pair % int'(env.cfg.TagSets);
      if (used0.exists(set0) || used1.exists(set1)) continue;
      if (by_sets[slice][pair].size() > best_count) begin
        best = pair;
        best_count = by_sets[slice][pair].size();
      end
    end
    return best;
  endfunction

  // Keys of every slice are the reset key until a rekey
  function void zero_index_keys();
    foreach (index_key[s]) index_key[s] = '0;
  endfunction

  task load_rand_key(bit [127:0] key);
    env.write_key(RegRandKey, key);
    foreach (system_draws[s]) system_draws[s] = 0;
  endtask

  task firmware_rekey(bit [127:0] key, output bit ok);
    start_rekey(key, env.cfg.ReserveWays, ok);
    if (ok) foreach (index_key[s]) index_key[s] = key;
  endtask

  function bit [127:0] system_key(int slice, longint first);
    bit [127:0] key;
    for (int i = 0; i < 4; i++) key[32*i+:32] = cbm_alloc_draw(slice, SysStream, first + i);
    return key;
  endfunction

  // SAE WITH A CHECKED VICTIM
  // With RSV_WAYS at 0, 2 * BaseWays full-line stashes of pid whose lines share
  // both candidate sets fill those sets. Their skews follow the tie bits of
  // the model's draws. The next stash takes an SAE, whose victim is named by
  // the model's system draw and is dirty, so its writeback shows which line it
  // was. With reload set, RAND_KEY is loaded just before that stash, so the
  // system stream is empty when the install needs its draw. Lines already in
  // the slice are listed in resident so that the sets chosen hold none of them.
  task sae_round(int slice, int pid, int port, bit reload, ref bit [41:0] cursor,
                 ref bit [41:0] resident[$], input string what);
    bit         used0[int], used1[int];
    bit [41:0]  lines[$];
    bit [41:0]  held[NumSkews][$];
    bit [127:0] keys[NumSlices];
    int         pair, candidate, saes_before;
    int unsigned draw;
    bit [41:0]  victim;
    cb_burst    trigger;
    longint     start;
    logic [31:0] value;
    foreach (resident[i]) begin
      int set0, set1;
      if (slice_of_line(resident[i]) != slice) continue;
      index_sets(index_key[slice], resident[i], set0, set1);
      used0[set0] = 1;
      used1[set1] = 1;
    end
    foreach (keys[s]) keys[s] = index_key[s];
    scan_sets(keys, cursor);
    pair = crowded_pair(slice, used0, used1);
    if (pair < 0 || by_sets[slice][pair].size() < 2 * SaeWays + 1) begin
      fail($sformatf("%s: no %0d lines of slice %0d share two free sets", what, 2 * SaeWays + 1,
                     slice));
      return;
    end
    for (int i = 0; i <= 2 * SaeWays; i++) lines.push_back(by_sets[slice][pair][i]);
    read_global(RegSaeCount, value);
    saes_before = int'(value);

    // fill both sets, skews as the tie bits say
    for (int i = 0; i < 2 * SaeWays; i++) begin
      cb_burst b = env.new_write(port, {lines[i], 6'd0}, pid, 0, 6, BurstIncr, 16 + i % 8, 1, 1);
      int      skew;
      env.run(b);
      if (cbm_alloc_commit(slice, pid, longint'(lines[i])) < 0) begin
        fail($sformatf("%s: partition %0d cannot allocate in slice %0d", what, pid, slice));
        return;
      end
      draw = cbm_alloc_last_draw();
      if (held[0].size() < held[1].size()) skew = 0;
      else if (held[1].size() < held[0].size()) skew = 1;
      else skew = int'(draw[DrawTieBit]);
      held[skew].push_back(lines[i]);
    end
    if (held[0].size() != SaeWays || held[1].size() != SaeWays) begin
      fail($sformatf("%s: tag model lost count", what));
      return;
    end

    // the install that finds both sets full
    if (reload) load_rand_key(env.random_key());
    trigger = env.new_write(port, {lines[2*SaeWays], 6'd0}, pid, 0, 6, BurstIncr, 24, 1, 1);
    env.send(trigger);
    void'(cbm_alloc_commit(slice, pid, longint'(lines[2*SaeWays])));
    draw = cbm_alloc_draw(slice, SysStream, system_draws[slice]);
    candidate = int'((longint'(draw) * longint'(2 * SaeWays)) >> 32);
    victim = candidate < SaeWays ? held[0][candidate] : held[1][candidate - SaeWays];
    env.wait_done(trigger, 50_000);
    start = env.now;
    while (!env.mem[slice].line_writes.exists(victim) && env.now - start < 20_000) env.tick();
    env.tick(50);
    foreach (lines[i]) begin
      if (env.mem[slice].line_writes.exists(lines[i]) && lines[i] != victim) begin
        fail($sformatf("%s: slice %0d evicted line 0x%011h, system draw %0d (0x%08h) names candidate %0d, line 0x%011h",
                       what, slice, lines[i], system_draws[slice], draw, candidate, victim));
      end
    end
    if (!env.mem[slice].line_writes.exists(victim)) begin
      fail($sformatf("%s: victim 0x%011h (candidate %0d of system draw %0d) not written back",
                     what, victim, candidate, system_draws[slice]));
    end
    read_global(RegSaeCount, value);
    if (int'(value) != saes_before + 1) begin
      fail($sformatf("%s: SAE_COUNT %0d after one SAE, %0d expected", what, value, saes_before + 1));
    end

    // The tag stage refills its store of four draws before the rekey collects
    // its key, so the key is draws n + 5 to n + 8 and the next victim takes n + 1.
    index_key[slice] = system_key(slice, system_draws[slice] + 5);
    system_draws[slice] += 1;
    foreach (lines[i]) resident.push_back(lines[i]);
  endtask

  // Hits of pid on its lines and read-throughs and write-arounds of a
  // partition without clusters on the pool, on every port, none of which
  // takes a draw
  task drawless_traffic(int pid, bit [41:0] lines[$], int through_pid, int per_port = 6);
    background = 1;
    fork
      while (background) begin
        for (int port = 0; port < NumPorts; port++) begin
          if (env.up[port].outstanding < per_port) begin
            int choice = $urandom_range(99);
            if (choice < 40) begin
              env.send(env.new_read(port, {lines[$urandom_range(lines.size() - 1)], 6'd0}, pid, 0,
                                    6, BurstIncr, port));
            end else if (choice < 60) begin
              env.send(env.new_write(port, {lines[$urandom_range(lines.size() - 1)], 6'd0}, pid,
                                     0, 6, BurstIncr, 4 + port, 0, $urandom_range(1)));
            end else begin
              env.send(env.random_burst(port, choice < 75, through_pid));
            end
          end
        end
        env.tick();
      end
    join_none
  endtask

  // Four rounds, one per slice, and a fifth in slice 0 under the key that its
  // SAE made, with hits and read-throughs on every port
  task f_sae_empty_stream();
    bit [41:0]   cursor = 42'h7000_0000;
    bit [41:0]   neighbour[$];
    bit [41:0]   resident[$];
    bit [41:0]   pool[$];
    logic [31:0] value;
    env.bring_up();
    zero_index_keys();
    foreach (system_draws[s]) system_draws[s] = 0;
    env.reg_write(RegIrqEnable, 32'h1);
    env.program_part(1, clusters(0, 1));
    env.program_part(2, clusters(1, 1));
    env.make_pool(8, 48'h0000_5000_0000);
    for (int s = 0; s < NumSlices; s++) lines_of_slice(s, 6, cursor, neighbour);
    fill(neighbour, 2);
    foreach (neighbour[i]) resident.push_back(neighbour[i]);
    env.reg_write(RegCtrl, 32'h0);

    drawless_traffic(2, neighbour, 3);
    for (int s = 0; s < NumSlices; s++) begin
      sae_round(s, 1, s, 1, cursor, resident, $sformatf("round in slice %0d", s));
      wait_rekey();
      if (failure != "") break;
    end
    // slice 0 again, under the key its SAE made
    if (failure == "") begin
      sae_round(0, 1, 0, 1, cursor, resident, "second round in slice 0");
      wait_rekey();
    end
    background = 0;
    env.wait_idle();

    env.read_back(resident, 1);
    pool_lines(pool);
    env.read_back(pool, 3);
    read_global(RegSaeCount, value);
    figure = $sformatf("%0d SAEs, each victim the one the model's system draw names", value);
    env.reg_read(RegIrqStatus, value);
    if (!value[0]) fail("IRQ_STATUS.SAE not set after SAEs");
  endtask

  // TAG-STAGE STALLS
  // Per slice, two pairs of sets each shared by ten lines and two sets of
  // skew 0 shared by eight more lines each. Half of each group is installed in
  // one burst from all ports, then the rest in bursts while every port hits
  // the installed half, so installs read declared sets and lookups meet them
  // in the same banks.
  bit [41:0] stall_installed[$];
  bit [41:0] stall_waiting[NumSlices][$];
  bit [41:0] stall_lines[$];

  task stall_setup(ref bit [41:0] cursor);
    bit [127:0] keys[NumSlices];
    stall_installed.delete();
    stall_lines.delete();
    foreach (keys[s]) keys[s] = '0;
    scan_sets(keys, cursor);
    for (int s = 0; s < NumSlices; s++) begin
      bit used0[int], used1[int];
      stall_waiting[s].delete();
      for (int g = 0; g < 2; g++) begin
        int pair = crowded_pair(s, used0, used1);
        int set0 = pair / int'(env.cfg.TagSets);
        int taken = 0;
        if (pair < 0) begin
          fail($sformatf("no free pair of sets left in slice %0d", s));
          return;
        end
        used0[set0] = 1;
        used1[pair % int'(env.cfg.TagSets)] = 1;
        for (int i = 0; i < 10 && i < by_sets[s][pair].size(); i++) begin
          stall_lines.push_back(by_sets[s][pair][i]);
          if (i < 5) stall_installed.push_back(by_sets[s][pair][i]);
          else stall_waiting[s].push_back(by_sets[s][pair][i]);
        end
        // lines sharing only the skew-0 set
        foreach (by_sets[s][other]) begin
          if (taken == 8) break;
          if (other / int'(env.cfg.TagSets) != set0 || other == pair) continue;
          stall_lines.push_back(by_sets[s][other][0]);
          stall_waiting[s].push_back(by_sets[s][other][0]);
          taken++;
        end
      end
    end
  endtask

  task burst_reads(bit [41:0] lines[$], int pid);
    foreach (lines[i]) env.send(env.new_read(i % NumPorts, {lines[i], 6'd0}, pid, 0, 6, BurstIncr, 8 + i % 8));
  endtask

  // Hits and writes on the installed lines from every port, and every 150
  // cycles a burst of installs into the same sets
  task stall_storm(int cycles, int pid);
    int next = 0;
    for (int c = 0; c < cycles; c++) begin
      for (int port = 0; port < NumPorts; port++) begin
        if (env.up[port].outstanding < 12) begin
          bit [41:0] line = stall_installed[$urandom_range(stall_installed.size() - 1)];
          if ($urandom_range(3) == 0) begin
            env.send(env.new_write(port, {line, 6'd0}, pid, 0, 6, BurstIncr, port, 0, $urandom_range(1)));
          end else begin
            env.send(env.new_read(port, {line, 6'd0}, pid, 0, 6, BurstIncr, 4 + port));
          end
        end
      end
      if (c % 150 == 0) begin
        for (int s = 0; s < NumSlices; s++) begin
          bit [41:0] group[$];
          for (int i = 0; i < 2 && stall_waiting[s].size() > 0; i++) begin
            group.push_back(stall_waiting[s].pop_front());
          end
          burst_reads(group, pid);
          foreach (group[i]) stall_installed.push_back(group[i]);
        end
      end
      env.tick();
    end
  endtask

  task f_tag_stalls();
    bit [41:0]   cursor = 42'h7400_0000;
    logic [31:0] value;
    env.bring_up();
    env.program_part(1, clusters(0, 2));
    env.program_part(2, clusters(2, 2));
    foreach (env.mem[i]) env.mem[i].latency = 30;
    stall_setup(cursor);
    burst_reads(stall_installed, 1);
    env.wait_idle();
    stall_storm(3000, 1);
    env.wait_idle();
    env.read_back(stall_lines, 1);
    env.check_request_counts();
    read_global(RegSaeCount, value);
    figure = $sformatf("%0d lines in %0d shared sets per slice, %0d SAEs", stall_lines.size(), 4, value);
  endtask

  // Resets fall at three points after a burst of installs into shared sets
  // while every port hits those sets, and a read and a write wait for the
  // first cycle out of reset
  task f_reset_full_buffer();
    bit [41:0] cursor = 42'h7800_0000;
    int        offsets[3] = '{45, 70, 100};
    foreach (offsets[k]) begin
      cb_burst first_read, first_write;
      env.bring_up();
      env.program_part(1, clusters(0, 2));
      env.program_part(2, clusters(2, 2));
      foreach (env.mem[i]) env.mem[i].latency = 30;
      stall_setup(cursor);
      burst_reads(stall_installed, 1);
      env.wait_idle();
      fork
        stall_storm(2000, 1);
      join_none
      env.tick(300 + offsets[k]);
      disable fork;
      env.reset_assert();
      env.tick(4);
      first_read = env.new_read(0, {stall_lines[k], 6'd0}, 1);
      first_write = env.new_write(1, {stall_lines[k + 1], 6'd0}, 1, 0, 6, BurstIncr, 1, 0, 0);
      env.send(first_read);
      env.send(first_write);
      env.reset_release();
      env.wait_done(first_read, 200_000);
      env.wait_done(first_write, 200_000);
      if (first_read.any_error || first_write.any_error) begin
        fail($sformatf("first accesses after reset %0d answered %0d and %0d", k,
                       first_read.resp_seen, first_write.resp_seen));
      end
    end
    env.bring_up();
    env.program_part(1, clusters(0, 2));
    burst_reads(stall_installed, 1);
    env.wait_idle();
    stall_storm(1000, 1);
    env.wait_idle();
    env.read_back(stall_lines, 1);
    env.check_request_counts();
  endtask

  // DRAWS WITH A BUSY NEIGHBOUR
  // Partition 1 fills its three clusters in slice 1 with full-line stashes
  // through port 1 and then runs at capacity, so every later stash evicts a
  // dirty line that the model's draw names (the cluster and line fields of
  // the draw). The set of written-back lines must be the model's in each run.
  localparam int unsigned DrawSlice = 1;
  localparam int unsigned DrawExtra = 64;

  task draw_run(int mode, output bit [41:0] seen[$], output int mismatches, output int saes);
    bit [41:0]   cursor = 42'h7c00_0000;
    bit [41:0]   mine[$];
    bit [41:0]   hits[$];
    bit [41:0]   stalls[$];
    bit [41:0]   predicted[$];
    bit          expected[bit [41:0]];
    bit [127:0]  keys[NumSlices];
    int          capacity;
    logic [31:0] value;
    env.wait_init();
    env.firmware_keys(128'h3c4fcf098815f7aba6d2ae2816157e2b, 128'h5a5a0f0f_c3c3_9669_a5a5f0f0_3c3c6996);
    env.program_part(1, clusters(0, 3));
    env.program_part(2, clusters(3, 1));
    env.mem[DrawSlice].line_writes.delete();
    capacity = 3 * int'(env.cfg.LinesPerCluster);
    lines_of_slice(DrawSlice, capacity + DrawExtra, cursor, mine);
    for (int s = 0; s < NumSlices; s++) lines_of_slice(s, 8, cursor, hits);
    foreach (keys[s]) keys[s] = '0;
    scan_sets(keys, cursor);
    begin
      bit none0[int], none1[int];
      int pair = crowded_pair(DrawSlice, none0, none1);
      int set0 = pair / int'(env.cfg.TagSets);
      foreach (by_sets[DrawSlice][other]) begin
        if (other / int'(env.cfg.TagSets) == set0) stalls.push_back(by_sets[DrawSlice][other][0]);
      end
    end
    fill(hits, 2);

    // the neighbour on ports 0, 2 and 3
    background = 1;
    if (mode != 0) begin
      fork
        while (background) begin
          for (int port = 0; port < NumPorts; port++) begin
            if (port == DrawSlice) continue;
            if (mode == 1 && env.up[port].outstanding < 16) begin
              env.send(env.new_read(port, {hits[$urandom_range(hits.size() - 1)], 6'd0}, 2, 0, 6,
                                    BurstIncr, port));
            end
            if (mode == 2 && env.up[port].outstanding == 0) begin
              for (int i = 0; i < 8; i++) begin
                env.send(env.new_read(port, {stalls[$urandom_range(stalls.size() - 1)], 6'd0}, 2,
                                      0, 6, BurstIncr, 8 + i));
              end
            end
          end
          env.tick();
        end
      join_none
    end

    foreach (mine[i]) begin
      longint victim;
      while (env.up[DrawSlice].outstanding >= 4) env.tick();
      env.send(env.new_write(DrawSlice, {mine[i], 6'd0}, 1, 0, 6, BurstIncr, i % 8, 1, 1));
      void'(cbm_alloc_commit(DrawSlice, 1, longint'(mine[i])));
      victim = cbm_alloc_last_victim();
      if (victim >= 0) begin
        predicted.push_back(42'(victim));
        expected[42'(victim)] = 1;
      end
    end
    while (!env.up[DrawSlice].idle()) env.tick();
    background = 0;
    env.wait_idle();
    env.tick(QuiesceCycles);

    seen.delete();
    mismatches = 0;
    foreach (mine[i]) begin
      bit written = env.mem[DrawSlice].line_writes.exists(mine[i]);
      if (written) seen.push_back(mine[i]);
      if (written != expected.exists(mine[i])) mismatches++;
    end
    if (predicted.size() != DrawExtra) begin
      fail($sformatf("model predicted %0d victims for %0d stashes at capacity", predicted.size(), DrawExtra));
    end
    read_global(RegSaeCount, value);
    saes = int'(value);
    env.read_back(mine, 1);
  endtask

  function bit same_lines(bit [41:0] a[$], bit [41:0] b[$]);
    if (a.size() != b.size()) return 0;
    foreach (a[i]) if (a[i] != b[i]) return 0;
    return 1;
  endfunction

  task f_draws_neighbour();
    string      names[3] = '{"idle", "saturating hits", "tag stalls"};
    bit [41:0]  seen[3][$];
    int         mismatches[3];
    int         saes[3];
    for (int mode = 0; mode < 3; mode++) begin
      if (mode > 0) env.reset_dut(8);
      draw_run(mode, seen[mode], mismatches[mode], saes[mode]);
      if (mismatches[mode] != 0) begin
        fail($sformatf("neighbour %s: %0d of the partition's lines written back or kept against the model's draws",
                       names[mode], mismatches[mode]));
      end
      if (saes[mode] != 0) fail($sformatf("neighbour %s: %0d SAEs, so the victims are not the draws' alone",
                                          names[mode], saes[mode]));
    end
    for (int mode = 1; mode < 3; mode++) begin
      if (!same_lines(seen[mode], seen[0])) begin
        fail($sformatf("victims with the neighbour's %s differ from those with it idle (%0d and %0d lines)",
                       names[mode], seen[mode].size(), seen[0].size()));
      end
    end
    figure = $sformatf("%0d victims in slice %0d, the same in all three runs and as the model draws",
                       seen[0].size(), DrawSlice);
  endtask

  // MERGES BESIDE A FULL RETURN QUEUE
  // Port 0 reads four-line bursts, one line in each slice, every cycle, so
  // all four slices answer it at once and its return queues stay near full.
  // Between them it reads four missing lines, one per slice, until well after
  // their fills, so later reads merge into MSHRs whose fill has arrived.
  task f_merge_return();
    bit [41:0]   cursor = 42'h8000_0000;
    bit [41:0]   groups[$];
    bit [41:0]   resident[$];
    bit [41:0]   missing[NumSlices];
    longint      lookups = 0;
    int          merges = 0;
    logic [31:0] hits, misses;
    env.bring_up();
    env.program_part(1, clusters(0, 2));
    resident_groups(cursor, groups, resident, 1);
    fill(resident, 1, 16);
    cursor += 42'h1_0000;
    foreach (missing[s]) missing[s] = env.line_in_slice(s, cursor);
    env.reg_write(RegCtrl, {20'd0, 4'(env.cfg.ReserveWays), 8'h02});
    foreach (env.mem[i]) env.mem[i].latency = 80;

    for (int c = 0; c < 400; c++) begin
      if (env.up[0].outstanding < 28) begin
        if (c % 3 == 1 && c < 300) begin
          env.send(env.new_read(0, {missing[(c / 3) % NumSlices], 6'd0}, 1, 0, 6, BurstIncr,
                                32 + c % 16));
          lookups++;
          merges++;
        end else begin
          env.send(env.new_read(0, {groups[$urandom_range(groups.size() - 1)], 6'd0}, 1, 3, 6,
                                BurstIncr, c % 16));
          lookups += 4;
        end
      end
      env.tick();
    end
    env.wait_idle();
    foreach (missing[s]) begin
      if (env.mem[s].line_reads[missing[s]] != 1) begin
        fail($sformatf("line 0x%011h fetched %0d times", missing[s], env.mem[s].line_reads[missing[s]]));
      end
    end
    env.tick(QuiesceCycles);
    env.read_counter(1, CntRegHits, hits);
    env.read_counter(1, CntRegMisses, misses);
    if (misses != NumSlices || longint'(hits) != lookups - NumSlices) begin
      fail($sformatf("%0d lookups counted as %0d hits and %0d misses, %0d misses expected", lookups,
                     hits, misses, NumSlices));
    end
    figure = $sformatf("%0d lookups on port 0, %0d of them to four missing lines", lookups, merges);
  endtask

  // RANDOMNESS KEY
  // Before the first RAND_KEY load a partition with clusters reads through.
  // Then RAND_KEY changes under traffic with every block checked against
  // OpenSSL, and after a reset the first draws under the loaded key decide
  // an SAE's victim and the skews before it.
  task f_rand_key();
    bit [41:0]   cursor = 42'h8400_0000;
    bit [41:0]   early = env.line_in_slice(2, cursor);
    bit [41:0]   pool[$];
    bit [41:0]   resident[$];
    int          pids[$] = '{1, 2};
    int unsigned draws_before;
    logic [31:0] value;
    cb_burst     b;
    bit          ok;

    // no allocation before the load
    env.wait_init();
    env.program_part(1, clusters(0, 1));
    env.line_access(0, early, 1, KindRead, b);
    env.line_access(1, early, 1, KindRead, b);
    if (env.mem[2].line_reads[early] != 2) begin
      fail($sformatf("before the first RAND_KEY load a partition with clusters fetched its line %0d times, 2 expected",
                     env.mem[2].line_reads[early]));
    end
    env.check_counters(1);
    env.firmware_keys(env.random_key(), env.random_key());
    env.line_access(2, early, 1, KindRead, b);
    env.line_access(3, early, 1, KindRead, b);
    if (env.mem[2].line_reads[early] != 3) fail("the first miss after the RAND_KEY load did not install");
    env.check_counters(1);

    // misses in flight at a later load, each answered
    for (int i = 0; i < 16; i++) begin
      env.send(env.new_read(i % NumPorts, {env.line_in_slice(i % NumSlices, cursor), 6'd0}, 1, 0, 6,
                            BurstIncr, i));
    end
    env.tick(20);
    env.write_key(RegRandKey, env.random_key());
    env.wait_idle(5000);

    // key changes under traffic
    env.program_part(2, clusters(1, 2));
    env.make_pool(6, 48'h0000_6000_0000);
    draws_before = aes_draws_checked;
    fork
      env.random_traffic(600, 40, pids, 8);
      begin
        for (int k = 0; k < 6; k++) begin
          env.tick(500);
          env.write_key(RegRandKey, env.random_key());
          if (k == 2) start_rekey(env.random_key(), env.cfg.ReserveWays, ok);
        end
      end
    join
    wait_rekey();
    pool_lines(pool);
    env.read_back(pool, 1);
    if (aes_bound && aes_draws_checked == draws_before) fail("no random draw was checked against OpenSSL");

    // first draws after a reset
    env.reset_dut(8);
    env.wait_init();
    zero_index_keys();
    load_rand_key(128'h2b7e1516_28aed2a6_abf71588_09cf4f3c);
    env.program_part(1, clusters(0, 1));
    env.reg_write(RegCtrl, 32'h0);
    sae_round(3, 1, 3, 0, cursor, resident, "first draws after reset");
    wait_rekey();
    env.read_back(resident, 1);
    read_global(RegSaeCount, value);
    figure = $sformatf("%0d random draws checked against OpenSSL, %0d SAE after reset", aes_draws_checked,
                       value);
  endtask

  // MAINTENANCE AND REKEYS
  // Random traffic of partitions 2 and 3 runs throughout. Partition 1 holds
  // directed lines that the traffic never touches.
  task read_only_ports(int pids[$], int per_port = 8);
    background = 1;
    fork
      while (background) begin
        for (int port = 0; port < NumPorts; port++) begin
          if (env.up[port].outstanding < per_port) begin
            env.send(env.random_burst(port, 0, pids[$urandom_range(pids.size() - 1)]));
          end
        end
        env.tick();
      end
    join_none
  endtask

  task expect_both_busy(string what);
    logic [31:0] value;
    env.reg_read(RegStatus, value);
    if (!value[StatusRekeyBusy] || !value[StatusMaintBusy]) begin
      fail($sformatf("%s: STATUS 0x%08h, REKEY_BUSY and MAINT_BUSY both expected", what, value));
    end
  endtask

  task f_maint_in_rekey();
    int          pids[$] = '{2, 3};
    int          quiet_pids[$] = '{7};
    bit [41:0]   cursor = 42'h8800_0000;
    bit [41:0]   lines[$];
    bit [41:0]   moved[$];
    bit [41:0]   resident[$];
    bit [41:0]   pool[$];
    logic [31:0] value;
    bit          ok;
    env.bring_up();
    zero_index_keys();
    env.reg_write(RegIrqEnable, (32'h1 << IrqRekeyDone) | (32'h1 << IrqMaintDone));
    env.program_part(1, clusters(0, 1));
    env.program_part(2, clusters(1, 1));
    env.program_part(3, clusters(2, 1));
    env.make_pool(4);
    pool_lines(pool);
    for (int s = 0; s < NumSlices; s++) lines_of_slice(s, 8, cursor, lines);
    fill(lines, 1);

    // INVAL of everything, with no dirty line and reads only
    read_only_ports(pids);
    env.tick(300);
    firmware_rekey(128'h00112233445566778899aabbccddeeff, ok);
    if (ok) maint(OpInval, ScopeAll, '0, 0, 0, 0, 0, ok);
    if (!ok) begin
      quiet_ports();
      return;
    end
    expect_rekey_running("INVAL of everything");
    wait_maint();
    wait_rekey();
    quiet_ports();
    expect_refetch(lines, 1, 1, "INVAL of everything during a rekey");

    // CLEAN_INVAL of everything
    dirty_every(lines, 1, 1);
    busy_ports(pids);
    env.tick(300);
    firmware_rekey(128'h0f1e2d3c4b5a69788796a5b4c3d2e1f0, ok);
    if (ok) maint(OpCleanInval, ScopeAll, '0, 0, 0, 0, 0, ok);
    if (!ok) begin
      quiet_ports();
      return;
    end
    expect_rekey_running("CLEAN_INVAL of everything");
    wait_maint();
    wait_rekey();
    quiet_ports();
    check_memory(lines, "CLEAN_INVAL of everything during a rekey");
    expect_refetch(lines, 1, 1, "CLEAN_INVAL of everything during a rekey");

    // CLEAN of partition 1
    dirty_every(lines, 1, 2);
    busy_ports(pids);
    env.tick(300);
    firmware_rekey(128'h1032547698badcfe0123456789abcdef, ok);
    if (ok) maint(OpClean, ScopePartition, '0, 1, 0, 0, 0, ok);
    if (!ok) begin
      quiet_ports();
      return;
    end
    expect_rekey_running("CLEAN of a partition");
    wait_maint();
    wait_rekey();
    quiet_ports();
    check_memory(lines, "CLEAN of a partition during a rekey");
    expect_refetch(lines, 1, 0, "CLEAN of a partition during a rekey");

    // CLEAN of one line
    dirty_every(lines, 1, 1);
    busy_ports(pids);
    env.tick(300);
    firmware_rekey(128'h3243f6a8885a308d313198a2e0370734, ok);
    if (ok) maint(OpClean, ScopeAddr, lines[5], 0, 0, 0, 0, ok);
    if (!ok) begin
      quiet_ports();
      return;
    end
    expect_rekey_running("CLEAN of one line");
    wait_maint();
    wait_rekey();
    quiet_ports();
    check_memory(lines[5:5], "CLEAN of one line during a rekey");
    maint_done(OpClean, ScopeAll, '0, 0, ok);

    // REASSIGN of partition 3's cluster to partition 5
    busy_ports(pids);
    env.tick(300);
    firmware_rekey(128'h2233445566778899aabbccddeeff0011, ok);
    if (ok) maint(OpReassign, ScopeAddr, '0, 0, 2, 5, 0, ok);
    if (!ok) begin
      quiet_ports();
      return;
    end
    expect_rekey_running("REASSIGN");
    wait_maint();
    wait_rekey();
    quiet_ports();
    env.part_clusters[3] = '0;
    env.part_clusters[5] = clusters(2, 1);
    env.read_back(pool, 2);

    // a firmware rekey started during a REASSIGN, whose writebacks are slow
    dirty_every(lines, 1, 1);
    slow_memory(MemLatency, 1500);
    maint(OpReassign, ScopeAddr, '0, 0, 0, 4, 0, ok);
    if (!ok) return;
    busy_ports(pids);
    env.tick(100);
    firmware_rekey(128'h89abcdef0123456776543210fedcba98, ok);
    if (!ok) begin
      quiet_ports();
      return;
    end
    expect_both_busy("firmware rekey during a REASSIGN");
    wait_maint();
    wait_rekey();
    quiet_ports();
    slow_memory(MemLatency, 0);
    env.part_clusters[1] = '0;
    env.part_clusters[4] = clusters(0, 1);
    cbm_alloc_owns(1, 0);
    cbm_alloc_owns(4, longint'(clusters(0, 1)));
    check_memory(lines, "REASSIGN with a firmware rekey started during it");

    // an SAE rekey started during a REASSIGN: partition 4's dirty lines
    // are cleaned slowly while partition 6 forces an SAE in slice 2
    maint_done(OpCleanInval, ScopePartition, '0, 2, ok);
    read_global(RegSaeCount, value);
    if (value != 0) begin
      fail($sformatf("%0d SAEs before the SAE step, so the index keys are not known", value));
      return;
    end
    // none in slice 2, so its writeback buffer is free for the SAE victim
    for (int s = 0; s < NumSlices; s++) if (s != 2) lines_of_slice(s, 6, cursor, moved);
    fill(moved, 4);
    dirty_every(moved, 4, 1);
    env.program_part(6, clusters(3, 1));
    env.reg_write(RegCtrl, 32'h0);
    foreach (moved[i]) resident.push_back(moved[i]);
    foreach (lines[i]) resident.push_back(lines[i]);
    slow_memory(MemLatency, 6000);
    maint(OpReassign, ScopeAddr, '0, 0, 0, 1, 0, ok);
    if (!ok) return;
    read_only_ports(quiet_pids, 4);
    sae_round(2, 6, 2, 1, cursor, resident, "SAE during a REASSIGN");
    env.reg_read(RegStatus, value);
    if (!value[StatusMaintBusy]) fail("the REASSIGN ended before the SAE started its rekey");
    quiet_ports();
    slow_memory(MemLatency, 0);
    wait_maint();
    wait_rekey();
    env.part_clusters[4] = '0;
    env.part_clusters[1] = clusters(0, 1);
    check_memory(moved, "REASSIGN with an SAE rekey started during it");
    env.reg_write(RegCtrl, {20'd0, 4'(env.cfg.ReserveWays), 8'h00});
    env.read_back(resident, 6);
    env.read_back(pool, 2);
    read_global(RegRekeyCount, value);
    if (value != 25) fail($sformatf("REKEY_COUNT %0d after six CTRL.REKEY and one SAE, 25 expected", value));
  endtask

  // MAINTENANCE BY ADDRESS UNDER MISSES
  // Partitions 3 and 4 own no cluster, so every read of the hot line reads
  // through and every write goes around, and an entry for the line is nearly
  // always in flight. MAINT_BUSY must fall within L + 192 cycles of the
  // command, L being the longest memory turnaround of the slice meanwhile.
  // The STATUS reads that find the fall lag it by up to 4 cycles, which the
  // check allows.
  localparam longint MaintAddrSlack = 192;
  localparam longint PollCycles = 4;

  task hot_line_stream(bit [41:0] hot, int first_pid);
    background = 1;
    fork
      while (background) begin
        for (int port = 0; port < NumPorts; port++) begin
          if (env.up[port].outstanding < 4) begin
            if (port % 2 == 1) begin
              env.send(env.new_write(port, {hot, 6'd0}, first_pid + port % 2, 0, 6, BurstIncr, port,
                                     0, $urandom_range(1)));
            end else begin
              env.send(env.new_read(port, {hot, 6'd0}, first_pid + port % 2, 0, 6, BurstIncr, port));
            end
          end
        end
        env.tick();
      end
    join_none
  endtask

  task timed_maint(int op, bit [41:0] line, output longint took);
    logic [31:0] value;
    longint      start;
    bit          ok;
    env.reg_write(RegMaintAddrLo, {line[25:0], 6'd0});
    env.reg_write(RegMaintAddrHi, {16'd0, line[41:26]});
    reg_write_ok(RegMaintCmd, maint_word(op, ScopeAddr), ok);
    start = env.now;
    took = -1;
    if (!ok) return;
    do begin
      env.reg_read(RegStatus, value);
      if (env.now - start > 200_000) return;
    end while (value[StatusMaintBusy]);
    took = env.now - start;
  endtask

  task f_maint_addr_stream();
    bit [41:0] cursor = 42'h8c00_0000;
    bit [41:0] hot = env.line_in_slice(2, cursor);
    int        ops[3] = '{OpClean, OpCleanInval, OpInval};
    string     names[3] = '{"CLEAN", "CLEAN_INVAL", "INVAL"};
    longint    took[3];
    longint    bound[3];
    longint    resident_took;
    cb_burst   b;
    bit        ok;
    env.bring_up();
    env.program_part(1, clusters(0, 1));

    // an address never accessed
    maint(OpClean, ScopeAddr, env.line_in_slice(1, cursor), 0, 0, 0, 0, ok);
    if (!ok) return;
    wait_maint(20_000);

    foreach (ops[k]) begin
      hot_line_stream(hot, 3);
      env.tick(200);
      env.mem[2].longest_turnaround = 0;
      timed_maint(ops[k], hot, took[k]);
      bound[k] = env.mem[2].longest_turnaround + MaintAddrSlack;
      background = 0;
      env.wait_idle();
      if (took[k] < 0) fail($sformatf("%s by address not accepted or still busy after 200000 cycles", names[k]));
      else if (took[k] - PollCycles > bound[k]) begin
        fail($sformatf("%s by address of a line in flight took %0d cycles, bound %0d", names[k],
                       took[k], bound[k]));
      end
    end

    // the same stream while the line is resident and dirty
    env.line_access(0, hot, 1, KindRead, b);
    env.line_access(1, hot, 1, KindWrite, b, 0);
    hot_line_stream(hot, 3);
    env.tick(200);
    timed_maint(OpCleanInval, hot, resident_took);
    background = 0;
    env.wait_idle();
    if (resident_took < 0) fail("CLEAN_INVAL by address of a resident line still busy after 200000 cycles");
    env.run(env.new_read(0, {hot, 6'd0}, 1));
    figure = $sformatf("MAINT_BUSY fell %0d, %0d and %0d cycles after CLEAN, CLEAN_INVAL and INVAL of a line in flight (bounds %0d, %0d, %0d), %0d after CLEAN_INVAL of a resident line",
                       took[0], took[1], took[2], bound[0], bound[1], bound[2], resident_took);
  endtask

  // BACK-TO-BACK HITS INTO ONE SLICE
  // Runs of 3, 5 and 8 read hits to slice 0, sent in consecutive cycles from
  // port 0 and then from every port at once, must all be answered
  task f_return_hold();
    bit [41:0] cursor = 42'h9400_0000;
    bit [41:0] lines[$];
    int        runs[3] = '{3, 5, 8};
    env.bring_up();
    env.program_part(1, clusters(0, 1));
    lines_of_slice(0, 16, cursor, lines);
    fill(lines, 1);
    foreach (runs[r]) begin
      repeat (20) begin
        cb_burst sent[$];
        for (int i = 0; i < runs[r]; i++) begin
          cb_burst b = env.new_read(0, {lines[$urandom_range(lines.size() - 1)], 6'd0}, 1, 0, 6,
                                    BurstIncr, i);
          env.send(b);
          sent.push_back(b);
        end
        foreach (sent[i]) env.wait_done(sent[i], 2000);
        if (failure != "" || env.log.errors > 0) return;
      end
    end
    foreach (runs[r]) begin
      repeat (20) begin
        for (int port = 0; port < NumPorts; port++) begin
          for (int i = 0; i < runs[r]; i++) begin
            env.send(env.new_read(port, {lines[$urandom_range(lines.size() - 1)], 6'd0}, 1, 0, 6,
                                  BurstIncr, i));
          end
        end
        env.wait_idle(5000);
      end
    end
  endtask

  // LOST RELEASE WORDS
  // Write-arounds of partition 2 wait in its queue of slice 1 while the first
  // copy of every release word is made uncorrectable. After many such rounds
  // the port must still hold all its write-data slots, so twice WdataSlots
  // writes from it to slice 1 complete.
  task x_release_loss();
    bit [41:0] cursor = 42'h9000_0000;
    cb_burst   holder;
    cb_burst   window[$];
    int        rounds = 6;
    int        waiting = 6;
    env.bring_up();
    env.reg_write(RegIrqEnable, 32'h1 << IrqUncorr);
    for (int r = 0; r < rounds; r++) begin
      cb_burst writes[$];
      hold_partition(2, 1, 1, cursor, holder);
      for (int i = 0; i < waiting; i++) begin
        cb_burst b = env.new_write(1, {env.line_in_slice(1, cursor), 6'd0}, 2, 0, 6, BurstIncr, i);
        b.wstrb[0] = 64'h0000_0000_00ff_ff00;
        env.send(b);
        writes.push_back(b);
      end
      env.tick(60);
      inject_partition_rows(release_ram(1), 2, 2, 2);
      inject_settle();
      env.wait_done(holder, 4000);
      foreach (writes[i]) begin
        env.wait_done(writes[i]);
        if (writes[i].resp_seen != RespOkay) begin
          fail($sformatf("round %0d: write-around %0d with a damaged release word answered %0d", r, i,
                         writes[i].resp_seen));
        end
      end
      clear_log();
    end

    // every write-data slot of port 1 in slice 1, twice over
    env.program_part(5, clusters(2, 1));
    for (int i = 0; i < 2 * int'(env.cfg.WdataSlots); i++) begin
      cb_burst b = env.new_write(1, {env.line_in_slice(1, cursor), 6'd0}, 5, 0, 6, BurstIncr, i % 16);
      env.send(b);
      window.push_back(b);
    end
    foreach (window[i]) env.wait_done(window[i], 5000);
    foreach (window[i]) begin
      if (!window[i].done) begin
        fail($sformatf("write %0d of a full window did not complete after %0d lost release words", i,
                       rounds * waiting));
        break;
      end
    end
    figure = $sformatf("%0d release words lost, then %0d writes through port 1 to slice 1",
                       rounds * waiting, window.size());
  endtask

  virtual task run(string name);
    case (name)
      "f_tag_stalls": f_tag_stalls();
      "f_sae_empty_stream": f_sae_empty_stream();
      "f_draws_neighbour": f_draws_neighbour();
      "f_reset_full_buffer": f_reset_full_buffer();
      "f_merge_return": f_merge_return();
      "f_rand_key": f_rand_key();
      "f_maint_in_rekey": f_maint_in_rekey();
      "f_maint_addr_stream": f_maint_addr_stream();
      "x_release_loss": x_release_loss();
      "f_return_hold": f_return_hold();
      default: super.run(name);
    endcase
  endtask
endclass
