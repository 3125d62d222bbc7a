// REVIEW FINDINGS AND PORT BOUNDS
class cb_review_tests extends cb_flow_tests;
  localparam int unsigned SwitchCycles = 13;  // RAND_KEY write to the switch
  localparam int unsigned SwitchSlice = 2;

  function new(cb_env env);
    super.new(env);
  endfunction

  function int sum_of(longint values[$]);
    longint total = 0;
    foreach (values[i]) total += values[i];
    return int'(total);
  endfunction

  function longint max_of(longint values[$]);
    longint most = 0;
    foreach (values[i]) if (values[i] > most) most = values[i];
    return most;
  endfunction

  function real mean_of(longint values[$]);
    if (values.size() == 0) return 0.0;
    return real'(sum_of(values)) / real'(values.size());
  endfunction

  // SAE ON A RAND_KEY SWITCH
  // Each point starts from reset and fills two shared sets of one slice with
  // eight full-line stashes, so the ninth takes an SAE. Its victim is named by
  // system draw 0 of the key loaded first, or of the key that the switch
  // brings in, depending on whether the install had reached the tag stages.
  // Word 3 of the second key is written at a chosen offset from the ninth
  // stash, so the switch falls before, inside and after the install's T1 to
  // T3 over the sweep.
  bit [41:0] switch_lines[$];
  bit [41:0] switch_held[NumSkews][$];

  function int victim_candidate(bit [31:0] draw);
    return int'((longint'(draw) * longint'(2 * SaeWays)) >> 32);
  endfunction

  function bit [41:0] candidate_line(int candidate);
    return candidate < SaeWays ? switch_held[0][candidate] : switch_held[1][candidate - SaeWays];
  endfunction

  // Draw 0 of the system stream of a slice under a key, from OpenSSL
  function bit [31:0] first_system_draw(bit [127:0] key, int slice);
    bit [127:0] block;
    cbm_aes128(key, {8'(SysStream), 8'(slice), 48'd0, 64'd0}, block);
    return block[31:0];
  endfunction

  task switch_lines_setup();
    bit [41:0]  cursor = 42'h9800_0000;
    bit [127:0] keys[NumSlices];
    bit         none0[int], none1[int];
    int         pair;
    foreach (keys[s]) keys[s] = '0;
    scan_sets(keys, cursor);
    pair = crowded_pair(SwitchSlice, none0, none1);
    switch_lines.delete();
    if (pair < 0 || by_sets[SwitchSlice][pair].size() < 2 * SaeWays + 1) begin
      fail($sformatf("no %0d lines of slice %0d share two sets", 2 * SaeWays + 1, SwitchSlice));
      return;
    end
    for (int i = 0; i <= 2 * SaeWays; i++) switch_lines.push_back(by_sets[SwitchSlice][pair][i]);
  endtask

  // One point of the sweep. The switch is placed offset cycles after the
  // ninth stash is queued (before it for a negative offset). Returns 1 in
  // old_key when the victim is the one of the first key's draw, and the
  // switch cycle against the stash's AW acceptance and its victim's AW.
  task switch_point(int offset, bit first, output bit old_key, output longint after_accept,
                    output longint before_writeback);
    bit [127:0]  key_first, key_next;
    int          candidate_old, candidate_new;
    bit [41:0]   victim_old, victim_new;
    longint      writes_before[$];
    longint      reads_before;
    longint      written, switch_at;
    int          victims_seen;
    int unsigned draws_before;
    logic [31:0] value;
    cb_burst     trigger;
    old_key = 0;
    after_accept = 0;
    before_writeback = 0;
    if (!first) env.reset_dut(8);
    env.wait_init();
    zero_index_keys();
    key_first = env.random_key();
    load_rand_key(key_first);
    env.program_part(1, clusters(0, 1));
    env.reg_write(RegCtrl, 32'h0);

    // fill both sets, skews as the tie bits say
    foreach (switch_held[k]) switch_held[k].delete();
    for (int i = 0; i < 2 * SaeWays; i++) begin
      int          skew;
      int unsigned draw;
      env.run(env.new_write(SwitchSlice, {switch_lines[i], 6'd0}, 1, 0, 6, BurstIncr, 16 + i % 8, 1, 1));
      if (cbm_alloc_commit(SwitchSlice, 1, longint'(switch_lines[i])) < 0) begin
        fail($sformatf("partition 1 cannot allocate in slice %0d", SwitchSlice));
        return;
      end
      draw = cbm_alloc_last_draw();
      if (switch_held[0].size() < switch_held[1].size()) skew = 0;
      else if (switch_held[1].size() < switch_held[0].size()) skew = 1;
      else skew = int'(draw[DrawTieBit]);
      switch_held[skew].push_back(switch_lines[i]);
    end
    if (switch_held[0].size() != SaeWays || switch_held[1].size() != SaeWays) begin
      fail("tag model lost count");
      return;
    end

    // the two possible victims, told apart
    candidate_old = victim_candidate(first_system_draw(key_first, SwitchSlice));
    do begin
      key_next = env.random_key();
      candidate_new = victim_candidate(first_system_draw(key_next, SwitchSlice));
    end while (candidate_new == candidate_old);
    victim_old = candidate_line(candidate_old);
    victim_new = candidate_line(candidate_new);
    foreach (switch_lines[i]) begin
      writes_before.push_back(env.mem[SwitchSlice].line_writes.exists(switch_lines[i]) ?
                              env.mem[SwitchSlice].line_writes[switch_lines[i]] : 0);
    end
    draws_before = aes_draws_checked;
    for (int w = 0; w < 3; w++) env.reg_write(RegRandKey + 12'(4 * w), key_next[32*w+:32]);

    // the ninth stash and the switch
    trigger = env.new_write(SwitchSlice, {switch_lines[2*SaeWays], 6'd0}, 1, 0, 6, BurstIncr, 24, 1, 1);
    fork
      begin
        if (offset < 0) env.tick(-offset);
        env.send(trigger);
      end
      begin
        if (offset > 0) env.tick(offset);
        env.reg_write(RegRandKey + 12'd12, key_next[127:96]);
        switch_at = env.now + SwitchCycles;
      end
    join
    cbm_alloc_key(key_next);
    env.wait_done(trigger, 50_000);
    written = -1;
    for (int c = 0; c < 5000 && written < 0; c++) begin
      foreach (switch_lines[i]) begin
        if (env.mem[SwitchSlice].line_writes.exists(switch_lines[i]) &&
            env.mem[SwitchSlice].line_writes[switch_lines[i]] != writes_before[i]) begin
          written = env.now;
        end
      end
      if (written < 0) env.tick();
    end
    env.tick(50);

    victims_seen = 0;
    foreach (switch_lines[i]) begin
      longint now_written = env.mem[SwitchSlice].line_writes.exists(switch_lines[i]) ?
          env.mem[SwitchSlice].line_writes[switch_lines[i]] : 0;
      if (now_written == writes_before[i]) continue;
      victims_seen++;
      if (switch_lines[i] == victim_old) old_key = 1;
      else if (switch_lines[i] != victim_new) begin
        fail($sformatf("offset %0d: slice %0d evicted line 0x%011h, draw 0 names 0x%011h under the first key and 0x%011h under the second",
                       offset, SwitchSlice, switch_lines[i], victim_old, victim_new));
      end
    end
    if (victims_seen != 1) begin
      fail($sformatf("offset %0d: %0d lines written back for one SAE", offset, victims_seen));
    end
    after_accept = switch_at - trigger.t_accept;
    before_writeback = written - switch_at;

    // victims the specification fixes at either end
    if (switch_at <= trigger.t_accept && old_key) begin
      fail($sformatf("offset %0d: switch before the stash was accepted, but its SAE took the first key's draw",
                     offset));
    end
    if (written >= 0 && written < switch_at && !old_key) begin
      fail($sformatf("offset %0d: switch after the victim's writeback, but the SAE took the second key's draw",
                     offset));
    end

    read_global(RegSaeCount, value);
    if (value != 1) fail($sformatf("offset %0d: SAE_COUNT %0d after one SAE", offset, value));
    wait_rekey(100_000);
    env.tick(QuiesceCycles);
    env.reg_read(RegRekeyCount, value);
    if (value != 1) fail($sformatf("offset %0d: REKEY_COUNT %0d after one SAE rekey", offset, value));
    reads_before = memory_reads(switch_lines);
    env.read_back(switch_lines, 1);
    if (memory_reads(switch_lines) - reads_before != 1) begin
      fail($sformatf("offset %0d: %0d of the %0d lines fetched on read-back, the victim alone expected",
                     offset, memory_reads(switch_lines) - reads_before, switch_lines.size()));
    end
    if (aes_bound && aes_draws_checked == draws_before) begin
      fail($sformatf("offset %0d: no random draw checked against OpenSSL", offset));
    end
  endtask

  task f_sae_key_switch();
    int     offsets[$];
    bit     outcome[int];
    longint after_accept[int];
    longint before_writeback[int];
    bit     old_key;
    longint accept_gap, writeback_gap;
    int     first_old = 1 << 30;
    int     last_new = -(1 << 30);
    int     news = 0, olds = 0;
    int     coarse_old, coarse_new;
    string  text = "";
    switch_lines_setup();
    if (failure != "") return;

    // coarse steps find the transition
    for (int offset = -16; offset <= 96; offset += 8) offsets.push_back(offset);
    foreach (offsets[i]) begin
      switch_point(offsets[i], i == 0, old_key, after_accept[offsets[i]], before_writeback[offsets[i]]);
      outcome[offsets[i]] = old_key;
      if (failure != "") return;
    end
    coarse_new = -(1 << 30);
    coarse_old = 1 << 30;
    foreach (outcome[offset]) begin
      if (!outcome[offset] && offset > coarse_new) coarse_new = offset;
      if (outcome[offset] && offset < coarse_old) coarse_old = offset;
    end
    if (coarse_new < -16 || coarse_old > 96) begin
      fail($sformatf("the sweep saw only %s-key victims", coarse_new < -16 ? "first" : "second"));
      return;
    end

    // single steps around it
    for (int offset = coarse_new - 6; offset <= coarse_old + 6; offset++) begin
      if (outcome.exists(offset)) continue;
      switch_point(offset, 0, old_key, after_accept[offset], before_writeback[offset]);
      outcome[offset] = old_key;
      if (failure != "") return;
    end

    // one transition from the second key's draw to the first key's
    foreach (outcome[offset]) begin
      if (outcome[offset]) begin
        olds++;
        if (offset < first_old) first_old = offset;
      end else begin
        news++;
        if (offset > last_new) last_new = offset;
      end
    end
    if (last_new > first_old) begin
      fail($sformatf("the victim took the first key's draw at offset %0d and the second key's at %0d",
                     first_old, last_new));
    end
    foreach (outcome[offset]) begin
      if (offset >= last_new - 3 && offset <= first_old + 3) begin
        text = {text, $sformatf(" %0d:%s(%0d,%0d)", offset, outcome[offset] ? "old" : "new",
                                after_accept[offset], before_writeback[offset])};
      end
    end
    $display("INFO: offset:victim(switch after the stash's AW, switch before the victim's AW)%s", text);
    figure = $sformatf("%0d points, %0d victims of the second key's draw 0 and %0d of the first key's, switching between offsets %0d and %0d (switch %0d and %0d cycles after the stash's AW)",
                       outcome.num(), news, olds, last_new, first_old, after_accept[last_new],
                       after_accept[first_old]);
  endtask

  // HIT LATENCY AFTER POP STOPS
  // Ports 1 to 3 keep partition 1's queue of slice 0 full of hits, so the
  // slice issues in every cycle. Port 0 sends lone hits of partition 2, whose
  // latency is measured before and after a stretch of misses of partition 3,
  // whose installs write tags and stop the front buffer's pop. With one
  // partition of weight 1 beside it, a probe waits at most one grant.
  localparam int unsigned LatencyTarget = 28;
  localparam int unsigned ProbeCount = 32;

  task probe_hits(bit [41:0] lines[$], int count, ref longint latencies[$]);
    for (int i = 0; i < count; i++) begin
      cb_burst b = env.new_read(0, {lines[i % lines.size()], 6'd0}, 2, 0, 6, BurstIncr, 40 + i % 8);
      env.run(b, 5000);
      latencies.push_back(b.t_first - b.t_accept);
      env.tick(13 + $urandom_range(24));
    end
  endtask

  function longint background_beats();
    longint sum = 0;
    for (int port = 1; port < NumPorts; port++) sum += env.up[port].slice_beats[0];
    return sum;
  endfunction

  task f_pop_stop_latency();
    bit [41:0]   cursor = 42'h9a00_0000;
    bit [41:0]   hot[$];
    bit [41:0]   probes[$];
    bit [41:0]   missing[$];
    longint      idle[$], earlier[$], later[$];
    logic [31:0] hits, misses;
    longint      bound;
    longint      start, beats;
    real         rates[3];
    env.bring_up();
    env.program_part(1, clusters(0, 2));
    env.program_part(2, clusters(2, 1));
    env.program_part(3, clusters(3, 1));
    lines_of_slice(0, 48, cursor, hot);
    lines_of_slice(0, 4, cursor, probes);
    lines_of_slice(0, 16, cursor, missing);
    fill(hot, 1);
    fill(probes, 2);
    probe_hits(probes, 8, idle);

    // ports 1 to 3 saturate slice 0
    background = 1;
    fork
      while (background) begin
        for (int port = 1; port < NumPorts; port++) begin
          if (env.up[port].outstanding < 24) begin
            env.send(env.new_read(port, {hot[$urandom_range(hot.size() - 1)], 6'd0}, 1, 0, 6,
                                  BurstIncr, port));
          end
        end
        env.tick();
      end
    join_none
    env.tick(500);
    start = env.now;
    beats = background_beats();
    probe_hits(probes, ProbeCount, earlier);
    rates[0] = real'(background_beats() - beats) / real'(env.now - start);

    // installs stop the pop
    start = env.now;
    beats = background_beats();
    foreach (missing[i]) begin
      cb_burst b = env.new_read(0, {missing[i], 6'd0}, 3, 0, 6, BurstIncr, 60 + i % 8);
      env.send(b);
      env.tick(20 + $urandom_range(20));
    end
    while (!env.up[0].idle()) env.tick();
    rates[1] = real'(background_beats() - beats) / real'(env.now - start);
    env.tick(300);
    start = env.now;
    beats = background_beats();
    probe_hits(probes, ProbeCount, later);
    rates[2] = real'(background_beats() - beats) / real'(env.now - start);
    background = 0;
    env.wait_idle();

    // nothing lost
    env.tick(QuiesceCycles);
    env.read_counter(3, CntRegMisses, misses);
    if (misses != missing.size()) fail($sformatf("partition 3 MISSES %0d, %0d expected", misses, missing.size()));
    env.read_counter(2, CntRegHits, hits);
    env.read_counter(2, CntRegMisses, misses);
    if (hits != 8 + 2 * ProbeCount || misses != probes.size()) begin
      fail($sformatf("partition 2 HITS %0d and MISSES %0d, %0d and %0d expected", hits, misses,
                     8 + 2 * ProbeCount, probes.size()));
    end
    env.read_counter(1, CntRegMisses, misses);
    if (misses != hot.size()) fail($sformatf("partition 1 MISSES %0d, %0d fills expected", misses, hot.size()));
    env.check_request_counts();
    env.read_back(missing, 3);

    // The specification's bound is the hit target plus one turn of partition 1
    // at the enqueue slot and one grant to it at issue
    bound = LatencyTarget + 2;
    figure = $sformatf("probe hit latency %0d cycles idle; beside a saturating partition at most %0d (mean %.2f) before %0d installs and %0d (mean %.2f) after them (bound %0d); the partition's hits per cycle %.3f before, %.3f during and %.3f after the installs",
                       max_of(idle), max_of(earlier), mean_of(earlier), missing.size(), max_of(later),
                       mean_of(later), bound, rates[0], rates[1], rates[2]);
    // Probes take about one slot in 40, so a slice issuing every cycle
    // gives the saturating partition well above 0.9 hits per cycle
    if (rates[0] < 0.9 || rates[2] < 0.9) begin
      fail($sformatf("slice 0 answered %.3f and %.3f hits per cycle, so it did not issue at full rate",
                     rates[0], rates[2]));
    end
    if (max_of(idle) > LatencyTarget) fail($sformatf("idle hit latency %0d cycles, target %0d", max_of(idle), LatencyTarget));
    if (max_of(earlier) > bound) fail($sformatf("hit latency %0d cycles beside a saturating partition, bound %0d", max_of(earlier), bound));
    if (max_of(later) > bound) fail($sformatf("hit latency %0d cycles after pop stops, bound %0d", max_of(later), bound));
    if (max_of(later) > max_of(earlier) || mean_of(later) > mean_of(earlier) + 0.5) begin
      fail($sformatf("hits after pop stops take longer: at most %0d (mean %.2f) against %0d (mean %.2f) before",
                     max_of(later), mean_of(later), max_of(earlier), mean_of(earlier)));
    end
  endtask

  // QUEUE DEPTH AGAINST BUFFER OCCUPANCY
  // Partitions 4, 5 and 6 of weights 8, 4 and 4 saturate slice 0, partition
  // 4 from ports 0 and 1, so its queue stays full, and the others from ports
  // 2 and 3. All of them read and write parts of the same lines of one
  // cluster, so data-bank writes hold the back of the pipeline and ops stand
  // in the front buffer, where they keep their credits and their queue
  // entries. The shares are measured in a stretch without a rekey and inside
  // rekeys, in windows that end before any slice finishes, where lookups that
  // need two reads of a bank stop the buffer's pop as well. Every slice holds
  // a full set of lines, so each rekey outlasts its window.
  localparam int unsigned QueueRekeys = 5;
  localparam int unsigned QueueWindow = 1100;
  localparam int unsigned QueueSettle = 150;
  localparam int unsigned QueueQuiet = 3000;

  function void queue_lines(ref longint lines[3]);
    lines[0] = env.up[0].r_beats + env.up[0].writes_done + env.up[1].r_beats + env.up[1].writes_done;
    lines[1] = env.up[2].r_beats + env.up[2].writes_done;
    lines[2] = env.up[3].r_beats + env.up[3].writes_done;
  endfunction

  function string share_text(longint lines[3], ref real shares[3]);
    longint total = lines[0] + lines[1] + lines[2];
    foreach (shares[q]) shares[q] = total == 0 ? 0.0 : real'(lines[q]) / real'(total);
    return $sformatf("%.4f %.4f %.4f", shares[0], shares[1], shares[2]);
  endfunction

  task f_queue_buffer();
    int          weights[3] = '{8, 4, 4};
    int          pids[3] = '{4, 5, 6};
    bit [41:0]   cursor = 42'h9c00_0000;
    bit [41:0]   hot[$];
    bit [41:0]   rest[$];
    longint      quiet[3], during[3], at_start[3], at_end[3];
    longint      cycles = 0, quiet_cycles, start;
    real         quiet_shares[3], shares[3];
    logic [31:0] count_before, count_after, value;
    logic [31:0] qfull[3];
    string       quiet_text, during_text;
    bit          ok;
    env.bring_up();
    foreach (pids[q]) env.program_part(pids[q], clusters(q, 1), weights[q]);
    env.program_part(7, clusters(3, 1));
    lines_of_slice(0, 16, cursor, hot);
    fill(hot, 4);
    for (int p = 4; p <= 7; p++) begin
      rest.delete();
      for (int s = 0; s < NumSlices; s++) begin
        lines_of_slice(s, int'(env.cfg.LinesPerCluster) - (s == 0 && p == 4 ? hot.size() : 0), cursor, rest);
      end
      fill(rest, p, 16);
    end
    foreach (pids[q]) begin
      env.read_counter(pids[q], CntRegStallQfull, qfull[q]);
    end
    foreach (during[q]) during[q] = 0;

    background = 1;
    fork
      while (background) begin
        for (int port = 0; port < NumPorts; port++) begin
          if (env.up[port].outstanding < 40) begin
            bit [41:0] line = hot[$urandom_range(hot.size() - 1)];
            int        pid = pids[port < 2 ? 0 : port - 1];
            if ($urandom_range(1) == 0) begin
              env.send(env.new_write(port, {line, 6'd0}, pid, 0, 6, BurstIncr, $urandom_range(3), 0, 0));
            end else begin
              env.send(env.new_read(port, {line, 6'd0}, pid, 0, 6, BurstIncr, $urandom_range(3)));
            end
          end
        end
        env.tick();
      end
    join_none
    env.tick(1000);

    // without a rekey
    queue_lines(at_start);
    start = env.now;
    env.tick(QueueQuiet);
    queue_lines(at_end);
    quiet_cycles = env.now - start;
    foreach (quiet[q]) quiet[q] = at_end[q] - at_start[q];

    // inside rekeys
    for (int r = 0; r < QueueRekeys; r++) begin
      start_rekey(env.random_key(), env.cfg.ReserveWays, ok);
      if (!ok) break;
      env.tick(QueueSettle);
      env.reg_read(RegRekeyCount, count_before);
      queue_lines(at_start);
      start = env.now;
      env.tick(QueueWindow);
      queue_lines(at_end);
      foreach (during[q]) during[q] += at_end[q] - at_start[q];
      cycles += env.now - start;
      env.reg_read(RegRekeyCount, count_after);
      if (count_after != count_before) begin
        fail($sformatf("rekey %0d: a slice finished inside the window (REKEY_COUNT %0d to %0d)", r,
                       count_before, count_after));
        break;
      end
      wait_rekey(200_000);
      if (failure != "") break;
    end
    background = 0;
    env.wait_idle();

    // nothing lost
    env.check_request_counts();
    foreach (pids[q]) begin
      env.read_counter(pids[q], CntRegStallQfull, value);
      qfull[q] = value - qfull[q];
      env.read_counter(pids[q], CntRegMisses, value);
      if (value != 32'(4 * env.cfg.LinesPerCluster)) begin
        fail($sformatf("partition %0d MISSES %0d, only its %0d fills expected", pids[q], value,
                       4 * env.cfg.LinesPerCluster));
      end
    end
    env.read_back(hot, 4);

    quiet_text = share_text(quiet, quiet_shares);
    during_text = share_text(during, shares);
    figure = $sformatf("shares for weights 8:4:4 in slice 0: %s without a rekey (%.3f lines per cycle), %s in %0d rekeys (%.3f lines per cycle over %0d cycles); STALL_QFULL %0d %0d %0d",
                       quiet_text, real'(quiet[0] + quiet[1] + quiet[2]) / real'(quiet_cycles),
                       during_text, QueueRekeys,
                       cycles == 0 ? 0.0 : real'(during[0] + during[1] + during[2]) / real'(cycles),
                       cycles, qfull[0], qfull[1], qfull[2]);
    if (qfull[0] == 0) fail("partition 4's queue was never full, so its depth was not reached");
    foreach (shares[q]) begin
      real target = real'(weights[q]) / 16.0;
      if (quiet_shares[q] < target * 0.97 || quiet_shares[q] > target * 1.03) begin
        fail($sformatf("partition %0d share %.4f without a rekey, weight share %.4f", pids[q],
                       quiet_shares[q], target));
      end
      if (shares[q] < target * 0.97 || shares[q] > target * 1.03) begin
        fail($sformatf("partition %0d share %.4f during rekeys, weight share %.4f", pids[q], shares[q],
                       target));
      end
    end
  endtask

  // INSTALL RATE DURING A REKEY
  // Partition 1 misses at full rate in slice 0 while every slice rekeys, so
  // its allocations are held to its stream's blocks. Blocks are made only in
  // the REKEY_SHARE refill cycles of every 16, one per cycle, in a rotation
  // over the streams of the partitions owning a cluster in the slice and the
  // system stream, so partition 1 is offered 4 * REKEY_SHARE / (16 * N) draws
  // per cycle whatever partition 2 does. Partition 2 is idle, or saturates
  // slice 0 with hits beside partition 1 at weight 1 and at weight 8. The
  // issue arbiter, the front buffer and the MSHRs above the minimums are
  // shared channels, so beside a saturating neighbour the rate is only held
  // below the stream's. Partitions 3 and 4 own the other clusters and every
  // slice is full, so each rekey lasts beyond its window.
  localparam int unsigned RateRounds = 2;
  localparam int unsigned RateWindow = 900;
  localparam int unsigned RateSettle = 300;
  localparam int unsigned RateShare = 2;
  localparam int unsigned RateStreams = 5;
  localparam int unsigned RateModes = 3;
  bit neighbour_busy;  // read by a forked loop, so a class member

  task f_rekey_install_rate();
    bit [41:0]   cursor = 42'h9e00_0000;
    bit [41:0]   neighbour[$];
    bit [41:0]   resident[$];
    longint      allocations[RateModes][$];
    int          weights[RateModes] = '{1, 1, 8};
    bit          busy[RateModes] = '{0, 1, 1};
    string       names[RateModes] = '{"idle neighbour", "saturating neighbour at equal weight",
                                      "saturating neighbour at weight 8 against 1"};
    longint      stalls[RateModes][2];
    int          low, high;
    real         expected;
    logic [31:0] value, count_before, count_after, qfull_before;
    logic [31:0] stall_start[2], stall_end[2];
    bit          ok;
    env.bring_up();
    for (int p = 1; p <= 4; p++) env.program_part(p, clusters(p - 1, 1));
    env.reg_write(RegRekeyShare, 32'(RateShare));
    lines_of_slice(0, int'(env.cfg.LinesPerCluster), cursor, neighbour);
    for (int s = 1; s < NumSlices; s++) lines_of_slice(s, int'(env.cfg.LinesPerCluster), cursor, resident);
    fill(neighbour, 2, 16);
    fill(resident, 1, 16);
    for (int p = 2; p <= 4; p++) begin
      resident.delete();
      for (int s = p == 2 ? 1 : 0; s < NumSlices; s++) begin
        lines_of_slice(s, int'(env.cfg.LinesPerCluster), cursor, resident);
      end
      fill(resident, p, 16);
    end
    env.mem[0].latency = 16;
    env.read_counter(2, CntRegStallQfull, qfull_before);
    foreach (stalls[mode]) stalls[mode] = '{0, 0};

    // partition 1 misses from ports 0 and 1, partition 2 hits from ports 2 and 3
    neighbour_busy = 0;
    background = 1;
    fork
      while (background) begin
        for (int port = 0; port < 2; port++) begin
          if (env.up[port].outstanding < 12) begin
            bit [41:0] line = env.line_in_slice(0, cursor);
            env.send(env.new_read(port, {line, 6'd0}, 1, 0, 6, BurstIncr, port));
          end
        end
        for (int port = 2; port < NumPorts; port++) begin
          if (neighbour_busy && env.up[port].outstanding < 24) begin
            env.send(env.new_read(port, {neighbour[$urandom_range(neighbour.size() - 1)], 6'd0}, 2,
                                  0, 6, BurstIncr, port));
          end
        end
        env.tick();
      end
    join_none
    env.tick(500);

    for (int r = 0; r < RateRounds * RateModes; r++) begin
      int     mode = r % RateModes;
      longint reads, start;
      neighbour_busy = busy[mode];
      env.reg_write(part_cfg_addr(1, PartWeight), 32'(weights[mode]));
      env.tick(200);
      start_rekey(env.random_key(), env.cfg.ReserveWays, ok);
      if (!ok) break;
      env.tick(RateSettle);
      env.reg_read(RegRekeyCount, count_before);
      env.read_counter(1, CntRegStallMshr, stall_start[0]);
      env.read_counter(1, CntRegStallRand, stall_start[1]);
      reads = env.mem[0].reads_seen;
      start = env.now;
      env.tick(RateWindow);
      allocations[mode].push_back((env.mem[0].reads_seen - reads) * longint'(RateWindow) / (env.now - start));
      env.read_counter(1, CntRegStallMshr, stall_end[0]);
      env.read_counter(1, CntRegStallRand, stall_end[1]);
      foreach (stall_end[k]) stalls[mode][k] += longint'(stall_end[k] - stall_start[k]);
      env.reg_read(RegRekeyCount, count_after);
      if (count_after != count_before) begin
        fail($sformatf("rekey %0d: a slice finished inside the window (REKEY_COUNT %0d to %0d)", r,
                       count_before, count_after));
        break;
      end
      wait_rekey(200_000);
      if (failure != "") break;
    end
    background = 0;
    env.wait_idle();

    // nothing lost, and both partitions saturated
    env.tick(QuiesceCycles);
    env.read_counter(1, CntRegStallRand, value);
    if (value == 0) fail("partition 1 never waited for its stream, so its rate is not the stream's");
    env.read_counter(2, CntRegStallQfull, value);
    if (value == qfull_before) fail("partition 2's queue was never full, so it did not saturate the slice");
    env.read_counter(2, CntRegMisses, value);
    if (value != 32'(4 * env.cfg.LinesPerCluster)) begin
      fail($sformatf("partition 2 MISSES %0d, only its %0d fills expected", value, 4 * env.cfg.LinesPerCluster));
    end
    env.check_request_counts();

    // One block more or less at each end of a window, and the two blocks a
    // stream holds
    expected = 4.0 * real'(RateShare) * real'(RateWindow) / (16.0 * real'(RateStreams));
    low = 4 * (int'($floor(expected / 4.0)) - 1) - 8;
    high = 4 * (int'($ceil(expected / 4.0)) + 1) + 8;
    for (int mode = 0; mode < RateModes; mode++) begin
      foreach (allocations[mode][i]) begin
        if ((allocations[mode][i] < low && !busy[mode]) || allocations[mode][i] > high) begin
          fail($sformatf("%s, window %0d: %0d allocations in %0d cycles, %.1f offered (%0d to %0d)",
                         names[mode], i, allocations[mode][i], RateWindow, expected, low, high));
        end
      end
    end
    figure = $sformatf("allocations of a partition missing at full rate per %0d cycles of a rekey: %s with the neighbour idle, %s with it saturating at equal weight, %s with it saturating at weight 8 against 1 (STALL_MSHR %0d, %0d, %0d and STALL_RAND %0d, %0d, %0d); %.1f offered by REKEY_SHARE %0d over %0d streams",
                       RateWindow, list_text(allocations[0]), list_text(allocations[1]),
                       list_text(allocations[2]), stalls[0][0], stalls[1][0], stalls[2][0],
                       stalls[0][1], stalls[1][1], stalls[2][1], expected, RateShare, RateStreams);
  endtask

  function string list_text(longint values[$]);
    string text = "";
    foreach (values[i]) text = {text, i == 0 ? "" : " ", $sformatf("%0d", values[i])};
    return text;
  endfunction

  // STALLED WRITES
  // Port 0 holds BREADY low and sends more write bursts than its write
  // tracker, B register and AW queue hold. It must take exactly RobEntries + 3
  // of them and no W beat of any other, send exactly the RobEntries + 1 that
  // hold a tracker entry or the B register on to the slices, and complete
  // every one once BREADY rises.
  task x_stalled_writes();
    bit [41:0]   cursor = 42'h9f00_0000;
    bit [41:0]   lines[$];
    bit [41:0]   written[$];
    cb_burst     sent[$];
    int          bound = int'(env.cfg.RobEntries) + 3;
    int          extra = 8;
    int          accepted;
    longint      refused, w_beats;
    logic [31:0] hits_before, misses_before, hits, misses;
    env.bring_up();
    env.program_part(5, clusters(0, 1));
    for (int s = 0; s < NumSlices; s++) lines_of_slice(s, 12, cursor, lines);
    fill(lines, 5);
    env.tick(QuiesceCycles);
    env.read_counter(5, CntRegHits, hits_before);
    env.read_counter(5, CntRegMisses, misses_before);

    env.up[0].bready_pct = 0;
    w_beats = env.up[0].w_beats;
    for (int i = 0; i < bound + extra; i++) begin
      bit [41:0] line = lines[i % lines.size()];
      cb_burst   b = env.new_write(0, {line, 6'd0}, 5, 0, 6, BurstIncr, i % 4, 0, i % 2);
      env.send(b);
      sent.push_back(b);
      written.push_back(line);
    end
    env.tick(1500);
    refused = env.up[0].aw_refused;
    env.tick(500);
    accepted = 0;
    foreach (env.up[0].writes_out[id]) accepted += env.up[0].writes_out[id].size();
    if (accepted != bound) begin
      fail($sformatf("stalled port 0 accepted %0d write bursts, exactly %0d expected", accepted, bound));
    end
    if (env.up[0].aw_refused - refused < 500) begin
      fail($sformatf("port 0 AW refused in %0d of 500 cycles with its tracker full",
                     env.up[0].aw_refused - refused));
    end
    if (env.up[0].w_beats - w_beats > bound) begin
      fail($sformatf("stalled port 0 took %0d W beats for %0d accepted bursts", env.up[0].w_beats - w_beats,
                     bound));
    end
    env.reg_read(part_cnt_addr(5, CntRegHits), hits);
    env.reg_read(part_cnt_addr(5, CntRegMisses), misses);
    if ((hits - hits_before) + (misses - misses_before) != env.cfg.RobEntries + 1) begin
      fail($sformatf("stalled port 0 sent %0d line requests, exactly %0d expected",
                     (hits - hits_before) + (misses - misses_before), env.cfg.RobEntries + 1));
    end

    // port 0 takes its responses again
    env.up[0].bready_pct = 100;
    env.wait_idle(20_000);
    foreach (sent[i]) begin
      if (!sent[i].done || sent[i].resp_seen != RespOkay) begin
        fail($sformatf("write %0d of the stalled port done %0d, response %0d", i, sent[i].done,
                       sent[i].resp_seen));
        break;
      end
    end
    env.read_back(lines, 5);
    env.check_request_counts();
    figure = $sformatf("stalled port 0 took %0d of %0d write bursts (bound RobEntries + 3 = %0d) and sent %0d line requests",
                       accepted, bound + extra, bound, (hits - hits_before) + (misses - misses_before));
  endtask

  // WRITE-SLOT RELEASE
  // Port 1 fills its write-data slots at slice 1 with write-arounds of
  // partition 2, which its one MSHR holds in the queue. In each round one
  // copy of every release word or of every routing part of the partition is
  // made uncorrectable, so each slot is released from the other copy or, for
  // a write refused by its first routing copy, at commit. The port must then
  // still have exactly WdataSlots slots there: with one slot free a write of
  // another partition passes the held ones, and with none it waits for them.
  localparam int unsigned SlotRounds = 8;
  localparam int unsigned IrqLost = 5;
  localparam int unsigned ProbeId = 64;
  localparam bit [63:0] SlotStrobes = 64'h0000_0000_00ff_ff00;

  task held_writes(int count, ref bit [41:0] cursor, output cb_burst holder, output cb_burst writes[$]);
    writes.delete();
    hold_partition(2, 1, 1, cursor, holder);
    for (int i = 0; i < count; i++) begin
      cb_burst b = env.new_write(1, {env.line_in_slice(1, cursor), 6'd0}, 2, 0, 6, BurstIncr, i);
      b.wstrb[0] = SlotStrobes;
      env.send(b);
      writes.push_back(b);
    end
    foreach (writes[i]) while (!writes[i].w_sent) env.tick();
    env.tick(40);
  endtask

  task x_slot_release();
    bit [41:0]   cursor = 42'ha000_0000;
    int          slots = int'(env.cfg.WdataSlots);
    int          lsbs[4] = '{2, 14, RoutingLsb, RoutingLsb + 20};
    int          stores[4] = '{StoreRelease, StoreRelease, StoreRouting, StoreRouting};
    string       names[4] = '{"first release copy", "second release copy", "first routing copy",
                              "second routing copy"};
    int          refused = 0;
    logic [31:0] uncorr_before, uncorr_after, irq;
    cb_burst     holder, probe;
    cb_burst     writes[$];
    bit          passed[2];
    env.bring_up();
    env.reg_write(RegIrqEnable, 32'h1 << IrqUncorr);

    for (int r = 0; r < SlotRounds; r++) begin
      int  kind = r % 4;
      bit  lost_routing = kind == 2;
      read_global(RegEccUncorrCount, uncorr_before);
      held_writes(slots, cursor, holder, writes);
      if (lost_routing) foreach (writes[i]) expect_uncorr[writes[i].lines[0]] = 1;
      inject_partition_rows(kind < 2 ? release_ram(1) : queue_ram(1), 2, lsbs[kind], 2);
      inject_settle();
      env.wait_done(holder, 4000);
      foreach (writes[i]) begin
        env.wait_done(writes[i]);
        if (writes[i].resp_seen != (lost_routing ? RespSlvErr : RespOkay)) begin
          fail($sformatf("round %0d, %s lost: write-around %0d answered %0d, %s expected", r, names[kind],
                         i, writes[i].resp_seen, lost_routing ? "SLVERR" : "OKAY"));
        end
        if (lost_routing && env.mem[1].line_writes.exists(writes[i].lines[0])) begin
          fail($sformatf("round %0d: write-around %0d refused for its routing part wrote memory", r, i));
        end
        if (!lost_routing && !env.mem[1].line_writes.exists(writes[i].lines[0])) begin
          fail($sformatf("round %0d, %s lost: write-around %0d not written to memory", r, names[kind], i));
        end
      end
      if (lost_routing) begin
        refused += writes.size();
        foreach (writes[i]) expect_uncorr.delete(writes[i].lines[0]);
      end
      expect_xbar_log(1, stores[kind], 32'h2 << 8, 32'h0000_0f00, $sformatf("round %0d, %s lost", r, names[kind]));
      read_global(RegEccUncorrCount, uncorr_after);
      if (uncorr_after - uncorr_before < 32'(slots)) begin
        fail($sformatf("round %0d, %s lost: ECC_UNCORR_COUNT rose by %0d for %0d damaged words", r,
                       names[kind], uncorr_after - uncorr_before, slots));
      end
      env.reg_read(RegIrqStatus, irq);
      if (irq[IrqLost]) fail($sformatf("round %0d, %s lost: IRQ_STATUS.LOST set with one copy readable", r,
                                       names[kind]));
      clear_log();
      if (failure != "") return;
    end

    // exactly WdataSlots slots left
    env.program_part(5, clusters(2, 1));
    for (int full = 0; full < 2; full++) begin
      held_writes(slots - 1 + full, cursor, holder, writes);
      probe = env.new_write(1, {env.line_in_slice(1, cursor), 6'd0}, 5, 0, 6, BurstIncr, ProbeId);
      probe.wstrb[0] = SlotStrobes;
      env.send(probe);
      while (!probe.done && !holder.done) env.tick();
      passed[full] = probe.done && !holder.done;
      env.wait_done(holder, 4000);
      foreach (writes[i]) env.wait_done(writes[i]);
      env.wait_done(probe);
    end
    if (!passed[0]) begin
      fail($sformatf("with %0d of port 1's write slots at slice 1 held, a write of another partition waited for them, so a slot was lost",
                     slots - 1));
    end
    if (passed[1]) begin
      fail($sformatf("with all %0d write slots held, a write of another partition passed them", slots));
    end
    env.reg_read(RegIrqStatus, irq);
    if (irq[IrqLost]) fail("IRQ_STATUS.LOST set after the slot check");
    env.check_request_counts();
    figure = $sformatf("%0d damaged release words and %0d damaged routing parts over %0d rounds, %0d writes refused SLVERR; a write of partition 5 passed %0d held writes and waited behind %0d",
                       SlotRounds / 2 * slots, SlotRounds / 2 * slots, SlotRounds, refused, slots - 1,
                       slots);
  endtask

  // STALLED PORT UNDER THE SAME TRAFFIC
  // Ports 1 to 3 play one script of four-line reads and writes of resident
  // groups twice, keeping up to 8 bursts outstanding each, first with port 0
  // idle and then with port 0 stalled, its reads and writes to the bound and
  // every request it sent answered in the cache. The rate of the two plays,
  // in completed line requests per cycle from the first burst to the last
  // response, must agree within 3 percent.
  localparam int unsigned ScriptBursts = 600;
  localparam int unsigned ScriptOutstanding = 8;

  typedef struct {
    bit [41:0] group;
    bit        write;
    int        id;
  } script_step_t;

  task play_script(script_step_t script[NumPorts][$], output real rate, output longint cycles);
    int     next[NumPorts];
    longint baseline = lines_returned(1);
    longint start = env.now;
    bit     more;
    foreach (next[port]) next[port] = 0;
    do begin
      more = 0;
      for (int port = 1; port < NumPorts; port++) begin
        if (next[port] < script[port].size() && env.up[port].outstanding < int'(ScriptOutstanding)) begin
          script_step_t step = script[port][next[port]];
          if (step.write) env.send(env.new_write(port, {step.group, 6'd0}, 0, 3, 6, BurstIncr, step.id));
          else env.send(env.new_read(port, {step.group, 6'd0}, 0, 3, 6, BurstIncr, step.id));
          next[port]++;
        end
        if (next[port] < script[port].size() || !env.up[port].idle()) more = 1;
      end
      env.tick();
      if (env.now - start > 200_000) begin
        fail("the script did not complete within 200000 cycles");
        return;
      end
    end while (more);
    cycles = env.now - start;
    rate = real'(lines_returned(1) - baseline) / real'(cycles);
  endtask

  task x_stalled_replay();
    bit [41:0]    cursor = 42'ha400_0000;
    bit [41:0]    groups[$];
    bit [41:0]    resident[$];
    script_step_t script[NumPorts][$];
    int           stalled_reads = int'(env.cfg.RobEntries) + 16;
    int           stalled_writes = int'(env.cfg.RobEntries) + 8;
    int           accepted_reads = 0, accepted_writes = 0;
    real          idle_rate, stalled_rate;
    longint       idle_cycles, stalled_cycles, port0_beats;
    env.bring_up();
    env.program_part(0, clusters(0, clusters_up_to(16)));
    resident_groups(cursor, groups, resident);
    fill(resident, 0, 16);
    for (int port = 1; port < NumPorts; port++) begin
      for (int i = 0; i < int'(ScriptBursts); i++) begin
        script_step_t step;
        step.group = groups[$urandom_range(groups.size() - 1)];
        step.write = $urandom_range(1);
        step.id = $urandom_range(3);
        script[port].push_back(step);
      end
    end

    // port 0 idle
    env.tick(QuiesceCycles);
    play_script(script, idle_rate, idle_cycles);
    if (failure != "") return;

    // port 0 stalled with its bounds reached
    env.up[0].rready_pct = 0;
    env.up[0].bready_pct = 0;
    for (int i = 0; i < stalled_reads; i++) begin
      env.send(env.new_read(0, {resident[$urandom_range(resident.size() - 1)], 6'd0}, 0, 0, 6,
                            BurstIncr, i % 4));
    end
    for (int i = 0; i < stalled_writes; i++) begin
      env.send(env.new_write(0, {resident[$urandom_range(resident.size() - 1)], 6'd0}, 0, 0, 6,
                             BurstIncr, i % 4));
    end
    env.tick(2000);
    foreach (env.up[0].reads_out[id]) accepted_reads += env.up[0].reads_out[id].size();
    foreach (env.up[0].writes_out[id]) accepted_writes += env.up[0].writes_out[id].size();
    if (accepted_reads > int'(env.cfg.RobEntries) + 4 || accepted_writes > int'(env.cfg.RobEntries) + 3) begin
      fail($sformatf("stalled port 0 accepted %0d reads and %0d writes, bounds %0d and %0d",
                     accepted_reads, accepted_writes, env.cfg.RobEntries + 4, env.cfg.RobEntries + 3));
    end
    port0_beats = env.up[0].r_beats;
    play_script(script, stalled_rate, stalled_cycles);
    if (failure != "") return;
    if (env.up[0].r_beats != port0_beats) fail("port 0 took R beats with RREADY low");

    // port 0 takes its responses again
    env.up[0].rready_pct = 100;
    env.up[0].bready_pct = 100;
    env.wait_idle();
    env.read_back(resident, 0);
    env.check_request_counts();
    figure = $sformatf("ports 1 to 3 played %0d bursts each: %.4f lines per cycle in %0d cycles with port 0 idle, %.4f in %0d cycles with port 0 stalled at %0d reads and %0d writes (bound 97%%)",
                       ScriptBursts, idle_rate, idle_cycles, stalled_rate, stalled_cycles, accepted_reads,
                       accepted_writes);
    if (stalled_rate < 0.97 * idle_rate) begin
      fail($sformatf("ports 1 to 3 fell to %.4f lines per cycle with port 0 stalled, %.4f with it idle",
                     stalled_rate, idle_rate));
    end
  endtask

  virtual task run(string name);
    case (name)
      "f_sae_key_switch": f_sae_key_switch();
      "f_pop_stop_latency": f_pop_stop_latency();
      "f_queue_buffer": f_queue_buffer();
      "f_rekey_install_rate": f_rekey_install_rate();
      "x_stalled_writes": x_stalled_writes();
      "x_slot_release": x_slot_release();
      "x_stalled_replay": x_stalled_replay();
      default: super.run(name);
    endcase
  endtask
endclass
