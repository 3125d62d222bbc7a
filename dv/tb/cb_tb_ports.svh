// PORT TIMING AND QUOTAS
class cb_port_tests extends cb_rate_tests;
  localparam longint BuiltHitLatency = 27;
  // Allocations are paced by the partition's random draws, so memory holds each
  // read long enough for a quota of 56 to fill before the first fill returns.
  localparam int unsigned QuotaLatency = 600;
  localparam int unsigned CounterLag = 3;      // events a counter read may miss, in cycles

  int  line_owner[bit [41:0]];
  int  mshr_peak[NumParts];
  int  watched_slice;
  bit  watching;

  function new(cb_env env);
    super.new(env);
  endfunction

  // MSHR IDS AT THE MEMORY PORT
  // Every memory transaction of an MSHR carries its ID, and the MSHR is held
  // until after its last response, so the distinct MSHR IDs a partition has
  // outstanding at a memory port never exceed the MSHRs it holds.
  function void note_mshr(cb_mem_txn t, ref bit seen[bit [6:0]], ref int held[NumParts]);
    if (t == null || !t.have_addr || t.id >= MemIdWbBase) return;
    if (!line_owner.exists(t.line) || seen.exists(t.id)) return;
    seen[t.id] = 1;
    held[line_owner[t.line]]++;
  endfunction

  function void count_mshrs(int slice, ref int held[NumParts]);
    bit seen[bit [6:0]];
    foreach (held[p]) held[p] = 0;
    foreach (env.mem[slice].reads[i]) note_mshr(env.mem[slice].reads[i], seen, held);
    note_mshr(env.mem[slice].r_cur, seen, held);
    foreach (env.mem[slice].writes[i]) note_mshr(env.mem[slice].writes[i], seen, held);
  endfunction

  task watch_mshrs(int slice);
    foreach (mshr_peak[p]) mshr_peak[p] = 0;
    watched_slice = slice;
    watching = 1;
    fork
      begin
        int held[NumParts];
        while (watching) begin
          @(negedge env.sys.clk);
          count_mshrs(watched_slice, held);
          foreach (held[p]) if (held[p] > mshr_peak[p]) mshr_peak[p] = held[p];
        end
      end
    join_none
  endtask

  // Misses of one partition to fresh lines of one slice
  task quota_traffic(int slice, int pid, int ports[$], int count, int write_pct, int per_port);
    bit [41:0] cursor = 42'h600_0000 + (42'(pid) << 24);
    int        sent = 0;
    while (sent < count) begin
      foreach (ports[i]) begin
        int port = ports[i];
        if (sent < count && env.up[port].outstanding < per_port) begin
          bit [41:0] line = env.line_in_slice(slice, cursor);
          line_owner[line] = pid;
          if ($urandom_range(99) < write_pct) begin
            env.send(env.new_write(port, {line, 6'd0}, pid, 0, 6, BurstIncr, sent % 8));
          end else begin
            env.send(env.new_read(port, {line, 6'd0}, pid, 0, 6, BurstIncr, sent % 8));
          end
          sent++;
        end
      end
      env.tick();
    end
  endtask

  task expect_peak(int slice, int pid, int expected, string rule);
    if (mshr_peak[pid] > expected) begin
      fail($sformatf("slice %0d: partition %0d held %0d MSHRs at the memory port, %s allows %0d", slice, pid,
                     mshr_peak[pid], rule, expected));
    end else if (mshr_peak[pid] < expected) begin
      fail($sformatf("slice %0d: partition %0d reached only %0d MSHRs at the memory port, %s allows %0d, so the stimulus missed the limit",
                     slice, pid, mshr_peak[pid], rule, expected));
    end
  endtask

  task m_mshr_quota();
    int mshrs = int'(env.cfg.NumMshr);
    int reserved = full_size() ? 8 : 2;
    int pool_limit = mshrs - reserved;
    int low_ports[$] = '{0, 1};
    int high_ports[$] = '{2, 3};
    int flood_ports[$] = '{0, 1, 2};
    int late_ports[$] = '{3};
    int phase_one[NumParts];

    env.bring_up();
    env.program_part(3, clusters(0, 1), 1, 0, 3);
    env.program_part(4, clusters(1, 1), 1, 0, 4);
    env.program_part(6, clusters(2, 1), 1, reserved);
    env.program_part(7, clusters(3, 1));

    // MSHR_MAX of two partitions in one slice
    env.mem[1].latency = QuotaLatency;
    watch_mshrs(1);
    fork
      quota_traffic(1, 3, low_ports, 15, 0, 8);
      quota_traffic(1, 4, high_ports, 20, 50, 8);
    join
    env.wait_idle();
    watching = 0;
    env.tick(2);
    env.mem[1].latency = MemLatency;
    expect_peak(1, 3, 3, "MSHR_MAX");
    expect_peak(1, 4, 4, "MSHR_MAX");
    phase_one = mshr_peak;

    // MSHR_MIN of an idle partition held back from a flood, then taken
    env.mem[2].latency = QuotaLatency;
    watch_mshrs(2);
    fork
      quota_traffic(2, 7, flood_ports, 3 * pool_limit, 0, 24);
      begin
        env.tick(600);
        quota_traffic(2, 6, late_ports, reserved, 0, reserved);
      end
    join
    env.wait_idle();
    watching = 0;
    env.tick(2);
    env.mem[2].latency = MemLatency;
    expect_peak(2, 7, pool_limit, "the MSHR_MIN of partition 6");
    expect_peak(2, 6, reserved, "its MSHR_MIN");

    figure = $sformatf("MSHRs held at the memory port: partitions 3 and 4 %0d and %0d (MSHR_MAX 3 and 4), partition 7 %0d beside an MSHR_MIN of %0d (limit %0d), partition 6 %0d",
                       phase_one[3], phase_one[4], mshr_peak[7], reserved, pool_limit, mshr_peak[6]);
  endtask

  // HIT LATENCY OF EVERY PORT AND SLICE
  task m_hit_latency_pairs();
    bit [41:0] cursor = 42'h700_0000;
    bit [41:0] lines[$];
    longint    latency[NumPorts][NumSlices];
    longint    least = -1;
    longint    most = 0;
    longint    reads_before = 0;
    env.bring_up();
    env.program_part(0, clusters(0, clusters_up_to(8)));
    for (int s = 0; s < NumSlices; s++) lines_of_slice(s, 1, cursor, lines);
    fill(lines, 0, 1);
    env.tick(QuiesceCycles);
    foreach (env.mem[s]) reads_before += env.mem[s].reads_seen;

    foreach (latency[p, s]) begin
      cb_burst b = env.new_read(p, {lines[s], 6'd0}, 0, 0, 6, BurstIncr, p);
      env.run(b);
      latency[p][s] = b.t_first - b.t_accept;
      if (least < 0 || latency[p][s] < least) least = latency[p][s];
      if (latency[p][s] > most) most = latency[p][s];
      if (latency[p][s] != BuiltHitLatency) begin
        fail($sformatf("port %0d to slice %0d: hit latency %0d cycles, %0d expected", p, s, latency[p][s],
                       BuiltHitLatency));
      end
      env.tick(40);
    end

    foreach (env.mem[s]) reads_before -= env.mem[s].reads_seen;
    if (reads_before != 0) fail($sformatf("%0d of the hits read memory", -reads_before));
    figure = $sformatf("hit latency %0d to %0d cycles over every port and slice (%0d expected)", least, most,
                       BuiltHitLatency);
  endtask

  // COUNTER VISIBILITY
  // The caller is at a falling edge. The op queued there is taken at the
  // next edge as its setup phase, so its access phase is two cycles later.
  task read_at(logic [11:0] addr, longint access, output logic [31:0] value, output bit placed);
    cb_apb_op op = new();
    while (env.now < access - 2) @(negedge env.sys.clk);
    placed = env.now == access - 2 && env.apb.cur == null && env.apb.queue.size() == 0;
    if (!placed) begin
      fail($sformatf("APB read of 0x%03h could not be placed at cycle %0d", addr, access));
      return;
    end
    op.write = 0;
    op.addr = addr;
    op.strb = 4'h0;
    env.apb.queue.push_back(op);
    while (!op.done && env.now <= access) @(negedge env.sys.clk);
    if (!op.done) begin
      fail($sformatf("APB read of 0x%03h not completed in its access phase at cycle %0d", addr, access));
      while (!op.done) env.tick();
    end
    value = op.rdata;
  endtask

  // One event per probe, found at the port where it shows. Its counter is
  // read with the access phase a given number of cycles after that cycle.
  localparam int unsigned LagMemErr = 0;
  localparam int unsigned LagMiss = 1;
  localparam int unsigned LagHit = 2;

  task lag_probe(int kind, int slice, int offset, ref bit [41:0] cursor, input bit [41:0] resident,
                 input bit from_accept, output longint added);
    logic [11:0] addr;
    logic [31:0] old_value, new_value;
    longint      event_cycle = -1;
    bit          placed;
    cb_burst     b;
    case (kind)
      LagMemErr: addr = RegMemErrCount;
      LagMiss: addr = part_cnt_addr(5, CntRegMisses);
      default: addr = part_cnt_addr(1, CntRegHits);
    endcase
    env.tick(QuiesceCycles);
    env.reg_read(addr, old_value);

    case (kind)
      LagMemErr: begin
        longint errors = env.mem[slice].errors_sent;
        env.mem[slice].err_permille = 1000;
        b = env.new_read(0, {env.line_in_slice(slice, cursor), 6'd0}, 5);
        env.send(b);
        do begin
          @(negedge env.sys.clk);
          if (env.mem[slice].errors_sent != errors) event_cycle = env.now;
        end while (event_cycle < 0 && !b.done);
        env.mem[slice].err_permille = 0;
      end
      LagMiss: begin
        bit [41:0] line = env.line_in_slice(slice, cursor);
        b = env.new_read(0, {line, 6'd0}, 5);
        env.send(b);
        do begin
          @(negedge env.sys.clk);
          if (from_accept && b.t_accept > 0) event_cycle = b.t_accept;
          foreach (env.mem[slice].reads[i]) begin
            if (!from_accept && env.mem[slice].reads[i].line == line) event_cycle = env.mem[slice].reads[i].t_accept;
          end
        end while (event_cycle < 0 && !b.done);
      end
      default: begin
        b = env.new_read(0, {resident, 6'd0}, 1);
        env.send(b);
        do begin
          @(negedge env.sys.clk);
          if (from_accept && b.t_accept > 0) event_cycle = b.t_accept;
          else if (!from_accept && b.beats_seen > 0) event_cycle = b.t_first;
        end while (event_cycle < 0 && !b.done);
      end
    endcase

    added = -1;
    if (event_cycle < 0) begin
      fail($sformatf("probe %0d in slice %0d: its event was not seen at the ports", kind, slice));
    end else begin
      read_at(addr, event_cycle + offset, new_value, placed);
      if (placed) added = longint'(new_value - old_value);
    end
    env.wait_done(b);
  endtask

  task m_counter_lag();
    string       names[3] = '{"MEM_ERR_COUNT", "MISSES", "HITS"};
    int          first_offset[3] = '{2, 3, 3};
    int          earliest[3];
    int          from_accept[2];
    bit [41:0]   cursor = 42'h780_0000;
    bit [41:0]   resident[NumSlices];
    env.bring_up();
    env.program_part(1, clusters(0, 1));
    foreach (resident[s]) begin
      resident[s] = env.line_in_slice(s, cursor);
      env.run(env.new_read(0, {resident[s], 6'd0}, 1));
    end

    // The event of a hit or a miss is its commit, which comes before the
    // memory read of a miss and the first R beat of a hit, so those give a
    // late bound on the event cycle.
    foreach (names[kind]) begin
      earliest[kind] = 0;
      for (int slice = 0; slice < NumSlices; slice++) begin
        int seen_from = -1;
        for (int offset = first_offset[kind]; offset <= CounterLag + 1; offset++) begin
          longint added;
          lag_probe(kind, slice, offset, cursor, resident[slice], 0, added);
          if (added == 1 && seen_from < 0) seen_from = offset;
          if (added > 1) begin
            fail($sformatf("%s rose by %0d for one event in slice %0d", names[kind], added, slice));
          end
          if (offset == CounterLag + 1 && added == 0) begin
            fail($sformatf("%s missed an event of slice %0d in a read whose access phase came %0d cycles after it",
                           names[kind], slice, offset));
          end
        end
        if (seen_from < 0) seen_from = CounterLag + 2;
        if (seen_from > earliest[kind]) earliest[kind] = seen_from;
      end
    end

    // Where a hit and a miss of slice 0 show, counted from the AR acceptance
    foreach (from_accept[kind]) begin
      longint added = 0;
      from_accept[kind] = 3;
      while (added != 1 && from_accept[kind] < BuiltHitLatency + CounterLag + 1) begin
        lag_probe(kind + 1, 0, from_accept[kind], cursor, resident[0], 1, added);
        if (added != 1) from_accept[kind]++;
      end
    end

    figure = $sformatf("events shown by reads whose access phase came %0d (MEM_ERR_COUNT after the error beat), %0d (MISSES after the memory read) and %0d (HITS after the first R beat) cycles later, at most %0d allowed; a miss and a hit shown %0d and %0d cycles after AR acceptance",
                       earliest[LagMemErr], earliest[LagMiss], earliest[LagHit], CounterLag + 1,
                       from_accept[0], from_accept[1]);
  endtask

  // DISPATCH
  virtual task run(string name);
    case (name)
      "m_mshr_quota": m_mshr_quota();
      "m_hit_latency_pairs": m_hit_latency_pairs();
      "m_counter_lag": m_counter_lag();
      default: super.run(name);
    endcase
  endtask
endclass
