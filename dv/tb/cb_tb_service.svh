// REKEY AND MAINTENANCE TESTS
class cb_service_tests extends cb_random_tests;
  function new(cb_env env);
    super.new(env);
  endfunction

  // Every line the model holds with no write open must be in memory
  task check_memory(bit [41:0] lines[$], string what);
    int wrong = 0;
    foreach (lines[i]) begin
      bit [511:0] in_memory, expected;
      cbm_mem_read(longint'(lines[i]), in_memory);
      cbm_line_value(longint'(lines[i]), expected);
      if (in_memory != expected) begin
        if (wrong == 0) fail($sformatf("%s: memory holds stale data for line 0x%011h", what, lines[i]));
        wrong++;
      end
    end
    if (wrong > 1) fail($sformatf("%s: %0d lines stale in memory", what, wrong));
  endtask

  function longint memory_reads(bit [41:0] lines[$]);
    longint sum = 0;
    foreach (lines[i]) begin
      int s = slice_of_line(lines[i]);
      if (env.mem[s].line_reads.exists(lines[i])) sum += env.mem[s].line_reads[lines[i]];
    end
    return sum;
  endfunction

  // Read every line back, fetched from memory exactly when it was dropped
  task expect_refetch(bit [41:0] lines[$], int pid, bit dropped, string after);
    longint fetched = memory_reads(lines);
    longint expected = dropped ? lines.size() : 0;
    env.read_back(lines, pid);
    if (memory_reads(lines) - fetched != expected) begin
      fail($sformatf("after %s, %0d of %0d lines fetched again, %0d expected", after,
                     memory_reads(lines) - fetched, lines.size(), expected));
    end
  endtask

  function void slow_memory(int read_latency, int write_delay);
    foreach (env.mem[i]) begin
      env.mem[i].latency = read_latency;
      env.mem[i].write_delay = write_delay;
    end
  endfunction

  task dirty_every(bit [41:0] lines[$], int pid, int step);
    foreach (lines[i]) begin
      if (i % step == 0) begin
        while (env.up[i % NumPorts].outstanding >= 8) env.tick();
        env.send(env.new_write(i % NumPorts, {lines[i], 6'd0}, pid, 0, 6, BurstIncr, i % 4, 0,
                               i % 2));
      end
    end
    env.wait_idle();
  endtask

  // REKEY
  // A rekey runs while entries are in flight: misses whose lines are
  // installed but whose MSHRs still wait for a dirty victim's B, those
  // victims' writebacks, or write-arounds. Reads of the lines of one kind
  // meet them while the walker moves tags.
  localparam int unsigned FocusMiss = 0;
  localparam int unsigned FocusWriteback = 1;
  localparam int unsigned FocusWriteAround = 2;

  task c_rekey_inflight(int focus);
    bit [41:0] cursor = 42'h3000_0000;
    bit [41:0] resident[$];
    bit [41:0] fresh[$];
    bit [41:0] around[$];
    bit [41:0] targets[$];
    bit [41:0] everything[$];
    bit        ok;
    env.bring_up();
    env.program_part(1, clusters(0, 1));
    for (int s = 0; s < NumSlices; s++) lines_of_slice(s, env.cfg.LinesPerCluster, cursor, resident);
    fill(resident, 1);
    dirty_every(resident, 1, 1);

    // every memory write answered late
    slow_memory(MemLatency, 3000);
    if (focus == FocusWriteAround) begin
      for (int s = 0; s < NumSlices; s++) lines_of_slice(s, 6, cursor, around);
      foreach (around[i]) begin
        env.send(env.new_write(i % NumPorts, {around[i], 6'd0}, 2, 0, 6, BurstIncr, 12 + i % 4, 0, 0));
      end
      targets = around;
    end else begin
      for (int s = 0; s < NumSlices; s++) lines_of_slice(s, 6, cursor, fresh);
      foreach (fresh[i]) begin
        env.send(env.new_read(i % NumPorts, {fresh[i], 6'd0}, 1, 0, 6, BurstIncr, 8 + i % 4));
      end
      if (focus == FocusMiss) targets = fresh;
      else targets = resident;
    end
    env.tick(400);
    start_rekey(128'h000102030405060708090a0b0c0d0e0f, env.cfg.ReserveWays, ok);
    if (!ok) return;

    foreach (targets[i]) begin
      int port = i % NumPorts;
      while (env.up[port].outstanding >= 8) env.tick();
      env.send(env.new_read(port, {targets[i], 6'd0}, 1, 0, 6, BurstIncr, i % 4));
    end
    wait_rekey();
    env.wait_idle(400_000);
    slow_memory(MemLatency, 0);
    everything = {resident, fresh, around};
    env.read_back(everything, 1);
    check_global(RegRekeyCount, 4, "REKEY_COUNT after one CTRL.REKEY");
    check_global(RegSaeCount, 0, "SAE_COUNT");
  endtask

  // SAEs forced with no reserve ways start rekeys, under traffic of four
  // partitions. An SAE during a rekey queues another.
  task c_sae_rekey();
    int          pids[$] = '{0, 1, 2, 3};
    bit [41:0]   storm[$];
    bit [41:0]   lines[$];
    logic [31:0] saes, rekeys, value;
    env.bring_up();
    env.reg_write(RegCtrl, 32'h0);
    env.reg_write(RegIrqEnable, 32'h3);
    for (int p = 0; p < 4; p++) env.program_part(p, clusters(p, 1));
    env.make_pool(6);
    env.stash_pct = 20;
    background = 1;
    fork
      env.random_traffic(600, 40, pids, 10);
      begin
        set_storm(2, storm);
      end
    join
    background = 0;
    wait_rekey();
    pool_lines(lines);
    foreach (storm[i]) lines.push_back(storm[i]);
    env.read_back(lines, 0);
    read_global(RegSaeCount, saes);
    env.reg_read(RegRekeyCount, rekeys);
    figure = $sformatf("%0d SAEs, %0d rekeys", saes, rekeys);
    if (saes < 2) fail($sformatf("%0d SAEs, at least two expected from the set storm", saes));
    if (rekeys != saes) fail($sformatf("REKEY_COUNT %0d after %0d SAEs", rekeys, saes));
    env.reg_read(RegIrqStatus, value);
    if (value[1:0] != 2'b11) fail($sformatf("IRQ_STATUS 0x%08h, SAE and REKEY_DONE expected", value));
    env.check_request_counts();
  endtask

  // Review finding 4: every lookup during a rekey probes both keys' sets, so
  // reads of resident lines all hit and no line is fetched or installed twice
  task r4_rekey_probe();
    bit [41:0]   cursor = 42'h3400_0000;
    bit [41:0]   resident[$];
    logic [31:0] occupancy_before, occupancy_after;
    longint      reads_before;
    bit          ok;
    env.bring_up();
    env.program_part(1, clusters(0, 2));
    for (int s = 0; s < NumSlices; s++) lines_of_slice(s, 2 * env.cfg.LinesPerCluster - 4, cursor, resident);
    fill(resident, 1);
    dirty_every(resident, 1, 3);
    env.tick(QuiesceCycles);
    env.read_counter(1, CntRegOcc, occupancy_before);
    reads_before = memory_reads(resident);
    start_rekey(128'h2b7e151628aed2a6abf7158809cf4f3c, env.cfg.ReserveWays, ok);
    if (!ok) return;
    background = 1;
    fork
      while (background) begin
        for (int port = 0; port < NumPorts; port++) begin
          if (env.up[port].outstanding < 12) begin
            bit [41:0] line = resident[$urandom_range(resident.size() - 1)];
            if ($urandom_range(3) == 0) env.send(env.new_write(port, {line, 6'd0}, 1, 0, 6, BurstIncr, port, 0, 0));
            else env.send(env.new_read(port, {line, 6'd0}, 1, 0, 6, BurstIncr, port));
          end
        end
        env.tick();
      end
    join_none
    wait_rekey();
    background = 0;
    env.wait_idle();
    if (memory_reads(resident) != reads_before) begin
      fail($sformatf("%0d resident lines fetched again during the rekey",
                     memory_reads(resident) - reads_before));
    end
    env.tick(QuiesceCycles);
    env.read_counter(1, CntRegOcc, occupancy_after);
    if (occupancy_after != occupancy_before) begin
      fail($sformatf("OCCUPANCY %0d before the rekey and %0d after", occupancy_before,
                     occupancy_after));
    end
    env.read_back(resident, 1);
    check_global(RegRekeyCount, 4, "REKEY_COUNT after one CTRL.REKEY");
  endtask

  // Review finding 6: a partition's outcomes during a rekey do not change
  // with a neighbour's load, because randomness does not come from bubbles
  task r6_run(bit with_neighbour, output bit outcomes[$], output int saes);
    bit [41:0]   cursor = 42'h3800_0000;
    bit [41:0]   lines[$];
    bit [41:0]   other[$];
    logic [31:0] value;
    bit          ok;
    outcomes.delete();
    env.wait_init();
    env.firmware_keys(128'h0f1e2d3c4b5a69788796a5b4c3d2e1f0, 128'h0123456789abcdeffedcba9876543210);
    env.program_part(1, clusters(0, 1));
    env.program_part(2, clusters(1, 2));
    lines_of_slice(2, env.cfg.LinesPerCluster * 3 / 2, cursor, lines);
    lines_of_slice(2, env.cfg.LinesPerCluster, cursor, other);
    fill(other, 2);
    env.reg_write(RegRekeyShare, 32'd8);
    start_rekey(128'h00112233445566778899aabbccddeeff, env.cfg.ReserveWays, ok);
    if (!ok) return;
    background = 1;
    if (with_neighbour) begin
      fork
        while (background) begin
          for (int port = 1; port < NumPorts; port++) begin
            if (env.up[port].outstanding < 8) begin
              env.send(env.new_read(port, {other[$urandom_range(other.size() - 1)], 6'd0}, 2, 0, 6,
                                    BurstIncr, port));
            end
          end
          env.tick();
        end
      join_none
    end
    for (int i = 0; i < 120; i++) begin
      logic [31:0] misses_before, misses_after;
      env.read_counter(1, CntRegMisses, misses_before);
      env.run(env.new_read(0, {lines[(i * 7) % lines.size()], 6'd0}, 1));
      env.tick(4);
      env.read_counter(1, CntRegMisses, misses_after);
      outcomes.push_back(misses_after != misses_before);
    end
    background = 0;
    env.wait_idle();
    wait_rekey();
    read_global(RegSaeCount, value);
    saes = int'(value);
  endtask

  task r6_rekey_random();
    bit alone[$], loaded[$];
    int saes_alone, saes_loaded;
    int differ = 0;
    r6_run(0, alone, saes_alone);
    if (failure != "") return;
    env.reset_dut(8);
    r6_run(1, loaded, saes_loaded);
    foreach (alone[i]) if (alone[i] != loaded[i]) differ++;
    figure = $sformatf("%0d of %0d outcomes during a rekey differ with a neighbour's load", differ,
                       alone.size());
    if (saes_alone + saes_loaded != 0) fail("an SAE occurred, so the comparison does not apply");
    if (differ != 0) fail($sformatf("%0d hit/miss outcomes changed with a neighbour's load", differ));
  endtask

  // Review finding 7: a full slice rekeyed under random installs takes no SAE
  task r7_rekey_crowding();
    bit [41:0]   cursor = 42'h4000_0000;
    bit [41:0]   resident[$];
    bit [41:0]   fresh[$];
    logic [31:0] saes;
    bit          ok;
    env.watchdog = 40_000_000;
    env.bring_up();
    env.program_part(0, clusters(0, env.cfg.Clusters));
    lines_of_slice(0, int'(env.capacity_lines(0)) / NumSlices, cursor, resident);
    foreach (resident[i]) begin
      while (env.up[i % NumPorts].outstanding >= 16) env.tick();
      env.send(env.new_write(i % NumPorts, {resident[i], 6'd0}, 0, 0, 6, BurstIncr, i % 8, 1, 1));
    end
    env.wait_idle(2_000_000);
    lines_of_slice(0, resident.size() / 2, cursor, fresh);
    start_rekey(128'hfedcba98765432100123456789abcdef, env.cfg.ReserveWays, ok);
    if (!ok) return;
    foreach (fresh[i]) begin
      while (env.up[i % NumPorts].outstanding >= 16) env.tick();
      env.send(env.new_write(i % NumPorts, {fresh[i], 6'd0}, 0, 0, 6, BurstIncr, i % 8, 1, 1));
    end
    env.wait_idle(2_000_000);
    wait_rekey(20_000_000);
    read_global(RegSaeCount, saes);
    figure = $sformatf("%0d SAEs in a full slice rekeyed under %0d installs", saes, fresh.size());
    if (saes != 0) fail($sformatf("%0d SAEs during the rekey of a full slice", saes));
  endtask

  // Review finding 8: lookups per cycle per slice while a rekey runs. Reads
  // of four resident lines each keep every port busy, so the rate before the
  // rekey shows what the stream can reach.
  function void slice_beats(ref longint beats[NumSlices]);
    foreach (beats[s]) begin
      beats[s] = 0;
      foreach (env.up[p]) beats[s] += env.up[p].slice_beats[s];
    end
  endfunction

  function real slowest_rate(longint baseline[NumSlices], longint cycles, ref string text);
    longint after[NumSlices];
    real    worst = 1.0;
    slice_beats(after);
    foreach (after[s]) begin
      real rate = real'(after[s] - baseline[s]) / real'(cycles);
      text = {text, $sformatf(" %.3f", rate)};
      if (rate < worst) worst = rate;
    end
    return worst;
  endfunction

  task r8_rekey_throughput();
    bit [41:0] cursor = 42'h4800_0000;
    bit [41:0] groups[$];
    bit [41:0] resident[$];
    longint    beats[NumSlices];
    longint    start;
    real       before_rekey, during_rekey;
    string     text_before = "", text_during = "";
    bit        ok;
    env.watchdog = 20_000_000;
    env.bring_up();
    env.program_part(0, clusters(0, clusters_up_to(16)));
    resident_groups(cursor, groups, resident);
    fill(resident, 0, 16);
    background = 1;
    fork
      while (background) begin
        for (int port = 0; port < NumPorts; port++) begin
          if (env.up[port].outstanding < 12) begin
            env.send(env.new_read(port, {groups[$urandom_range(groups.size() - 1)], 6'd0}, 0, 3, 6,
                                  BurstIncr, port));
          end
        end
        env.tick();
      end
    join_none
    env.tick(1000);
    slice_beats(beats);
    start = env.now;
    env.tick(3000);
    before_rekey = slowest_rate(beats, env.now - start, text_before);
    start_rekey(128'h3243f6a8885a308d313198a2e0370734, env.cfg.ReserveWays, ok);
    if (!ok) begin
      background = 0;
      return;
    end
    slice_beats(beats);
    start = env.now;
    wait_rekey(20_000_000);
    during_rekey = slowest_rate(beats, env.now - start, text_during);
    background = 0;
    env.wait_idle();
    figure = $sformatf("lookups per cycle per slice:%s before the rekey,%s during it (target 0.75)",
                       text_before, text_during);
    if (target_applies() && during_rekey < 0.75) fail($sformatf("%.3f lookups per cycle during a rekey, target 0.75", during_rekey));
  endtask

  // A reset in mid-rekey ends it, with an access waiting for the first cycle
  task c_rekey_reset();
    int          pids[$] = '{1};
    bit [41:0]   lines[$];
    logic [31:0] value;
    cb_burst     first_read, first_write;
    bit          ok;
    env.bring_up();
    env.program_part(1, clusters(0, 2));
    env.make_pool(4);
    pool_lines(lines);
    fill(lines, 1);
    fork
      env.random_traffic(2000, 40, pids, 8);
    join_none
    env.tick(200);
    start_rekey(128'h0f0e0d0c0b0a09080706050403020100, env.cfg.ReserveWays, ok);
    if (!ok) begin
      disable fork;
      return;
    end
    env.reg_write(RegCtrl, {20'd0, 4'(env.cfg.ReserveWays), 8'h01}, 1);
    env.reg_read(RegStatus, value);
    if (!value[StatusRekeyBusy]) fail("STATUS.REKEY_BUSY clear right after CTRL.REKEY");
    disable fork;
    env.reset_assert();
    env.tick(4);
    first_read = env.new_read(0, {lines[3], 6'd0}, 1);
    first_write = env.new_write(1, {lines[4], 6'd0}, 1, 0, 6, BurstIncr, 1, 0, 0);
    env.send(first_read);
    env.send(first_write);
    env.reset_release();
    env.wait_done(first_read, 200_000);
    env.wait_done(first_write, 200_000);
    env.reg_read(RegStatus, value);
    if (value[StatusRekeyBusy]) fail("STATUS.REKEY_BUSY set after a reset");
    check_global(RegRekeyCount, 0, "REKEY_COUNT after a reset in mid-rekey");

    // the block comes back under the zero key and rekeys again
    env.bring_up();
    env.program_part(1, clusters(0, 2));
    env.random_traffic(100, 40, pids, 8);
    start_rekey(128'h1, env.cfg.ReserveWays, ok);
    if (!ok) return;
    wait_rekey();
    env.read_back(lines, 1);
    check_global(RegRekeyCount, 4, "REKEY_COUNT after a rekey that follows the reset");
  endtask

  // MAINTENANCE
  // Review finding 3: a write to a line right behind its by-line
  // invalidation must not land in the freed data line
  task r3_maint_stale_tag();
    bit [41:0] cursor = 42'h5000_0000;
    bit [41:0] lines[$];
    bit        ok;
    env.bring_up();
    env.program_part(1, clusters(0, 1));
    for (int s = 0; s < NumSlices; s++) lines_of_slice(s, env.cfg.LinesPerCluster / 2, cursor, lines);
    fill(lines, 1);
    for (int offset = 0; offset < 24; offset++) begin
      bit [41:0] target = lines[offset];
      bit [41:0] other = lines[lines.size() - 1 - offset];
      cb_burst   write;
      env.reg_write(RegMaintAddrLo, {target[25:0], 6'd0});
      env.reg_write(RegMaintAddrHi, {16'd0, target[41:26]});
      fork
        reg_write_ok(RegMaintCmd, maint_word(offset % 2 ? OpCleanInval : OpClean, ScopeAddr), ok);
        begin
          env.tick(offset / 2);
          write = env.new_write(offset % NumPorts, {target, 6'd0}, 1, 0, 6, BurstIncr, 5, 0, 0);
          env.send(write);
          env.send(env.new_write((offset + 1) % NumPorts, {other, 6'd0}, 1, 0, 6, BurstIncr, 6, 0, 1));
        end
      join
      if (!ok) return;
      wait_maint();
      env.wait_idle();
    end
    env.read_back(lines, 1);
    env.read_back(lines, 1);
  endtask

  // Second review, case 1: INVAL frees lines that misses in flight have
  // already chosen, and later misses must not take them. Every line enters
  // through the port of its slice, so the model follows each slice's commit
  // order and knows which misses made before the INVAL keep their lines.
  task s1_inval_reclaim();
    bit [41:0] cursor = 42'h5400_0000;
    bit [41:0] resident[$];
    bit [41:0] fresh[$];
    bit [41:0] later[$];
    longint    fresh_reads;
    int        lost = 0;
    bit        ok;
    env.bring_up();
    env.program_part(1, clusters(0, 1));
    for (int s = 0; s < NumSlices; s++) lines_of_slice(s, env.cfg.LinesPerCluster, cursor, resident);
    fill(resident, 1, 8, 1);
    foreach (resident[i]) void'(cbm_alloc_commit(slice_of_line(resident[i]), 1, longint'(resident[i])));
    cbm_alloc_settle();

    // misses at capacity wait for slow fills while the partition is invalidated
    slow_memory(1500, 0);
    for (int s = 0; s < NumSlices; s++) lines_of_slice(s, 6, cursor, fresh);
    foreach (fresh[i]) begin
      int slice = slice_of_line(fresh[i]);
      env.send(env.new_read(slice, {fresh[i], 6'd0}, 1, 0, 6, BurstIncr, i % 8));
      void'(cbm_alloc_commit(slice, 1, longint'(fresh[i])));
    end
    env.tick(100);
    maint(OpInval, ScopePartition, '0, 1, 0, 0, 0, ok);
    if (!ok) return;
    cbm_alloc_inval(1);
    wait_maint();
    slow_memory(MemLatency, 0);

    // stashes fill every free line
    for (int s = 0; s < NumSlices; s++) lines_of_slice(s, env.cfg.LinesPerCluster - 6, cursor, later);
    foreach (later[i]) begin
      int slice = slice_of_line(later[i]);
      while (env.up[slice].outstanding >= 8) env.tick();
      env.send(env.new_write(slice, {later[i], 6'd0}, 1, 0, 6, BurstIncr, i % 4, 1, 1));
      void'(cbm_alloc_commit(slice, 1, longint'(later[i])));
    end
    env.wait_idle(400_000);
    cbm_alloc_settle();

    // a line is fetched again exactly when the model no longer holds it
    fresh_reads = memory_reads(fresh);
    env.read_back(fresh, 1);
    env.read_back(later, 1);
    foreach (fresh[i]) begin
      longint expected = cbm_alloc_holds(slice_of_line(fresh[i]), longint'(fresh[i])) != 0 ? 1 : 2;
      lost += expected == 2;
      if (env.mem[slice_of_line(fresh[i])].line_reads[fresh[i]] != expected) begin
        fail($sformatf("line 0x%011h chosen before the INVAL was read %0d times from memory, %0d expected",
                       fresh[i], env.mem[slice_of_line(fresh[i])].line_reads[fresh[i]], expected));
      end
    end
    foreach (later[i]) begin
      if (cbm_alloc_holds(slice_of_line(later[i]), longint'(later[i])) == 0) begin
        fail($sformatf("the model holds no data line for stashed line 0x%011h", later[i]));
      end
    end
    if (memory_reads(later) != 0) fail("stashed lines were fetched, so some install was lost");
    figure = $sformatf("%0d of %0d misses before the INVAL lost their line to a later miss, %0d refetched",
                       lost, fresh.size(), memory_reads(fresh) - fresh_reads);
  endtask

  // Every op and scope once on a quiet cache, with memory checked after each
  task m_ops();
    bit [41:0]   cursor = 42'h5800_0000;
    bit [41:0]   part1[$];
    bit [41:0]   part2[$];
    bit [41:0]   all[$];
    logic [31:0] value;
    bit          ok;
    env.bring_up();
    env.reg_write(RegIrqEnable, 32'h1 << IrqMaintDone);
    env.program_part(1, clusters(0, 1));
    env.program_part(2, clusters(1, 2));
    for (int s = 0; s < NumSlices; s++) lines_of_slice(s, 8, cursor, part1);
    for (int s = 0; s < NumSlices; s++) lines_of_slice(s, 8, cursor, part2);
    fill(part1, 1);
    fill(part2, 2);
    foreach (part1[i]) all.push_back(part1[i]);
    foreach (part2[i]) all.push_back(part2[i]);

    // CLEAN by address, then by partition, then everything
    dirty_every(all, 1, 1);
    maint_done(OpClean, ScopeAddr, part1[0], 0, ok);
    if (!ok) return;
    check_memory(part1[0:0], "CLEAN of one line");
    maint_done(OpClean, ScopePartition, '0, 2, ok);
    check_memory(part2, "CLEAN of partition 2");
    maint_done(OpClean, ScopeAll, '0, 0, ok);
    check_memory(all, "CLEAN of everything");
    expect_refetch(all, 1, 0, "CLEAN");
    env.reg_read(RegIrqStatus, value);
    if (!value[IrqMaintDone]) fail("IRQ_STATUS.MAINT_DONE not set");

    // CLEAN_INVAL by address, partition and everything
    dirty_every(all, 2, 2);
    maint_done(OpCleanInval, ScopeAddr, part2[0], 0, ok);
    maint_done(OpCleanInval, ScopePartition, '0, 1, ok);
    maint_done(OpCleanInval, ScopeAll, '0, 0, ok);
    check_memory(all, "CLEAN_INVAL of everything");
    expect_refetch(part1, 1, 1, "CLEAN_INVAL");
    expect_refetch(part2, 2, 1, "CLEAN_INVAL");

    // INVAL discards dirty data, so the model forgets the writes
    dirty_every(all, 1, 1);
    maint_done(OpInval, ScopeAddr, part1[1], 0, ok);
    cbm_drop_line(longint'(part1[1]));
    maint_done(OpInval, ScopePartition, '0, 1, ok);
    foreach (part1[i]) cbm_drop_line(longint'(part1[i]));
    maint_done(OpInval, ScopeAll, '0, 0, ok);
    foreach (part2[i]) cbm_drop_line(longint'(part2[i]));
    expect_refetch(part1, 1, 1, "INVAL");
    expect_refetch(part2, 2, 1, "INVAL");

    // REASSIGN to another owner, to none, and to the present owner
    dirty_every(all, 1, 2);
    maint(OpReassign, ScopeAddr, '0, 0, 2, 3, 0, ok);
    wait_maint();
    env.reg_read(part_cfg_addr(3, PartClustersLo), value);
    if (value != 32'h4) fail($sformatf("CLUSTERS_LO of partition 3 is 0x%08h after REASSIGN", value));
    maint(OpReassign, ScopeAddr, '0, 0, 1, 0, 1, ok);
    wait_maint();
    env.reg_read(part_cfg_addr(2, PartClustersLo), value);
    if (value != 32'h0) fail($sformatf("CLUSTERS_LO of partition 2 is 0x%08h after REASSIGN", value));
    maint(OpReassign, ScopeAddr, '0, 0, 0, 1, 0, ok);
    wait_maint();
    env.reg_read(part_cfg_addr(1, PartClustersLo), value);
    if (value != 32'h1) fail($sformatf("CLUSTERS_LO of partition 1 is 0x%08h after REASSIGN", value));
    check_memory(all, "REASSIGN");
    env.read_back(all, 1);
  endtask

  // Commands of every kind but INVAL while four ports run random traffic
  task m_traffic();
    int        pids[$] = '{0, 1, 2, 3};
    bit [41:0] lines[$];
    bit        ok;
    env.bring_up();
    for (int p = 0; p < 4; p++) env.program_part(p, clusters(p, 1));
    env.make_pool(6);
    background = 1;
    fork
      env.random_traffic(800, 50, pids, 10);
      while (background) begin
        int choice = $urandom_range(4);
        env.tick($urandom_range(300, 50));
        if (!background) break;
        case (choice)
          0: maint(OpClean, ScopeAll, '0, 0, 0, 0, 0, ok);
          1: maint(OpCleanInval, ScopePartition, '0, $urandom_range(3), 0, 0, 0, ok);
          2: maint(OpClean, ScopeAddr, env.pages[$urandom_range(env.pages.size() - 1)][47:6], 0, 0,
                   0, 0, ok);
          3: maint(OpCleanInval, ScopeAddr, env.pages[0][47:6] + 42'($urandom_range(63)), 0, 0, 0,
                   0, ok);
          default: maint(OpReassign, ScopeAddr, '0, 0, 3, 3, 0, ok);
        endcase
        if (!ok) break;
        wait_maint();
      end
    join_any
    background = 0;
    wait fork;
    pool_lines(lines);
    env.read_back(lines, 0);
    env.check_request_counts();
  endtask

  // A reset in mid-walk, with accesses waiting for the first cycle
  task m_reset_mid();
    bit [41:0]   cursor = 42'h6000_0000;
    bit [41:0]   lines[$];
    logic [31:0] value;
    cb_burst     first_read, first_write;
    bit          ok;
    env.bring_up();
    env.program_part(1, clusters(0, 2));
    for (int s = 0; s < NumSlices; s++) lines_of_slice(s, env.cfg.LinesPerCluster, cursor, lines);
    fill(lines, 1);
    dirty_every(lines, 1, 1);
    slow_memory(MemLatency, 400);
    maint(OpCleanInval, ScopeAll, '0, 0, 0, 0, 0, ok);
    if (!ok) return;
    env.tick(50);
    env.reg_read(RegStatus, value);
    if (!value[StatusMaintBusy]) fail("STATUS.MAINT_BUSY clear during a walk");
    env.reset_assert();
    slow_memory(MemLatency, 0);
    env.tick(4);
    first_read = env.new_read(0, {lines[0], 6'd0}, 1);
    first_write = env.new_write(1, {lines[1], 6'd0}, 1, 0, 6, BurstIncr, 1, 0, 0);
    env.send(first_read);
    env.send(first_write);
    env.reset_release();
    env.wait_done(first_read, 200_000);
    env.wait_done(first_write, 200_000);
    env.reg_read(RegStatus, value);
    if (value[StatusMaintBusy]) fail("STATUS.MAINT_BUSY set after a reset");
    env.reg_read(RegDrainLo, value);
    if (value != 0) fail($sformatf("DRAIN_LO 0x%08h after a reset", value));
    env.write_key(RegRandKey, env.random_key());
    env.program_part(1, clusters(0, 2));
    fill(lines, 1);
    dirty_every(lines, 1, 2);
    maint_done(OpClean, ScopeAll, '0, 0, ok);
    check_memory(lines, "CLEAN after a reset in mid-walk");
  endtask

  // Random bursts of the given partitions on every port until background
  // falls
  task busy_ports(int pids[$], int per_port = 8);
    background = 1;
    fork
      while (background) begin
        for (int port = 0; port < NumPorts; port++) begin
          if (env.up[port].outstanding < per_port) begin
            env.send(env.random_burst(port, $urandom_range(99) < 50,
                                      pids[$urandom_range(pids.size() - 1)]));
          end
        end
        env.tick();
      end
    join_none
  endtask

  task quiet_ports();
    background = 0;
    env.wait_idle();
  endtask

  // A maintenance command must start while the rekey it is meant to meet runs
  task expect_rekey_running(string what);
    logic [31:0] value;
    env.reg_read(RegStatus, value);
    if (!value[StatusRekeyBusy]) fail($sformatf("the rekey ended before %s was under way", what));
    if (!value[StatusMaintBusy]) fail($sformatf("STATUS.MAINT_BUSY clear right after %s", what));
  endtask

  task expect_counter(int pid, logic [11:0] offset, string name, longint expected);
    logic [31:0] value;
    env.read_counter(pid, offset, value);
    if (longint'(value) != expected) begin
      fail($sformatf("PART_CNT[%0d].%s = %0d, %0d expected", pid, name, value, expected));
    end
  endtask

  // CLEAN_INVAL of a partition under one rekey and REASSIGN of its cluster
  // under the next, while three other partitions run random traffic.
  // Partition 1 holds only directed lines that the traffic never touches, and
  // stays below capacity, so its OCCUPANCY and WRITEBACKS are exact.
  task c_rekey_maint();
    int          pids[$] = '{2, 3, 5};
    bit [41:0]   cursor = 42'h6400_0000;
    bit [41:0]   lines[$];
    bit [41:0]   pool[$];
    logic [31:0] saes, value;
    longint      cleaned;
    bit          ok;
    env.bring_up();
    env.reg_write(RegIrqEnable, (32'h1 << IrqRekeyDone) | (32'h1 << IrqMaintDone));
    env.program_part(1, clusters(0, 1));
    env.program_part(2, clusters(1, 1));
    env.program_part(3, clusters(2, 1));
    env.make_pool(4);
    for (int s = 0; s < NumSlices; s++) lines_of_slice(s, env.cfg.LinesPerCluster / 2, cursor, lines);
    fill(lines, 1);
    dirty_every(lines, 1, 1);
    cleaned = longint'(lines.size());

    // CLEAN_INVAL by partition during the first rekey
    busy_ports(pids);
    env.tick(300);
    start_rekey(128'h8e73b0f7da0e6452c810f32b809079e5, env.cfg.ReserveWays, ok);
    if (ok) maint(OpCleanInval, ScopePartition, '0, 1, 0, 0, 0, ok);
    if (!ok) begin
      quiet_ports();
      return;
    end
    expect_rekey_running("CLEAN_INVAL");
    wait_maint();
    wait_rekey();
    quiet_ports();
    check_memory(lines, "CLEAN_INVAL during a rekey");
    env.tick(QuiesceCycles);
    expect_counter(1, CntRegOcc, "OCCUPANCY", 0);
    expect_counter(1, CntRegWritebacks, "WRITEBACKS", cleaned);
    expect_refetch(lines, 1, 1, "CLEAN_INVAL during a rekey");

    // REASSIGN of the partition's only cluster during the second rekey
    dirty_every(lines, 1, 2);
    cleaned += longint'((lines.size() + 1) / 2);
    busy_ports(pids);
    env.tick(300);
    start_rekey(128'h603deb1015ca71be2b73aef0857d7781, env.cfg.ReserveWays, ok);
    if (ok) maint(OpReassign, ScopeAddr, '0, 0, 0, 4, 0, ok);
    if (!ok) begin
      quiet_ports();
      return;
    end
    expect_rekey_running("REASSIGN");
    wait_maint();
    wait_rekey();
    quiet_ports();
    env.part_clusters[1] = '0;
    env.part_clusters[4] = clusters(0, 1);
    check_memory(lines, "REASSIGN during a rekey");
    env.reg_read(part_cfg_addr(4, PartClustersLo), value);
    if (value != 32'h1) fail($sformatf("CLUSTERS_LO of partition 4 is 0x%08h after REASSIGN", value));
    env.reg_read(part_cfg_addr(1, PartClustersLo), value);
    if (value != 32'h0) fail($sformatf("CLUSTERS_LO of partition 1 is 0x%08h after REASSIGN", value));
    env.tick(QuiesceCycles);
    expect_counter(1, CntRegOcc, "OCCUPANCY", 0);
    expect_counter(4, CntRegOcc, "OCCUPANCY", 0);

    // An SAE victim is written back without counting in WRITEBACKS
    read_global(RegSaeCount, saes);
    env.read_counter(1, CntRegWritebacks, value);
    if (longint'(value) > cleaned || longint'(value) + longint'(saes) < cleaned) begin
      fail($sformatf("PART_CNT[1].WRITEBACKS = %0d after %0d dirty lines were cleaned, SAE_COUNT %0d",
                     value, cleaned, saes));
    end
    check_global(RegRekeyCount, 8 + saes, "REKEY_COUNT after two CTRL.REKEY");
    env.reg_read(RegIrqStatus, value);
    if (!value[IrqRekeyDone] || !value[IrqMaintDone]) begin
      fail($sformatf("IRQ_STATUS 0x%08h, REKEY_DONE and MAINT_DONE expected", value));
    end
    if (env.sys.irq !== 1'b1) fail("irq_o low with REKEY_DONE and MAINT_DONE enabled and set");

    // the partition now reads through, and the traffic's lines are intact
    expect_refetch(lines, 1, 1, "REASSIGN during a rekey");
    pool_lines(pool);
    env.read_back(pool, 2);
    env.check_request_counts();
    figure = $sformatf("%0d dirty lines cleaned during two rekeys, %0d SAEs", cleaned, saes);
  endtask

  // Review finding P2: single-byte writes, one a cycle, arrive around the
  // install of a read miss to the same line, so that some write issues right
  // behind the install. Each byte is written once, so a lost write leaves a
  // byte that the read check refuses, and CLEAN shows the line stayed dirty.
  task p2_write_behind_install();
    bit [41:0] cursor = 42'h6800_0000;
    bit [41:0] lines[$];
    int        fewest_before = LineBytes;
    int        fewest_after = LineBytes;
    bit        ok;
    env.bring_up();
    env.program_part(1, clusters(0, 1));
    for (int s = 0; s < NumSlices; s++) lines_of_slice(s, 8, cursor, lines);
    foreach (lines[i]) begin
      int      slice = slice_of_line(lines[i]);
      longint  reads = env.mem[slice].reads_seen;
      cb_burst miss = env.new_read(0, {lines[i], 6'd0}, 1, 0, 6, BurstIncr, i % 8);
      cb_burst writes[$];
      int      early = 0;
      env.send(miss);
      while (env.mem[slice].reads_seen == reads) env.tick();

      // the window starts well before the fill and ends well after its install
      env.tick(MemLatency - 32 + i % 8);
      for (int b = 0; b < LineBytes; b++) begin
        writes.push_back(env.new_write(1 + b % 3, {lines[i], 6'(b)}, 1, 0, 0, BurstIncr, b % 16, 0, 1));
        env.send(writes[b]);
        env.tick();
      end
      env.wait_idle();
      foreach (writes[b]) early += writes[b].t_accept < miss.t_first;
      if (early < fewest_before) fewest_before = early;
      if (LineBytes - early < fewest_after) fewest_after = LineBytes - early;
    end
    figure = $sformatf("at least %0d writes accepted before each fill's first R beat and %0d after it",
                       fewest_before, fewest_after);
    if (fewest_before == 0 || fewest_after == 0) fail("a write window does not straddle its fill");
    env.read_back(lines, 1);
    maint_done(OpClean, ScopeAll, '0, 0, ok);
    if (ok) check_memory(lines, "CLEAN after writes behind installs");
  endtask

  // A rekey whose new-key sets stay full. With no reserve ways in use, lines
  // whose candidate sets under KEY_NEXT are set 0 in both skews, half again
  // as many as those two sets hold, are made resident and dirty in slice 0.
  // None of them has a set 0 among its sets under the reset key, so none can
  // keep its way, and from the third pass on a move that finds both new sets
  // full takes an SAE of its own line. The rekey runs under traffic of two
  // other partitions.
  task c_rekey_full_sets();
    bit [127:0]  next_key = 128'h3ad77bb40d7a3660a89ecaf32466ef97;
    bit [41:0]   cursor = 42'h6c00_0000;
    bit [41:0]   crowded[$];
    bit [41:0]   pool[$];
    int          pids[$] = '{2, 3};
    int          share = 2;
    longint      bound;
    longint      start;
    logic [31:0] saes_before, saes, rekeys, value;
    bit          ok;
    if (full_size()) begin
      fail("lines that crowd one set pair are found only at the reduced size");
      return;
    end
    env.bring_up();
    env.reg_write(RegIrqEnable, 32'h1);
    env.program_part(1, clusters(0, 1));
    env.program_part(2, clusters(1, 1));
    env.program_part(3, clusters(2, 1));
    env.make_pool(4);
    while (crowded.size() < 3 * env.cfg.BaseWays) begin
      bit [41:0] found[$];
      int        old_sets[2];
      hot_lines(0, 1, cursor, found, next_key, 1);
      sets_of(found[0], old_sets);
      if (old_sets[0] != 0 && old_sets[1] != 0) crowded.push_back(found[0]);
    end
    fill(crowded, 1);
    dirty_every(crowded, 1, 1);
    read_global(RegSaeCount, saes_before);

    // Four passes at most, each of 2 * TagSets walk-reads and one relocation
    // per old tag, in the service share of the issue slots
    bound = longint'(4 * (2 * env.cfg.TagSets + env.cfg.Clusters * env.cfg.LinesPerCluster) * 16) / share;
    busy_ports(pids);
    env.tick(300);
    start_rekey(next_key, 0, ok);
    if (!ok) begin
      quiet_ports();
      return;
    end
    start = env.now;
    do env.reg_read(RegRekeyCount, rekeys); while (rekeys < 4 && env.now - start <= bound);
    figure = $sformatf("rekey of %0d lines crowding one set pair %s after %0d cycles (bound %0d)",
                       crowded.size(), rekeys < 4 ? "still running" : "ended", env.now - start, bound);
    quiet_ports();
    if (rekeys < 4) begin
      fail($sformatf("slice 0 still rekeys %0d cycles after CTRL.REKEY, four passes take at most %0d",
                     env.now - start, bound));
    end else begin
      wait_rekey();
    end

    // every crowded line is still there or written back
    env.read_back(crowded, 1);
    pool_lines(pool);
    env.read_back(pool, 2);
    if (rekeys < 4) return;
    read_global(RegSaeCount, saes);
    figure = $sformatf("%s, %0d SAEs", figure, saes - saes_before);
    if (saes - saes_before < crowded.size() - 2 * env.cfg.BaseWays) begin
      fail($sformatf("%0d SAEs while %0d lines moved into two sets of %0d ways", saes - saes_before,
                     crowded.size(), env.cfg.BaseWays));
    end
    check_global(RegRekeyCount, 4 + saes - saes_before, "REKEY_COUNT after one CTRL.REKEY and its SAEs");

    // Partition 1 never reaches capacity, and SAE victims are not counted
    expect_counter(1, CntRegWritebacks, "WRITEBACKS", 0);
    env.reg_read(RegIrqStatus, value);
    if (!value[0]) fail("IRQ_STATUS.SAE not set after relocation SAEs");
    if (env.sys.irq !== 1'b1) fail("irq_o low with IRQ_STATUS.SAE enabled and set");
  endtask

  // DISPATCH
  virtual task run(string name);
    case (name)
      "c_rekey_miss": c_rekey_inflight(FocusMiss);
      "c_rekey_writeback": c_rekey_inflight(FocusWriteback);
      "c_rekey_write_around": c_rekey_inflight(FocusWriteAround);
      "c_sae_rekey": c_sae_rekey();
      "c_rekey_reset": c_rekey_reset();
      "r4_rekey_probe": r4_rekey_probe();
      "r6_rekey_random": r6_rekey_random();
      "r7_rekey_crowding": r7_rekey_crowding();
      "r8_rekey_throughput": r8_rekey_throughput();
      "r3_maint_stale_tag": r3_maint_stale_tag();
      "s1_inval_reclaim": s1_inval_reclaim();
      "m_ops": m_ops();
      "m_traffic": m_traffic();
      "m_reset_mid": m_reset_mid();
      "c_rekey_maint": c_rekey_maint();
      "p2_write_behind_install": p2_write_behind_install();
      "c_rekey_full_sets": c_rekey_full_sets();
      default: super.run(name);
    endcase
  endtask
endclass
