// RANDOM-STREAM RATES
class cb_rate_tests extends cb_fault_tests;
  localparam int unsigned WorkingLines = 96;  // per partition, a quarter in each slice
  localparam int unsigned StreamOutstanding = 72;
  localparam int unsigned StreamIds = 16;
  localparam int unsigned WarmCycles = 1000;

  bit [41:0] working[NumPorts][$];
  longint    stream_sent[NumPorts];

  function new(cb_env env);
    super.new(env);
  endfunction

  // Partition p owns its own clusters and is read only through port p. Each
  // slice holds 24 of its lines, which fits the reduced configuration's 32
  // lines of one cluster in a slice, so nothing is evicted at either size.
  task working_sets();
    int        per_part = clusters_up_to(4 * NumPorts) / NumPorts;
    bit [41:0] cursor = 42'h500_0000;
    env.bring_up();
    foreach (working[p]) begin
      env.program_part(p, clusters(p * per_part, per_part));
      for (int s = 0; s < NumSlices; s++) lines_of_slice(s, WorkingLines / NumSlices, cursor, working[p]);
    end
  endtask

  // Residency after the fill
  task check_resident(output logic [31:0] hits[NumPorts], output logic [31:0] misses[NumPorts]);
    logic [31:0] occupancy;
    env.tick(QuiesceCycles);
    foreach (working[p]) begin
      env.read_counter(p, CntRegOcc, occupancy);
      env.read_counter(p, CntRegHits, hits[p]);
      env.read_counter(p, CntRegMisses, misses[p]);
      if (occupancy != WorkingLines) begin
        fail($sformatf("partition %0d holds %0d lines after the fill, %0d expected", p, occupancy, WorkingLines));
      end
    end
  endtask

  // Single-line reads at random among the port's own lines
  task start_stream();
    foreach (env.up[p]) begin
      env.up[p].check_data = 1;
      env.up[p].rready_pct = 100;
      stream_sent[p] = 0;
    end
    background = 1;
    fork
      begin
        while (background) begin
          foreach (env.up[p]) begin
            if (env.up[p].outstanding < StreamOutstanding) begin
              bit [41:0] line = working[p][$urandom_range(working[p].size() - 1)];
              env.send(env.new_read(p, {line, 6'd0}, p, 0, 6, BurstIncr, $urandom_range(StreamIds - 1)));
              stream_sent[p]++;
            end
          end
          env.tick();
        end
      end
    join_none
  endtask

  function void beats_by_slice(output longint beats[NumSlices]);
    foreach (beats[s]) begin
      beats[s] = 0;
      foreach (env.up[p]) beats[s] += env.up[p].slice_beats[s];
    end
  endfunction

  function longint memory_reads();
    longint sum = 0;
    foreach (env.mem[s]) sum += env.mem[s].reads_seen;
    return sum;
  endfunction

  task random_stream(int window, bit rekey, output real rates[NumSlices], output real worst);
    logic [31:0] hits[NumPorts], misses[NumPorts], value;
    longint      start_beats[NumSlices], end_beats[NumSlices];
    longint      reads_before, start;
    longint      held[NumPorts];

    working_sets();
    foreach (working[p]) fill(working[p], p, 16);
    check_resident(hits, misses);
    reads_before = memory_reads();

    start_stream();
    env.tick(WarmCycles);
    if (rekey) begin
      env.write_key(RegKeyNext, env.random_key());
      env.reg_write(RegCtrl, {20'd0, 4'(env.cfg.ReserveWays), 8'h01});
    end

    // Measurement window
    beats_by_slice(start_beats);
    foreach (held[p]) held[p] = env.up[p].ar_refused;
    start = env.now;
    env.tick(window);
    beats_by_slice(end_beats);
    foreach (held[p]) held[p] = env.up[p].ar_refused - held[p];
    $display("INFO: AR held by the port in %0d, %0d, %0d and %0d of %0d cycles", held[0], held[1], held[2],
             held[3], window);
    worst = 1.0;
    foreach (rates[s]) begin
      rates[s] = real'(end_beats[s] - start_beats[s]) / real'(env.now - start);
      if (rates[s] < worst) worst = rates[s];
    end
    if (rekey) begin
      env.reg_read(RegStatus, value);
      if (!value[StatusRekeyBusy]) fail("the rekey ended inside the measurement window");
    end
    background = 0;
    env.wait_idle();

    // Every lookup hit
    if (memory_reads() != reads_before) fail($sformatf("%0d lookups of the resident lines missed", memory_reads() - reads_before));

    // The counters are exact only with no rekey running, and a full-size rekey
    // outlasts the test, so the rekey stream relies on the memory ports alone
    if (rekey) return;
    env.tick(QuiesceCycles);
    foreach (working[p]) begin
      env.read_counter(p, CntRegMisses, value);
      if (value != misses[p]) fail($sformatf("partition %0d: MISSES rose by %0d in an all-hit stream", p, value - misses[p]));
      env.read_counter(p, CntRegHits, value);
      if (longint'(value - hits[p]) != stream_sent[p]) begin
        fail($sformatf("partition %0d: HITS rose by %0d for %0d reads", p, value - hits[p], stream_sent[p]));
      end
    end
  endtask

  function string rate_line(real rates[NumSlices], real worst);
    return $sformatf("%.3f %.3f %.3f %.3f lookups per cycle per slice, slowest %.3f", rates[0], rates[1], rates[2],
                     rates[3], worst);
  endfunction

  task m_all_hit_random();
    real rates[NumSlices], worst;
    random_stream(2000, 0, rates, worst);
    figure = $sformatf("all-hit four-port random single-line stream: %s (target 0.9)", rate_line(rates, worst));
    if (target_applies() && worst < 0.9) begin
      fail($sformatf("all-hit random stream %.3f lookups per cycle in the slowest slice, target 0.9", worst));
    end
  endtask

  // A reduced slice is rekeyed in about 1,500 cycles, so its window is shorter
  task m_all_hit_random_rekey();
    real rates[NumSlices], worst;
    random_stream(full_size() ? 2000 : 1000, 1, rates, worst);
    figure = $sformatf("all-hit four-port random single-line stream during a rekey: %s (target 0.75)",
                       rate_line(rates, worst));
    if (target_applies() && worst < 0.75) begin
      fail($sformatf("all-hit random stream during a rekey %.3f lookups per cycle in the slowest slice, target 0.75",
                     worst));
    end
  endtask

  // DISPATCH
  virtual task run(string name);
    case (name)
      "m_all_hit_random": m_all_hit_random();
      "m_all_hit_random_rekey": m_all_hit_random_rekey();
      default: super.run(name);
    endcase
  endtask
endclass
