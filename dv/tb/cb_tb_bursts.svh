// BURST SPLIT
class cb_burst_tests extends cb_review_tests;
  localparam int unsigned CachedPid = 4;
  localparam int unsigned AroundPid = 9;  // owns no cluster, so every miss goes to memory
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned StallCycles = 400;
  localparam int unsigned BatchLines = 96;  // well inside the cached partition's lines

  typedef struct {
    bit [47:0] addr;
    int        len;
    int        size;
    bit [1:0]  burst;
    int        pid;
  } shape_t;

  longint    requests_expected[NumParts];
  bit [35:0] page_cursor;
  bit [3:0]  line_owner[bit [41:0]];  // partition of every line a burst touched
  cb_burst   refused_reads[$];
  shape_t    shapes[$];
  int        window = 8;  // bursts outstanding per port
  cb_burst   read_order[NumPorts][256][$];  // reads of each port and ID in issue order
  cb_burst   last_read[NumPorts];
  int        last_beat[NumPorts];
  int        id_switches;  // R beats of another ID between two reads' beats

  function new(cb_env env);
    super.new(env);
  endfunction

  // SETUP
  task burst_setup(bit [35:0] first_page);
    env.bring_up();
    env.program_part(CachedPid, clusters(0, clusters_up_to(2)));
    page_cursor = first_page;
    foreach (requests_expected[p]) requests_expected[p] = 0;
    pick_backpressure();
    fork
      watch_interleave();
    join_none
  endtask

  function void pick_backpressure();
    foreach (env.up[i]) begin
      env.up[i].rready_pct = $urandom_range(100, 30);
      env.up[i].bready_pct = $urandom_range(100, 30);
      env.up[i].avalid_pct = $urandom_range(100, 60);
      env.up[i].wvalid_pct = $urandom_range(100, 60);
    end
  endfunction

  // R INTERLEAVING
  // Another ID's beat may come only where the previous read's next beat
  // starts a new line request. The monitor runs at the clock edge, after the
  // BFM has taken the beat, so the burst's count already includes it.
  task watch_interleave();
    forever begin
      env.tick();
      foreach (env.up[p]) begin
        bit [7:0] id = env.up[p].rsp.r.id;
        if (env.up[p].rsp.r_valid && env.up[p].req.r_ready && read_order[p][id].size() > 0) begin
          cb_burst b = read_order[p][id][0];
          cb_burst previous = last_read[p];
          int      n = last_beat[p];
          if (previous != null && previous != b && !previous.done) id_switches++;
          if (previous != null && previous != b && !previous.done && !previous.refused() &&
              previous.beat_addr[n+1][47:6] == previous.beat_addr[n][47:6]) begin
            fail($sformatf("port %0d: ID 0x%02h beat inside line 0x%011h of beats %0d and %0d: %s",
                           p, id, previous.beat_addr[n][47:6], n, n + 1, previous.describe()));
          end
          last_read[p] = b;
          last_beat[p] = b.beats_seen - 1;
          if (b.done) void'(read_order[p][id].pop_front());
        end
      end
    end
  endtask

  function bit [47:0] new_page(int count = 1);
    bit [47:0] base = {page_cursor, 12'd0};
    page_cursor += 36'(count);
    return base;
  endfunction

  // MODEL LINE REQUESTS
  // Beats in one line form one request, and a write request with no strobe
  // in its lanes is not sent. The testbench's own beat addresses and lanes
  // must agree with the model's.
  function int model_requests(cb_burst b);
    int        requests = 0;
    bit [41:0] line = '0;
    bit [63:0] mask = '0;
    bit        refused = cbm_burst_refused(longint'(b.addr), int'(b.len), int'(b.size),
                                           int'(b.burst)) != 0;
    if (refused != b.refused()) begin
      fail($sformatf("testbench refusal %0d differs from the model's: %s", b.refused(),
                     b.describe()));
    end
    if (refused) return 0;

    for (int n = 0; n <= int'(b.len); n++) begin
      bit [47:0] addr = 48'(cbm_beat_addr(longint'(b.addr), int'(b.len), int'(b.size),
                                          int'(b.burst), n));
      bit [63:0] lanes = 64'(cbm_beat_lanes(longint'(b.addr), int'(b.len), int'(b.size),
                                            int'(b.burst), n));
      if (addr != b.beat_addr[n] || lanes != b.beat_lanes[n]) begin
        fail($sformatf("beat %0d at 0x%012h lanes %h, model 0x%012h lanes %h: %s", n,
                       b.beat_addr[n], b.beat_lanes[n], addr, lanes, b.describe()));
      end
      if (n > 0 && addr[47:6] != line) begin
        if (!b.write || mask != 0) requests++;
        mask = '0;
      end
      line = addr[47:6];
      if (!b.write) mask = '1;
      else mask |= lanes & (b.stray_strobes ? b.wstrb_bus[n] : b.wstrb[n]);
    end
    if (!b.write || mask != 0) requests++;
    return requests;
  endfunction

  // ISSUE AND CHECK
  task issue(cb_burst b);
    while (env.up[b.port].outstanding >= window) env.tick();
    env.send(b);
    if (!b.write) read_order[b.port][b.id].push_back(b);
    requests_expected[b.pid] += model_requests(b);
    foreach (b.lines[i]) begin
      if (!b.refused() || !line_owner.exists(b.lines[i])) line_owner[b.lines[i]] = b.pid;
    end
    if (b.refused() && !b.write) refused_reads.push_back(b);
  endtask

  // Strobes of one write: all set, random, sparse, or with whole beats empty
  function void pick_strobes(cb_burst b);
    int style = $urandom_range(3);
    foreach (b.wstrb[n]) begin
      case (style)
        0: b.wstrb[n] = '1;
        1: b.wstrb[n] = {$urandom(), $urandom()};
        2: b.wstrb[n] = {$urandom(), $urandom()} & {$urandom(), $urandom()};
        default: b.wstrb[n] = $urandom_range(2) == 0 ? '0 : {$urandom(), $urandom()};
      endcase
    end
    b.stray_strobes = $urandom_range(1);
  endfunction

  function cb_burst shape_burst(shape_t s, bit write, int port, int id);
    cb_burst b;
    if (write) begin
      b = env.new_write(port, s.addr, s.pid, s.len, s.size, s.burst, id);
      pick_strobes(b);
    end else begin
      b = env.new_read(port, s.addr, s.pid, s.len, s.size, s.burst, id);
    end
    return b;
  endfunction

  function void add_shape(bit [47:0] addr, int beats, int size, bit [1:0] burst);
    shape_t s;
    s.addr = addr;
    s.len = beats - 1;
    s.size = size;
    s.burst = burst;
    s.pid = shapes.size() % 2 ? AroundPid : CachedPid;
    shapes.push_back(s);
  endfunction

  // Each shape is read, written and read again, a batch at a time. The
  // first read installs the cached partition's lines, so its writes hit, and
  // the last read checks each narrow lane against the acknowledged write.
  task run_batch(int first, int last);
    for (int pass = 0; pass < 3; pass++) begin
      for (int i = first; i < last; i++) begin
        issue(shape_burst(shapes[i], pass == 1, (i + pass) % NumPorts, (i / NumPorts) % 4));
      end
      env.wait_idle();
    end
  endtask

  task run_shapes();
    int first = 0;
    int lines = 0;
    foreach (shapes[i]) begin
      lines += ((shapes[i].len + 1) << shapes[i].size) / LineBytes + 1;
      if (lines >= BatchLines || i == shapes.size() - 1) begin
        run_batch(first, i + 1);
        first = i + 1;
        lines = 0;
      end
    end
    $display("INFO: %0d shapes read, written and read again", shapes.size());
    burst_checks();
  endtask

  // Touched lines are read back whole, in runs of up to 16 lines that stay
  // inside one 4 KiB page
  task read_back_lines();
    bit [41:0] lines[$];
    int        runs = 0;
    foreach (line_owner[line]) lines.push_back(line);
    for (int i = 0; i < lines.size();) begin
      int count = 1;
      while (i + count < lines.size() && count < 16 && lines[i+count] == lines[i] + 42'(count) &&
             lines[i+count][5:0] != 0 && line_owner[lines[i+count]] == line_owner[lines[i]]) begin
        count++;
      end
      issue(env.new_read(runs % NumPorts, {lines[i], 6'd0}, line_owner[lines[i]], count - 1, 6,
                         BurstIncr, runs % 4));
      runs++;
      i += count;
    end
    env.wait_idle();
  endtask

  // Refused reads carry zero data, every touched line reads as the model
  // holds it, and HITS + MISSES of each partition equal the model's line
  // requests
  task burst_checks();
    logic [31:0] hits, misses;
    env.wait_idle();
    $display("INFO: %0d refused reads checked for zero data, %0d R ID switches inside a burst",
             refused_reads.size(), id_switches);
    foreach (refused_reads[i]) begin
      foreach (refused_reads[i].rdata[n]) begin
        if (refused_reads[i].rdata[n] != '0) begin
          fail($sformatf("refused read beat %0d carries data: %s", n, refused_reads[i].describe()));
          break;
        end
      end
    end
    read_back_lines();
    env.tick(QuiesceCycles);
    foreach (requests_expected[p]) begin
      if (requests_expected[p] == 0) continue;
      env.read_counter(p, CntRegHits, hits);
      env.read_counter(p, CntRegMisses, misses);
      $display("INFO: partition %0d: HITS %0d + MISSES %0d, model %0d line requests", p, hits,
               misses, requests_expected[p]);
      if (longint'(hits) + longint'(misses) != requests_expected[p]) begin
        fail($sformatf("partition %0d: HITS %0d + MISSES %0d, model %0d line requests", p, hits,
                       misses, requests_expected[p]));
      end
    end
  endtask

  // INCR
  // Starts at every offset class of a line: its first byte, the second and
  // last beat slots, the middle, and unaligned bytes. Lengths end inside the
  // first line, exactly at its end, one beat past it, exactly at a later line
  // end, and up to 256 beats, kept inside the start's 4 KiB page.
  task b_incr_split(int size_lo, int size_hi);
    burst_setup(36'h0100_0000);
    for (int size = size_lo; size <= size_hi; size++) begin
      int bytes = 1 << size;
      int per_line = LineBytes / bytes;
      bit used[int];
      int offsets[$] = '{0, bytes % LineBytes, 32 & ~(bytes - 1), LineBytes - bytes};
      if (bytes > 1) offsets = {offsets, 1, 33, LineBytes - bytes + 1, LineBytes - 1};
      foreach (offsets[k]) begin
        int offset = offsets[k];
        int aligned = offset & ~(bytes - 1);
        int to_end = (LineBytes - aligned) / bytes;
        int most = (PageBytes - aligned) / bytes;
        int lengths[$] = '{1, 2, to_end, to_end + 1, to_end + 2 * per_line,
                           $urandom_range(255, 3), 256};
        bit length_used[int];
        if (used.exists(offset)) continue;
        used[offset] = 1;
        foreach (lengths[j]) begin
          int beats = lengths[j] > most ? most : lengths[j];
          int end_byte = aligned + beats * bytes;
          int line_index;
          if (length_used.exists(beats)) continue;
          length_used[beats] = 1;
          line_index = $urandom_range((PageBytes - end_byte) / LineBytes);
          add_shape(new_page() + 48'(line_index * LineBytes + offset), beats, size, BurstIncr);
        end
      end
    end
    run_shapes();
  endtask

  // WRAP
  // Every legal length and size from every start beat. Windows below a line
  // sit anywhere in their line, so they run from 2 bytes to 1 KiB.
  task b_wrap_split();
    burst_setup(36'h0200_0000);
    for (int size = 0; size <= 6; size++) begin
      for (int shift = 1; shift <= 4; shift++) begin
        int beats = 1 << shift;
        int bytes = 1 << size;
        int span = beats * bytes;
        for (int start = 0; start < beats; start++) begin
          bit [47:0] base = new_page() + 48'(span * $urandom_range(PageBytes / span - 1));
          add_shape(base + 48'(start * bytes), beats, size, BurstWrap);
        end
      end
    end
    run_shapes();
  endtask

  // FIXED
  // Several lengths and every size, from aligned, unaligned and line-end
  // starts. Repeated beats to one address leave the last beat's bytes.
  task b_fixed_split();
    int lengths[$] = '{1, 2, 3, 4, 8, 16};
    burst_setup(36'h0300_0000);
    for (int size = 0; size <= 6; size++) begin
      int bytes = 1 << size;
      int offsets[$] = '{bytes * $urandom_range(LineBytes / bytes - 1), LineBytes - bytes};
      if (bytes > 1) offsets = {offsets, $urandom_range(LineBytes - 1) | 1, LineBytes - 1};
      foreach (offsets[k]) begin
        foreach (lengths[j]) begin
          add_shape(new_page() + 48'($urandom_range(63) * LineBytes + offsets[k]), lengths[j],
                    size, BurstFixed);
        end
      end
      add_shape(new_page() + 48'(offsets[0]), 256, size, BurstFixed);
    end
    run_shapes();
  endtask

  // ILLEGAL BURSTS
  // One refused burst of each kind between good bursts with its ID, on
  // fresh pages, so a refused write that reached the cache shows in the
  // read-back
  function cb_burst refused_burst(bit write, int port, int id, int kind);
    cb_burst   b;
    bit [47:0] page = new_page(2);
    int        size = $urandom_range(6);
    int        len;
    bit [1:0]  burst;
    int        bad_lengths[$] = '{0, 2, 4, 5, 6, 8, 11, 14, 16, 31, 255};
    bit [47:0] addr = page + 48'($urandom_range(PageBytes - 1));
    case (kind)
      0: begin
        burst = BurstReserved;
        len = $urandom_range(15);
      end
      1: begin
        size = 7;
        burst = 2'($urandom_range(2));
        len = burst == BurstWrap ? 3 : $urandom_range(7);
        addr &= ~48'(127);
      end
      2: begin
        burst = BurstWrap;
        len = bad_lengths[$urandom_range(bad_lengths.size() - 1)];
        addr &= ~48'((1 << size) - 1);
      end
      default: begin
        if (size == 0) size = 1 + $urandom_range(5);
        burst = BurstWrap;
        len = (2 << $urandom_range(3)) - 1;
        addr = (addr & ~48'((1 << size) - 1)) + 48'($urandom_range((1 << size) - 1, 1));
      end
    endcase
    if (write) begin
      b = env.new_write(port, addr, CachedPid, len, size, burst, id);
      b.stray_strobes = $urandom_range(1);
    end else begin
      b = env.new_read(port, addr, CachedPid, len, size, burst, id);
    end
    return b;
  endfunction

  function cb_burst good_burst(bit write, int port, int id);
    int        size = $urandom_range(6);
    int        bytes = 1 << size;
    int        beats = $urandom_range(16, 1);
    bit [47:0] page = new_page();
    shape_t    s;
    s.addr = page + 48'($urandom_range(PageBytes - beats * bytes));
    s.len = beats - 1;
    s.size = size;
    s.burst = BurstIncr;
    s.pid = $urandom_range(1) ? CachedPid : AroundPid;
    return shape_burst(s, write, port, id);
  endfunction

  task b_illegal_mix(int rounds);
    burst_setup(36'h0400_0000);
    for (int round = 0; round < rounds; round++) begin
      int port = round % NumPorts;
      int id = (round / NumPorts) % 2;
      int kind = round % 4;
      for (int write = 0; write <= 1; write++) begin
        issue(good_burst(write, port, id));
        issue(refused_burst(write, port, id, kind));
        issue(good_burst(write, port, id));
        issue(refused_burst(write, port, id ^ 1, (kind + 1) % 4));
        issue(good_burst(write, port, id));
      end
    end
    burst_checks();
  endtask

  // 4 KIB BOUNDARY
  // An INCR burst that has low_beats of its beats below the boundary. It ends
  // exactly at the page end when low_beats equals beats, starts exactly at the
  // next page when low_beats is 0, and crosses the boundary otherwise. A start
  // below the boundary may be unaligned.
  function cb_burst edge_burst(bit write, int port, int id, bit [47:0] boundary, int size,
                               int beats, int low_beats, int pid);
    shape_t s;
    int     bytes = 1 << size;
    s.addr = boundary - 48'(low_beats * bytes);
    if (low_beats > 0) s.addr += 48'($urandom_range(bytes - 1));
    s.len = beats - 1;
    s.size = size;
    s.burst = BurstIncr;
    s.pid = pid;
    return shape_burst(s, write, port, id);
  endfunction

  // Both pages are first written by legal bursts that end exactly at the
  // boundary or start exactly at it. A crossing write and a crossing read then
  // get SLVERR, and legal reads of both edges get the written data. Each round
  // sits between good bursts on other pages, and the backpressure changes every
  // few rounds. The read-back of burst_checks shows any byte a refused write
  // stored, and the partition counters any line request it made.
  task b_cross_4k(int rounds);
    int crossing_reads = 0;
    int crossing_writes = 0;
    burst_setup(36'h0480_0000);
    for (int round = 0; round < rounds; round++) begin
      int        port = round % NumPorts;
      int        id = (round / NumPorts) % 2;
      int        size = round % 7;
      int        fit = PageBytes >> size;  // beats in one page
      int        most = fit < 256 ? fit : 256;
      int        below = $urandom_range(most, 1);  // beats of the burst ending at the boundary
      int        above = $urandom_range(most, 1);  // beats of the burst starting at it
      int        pid = $urandom_range(1) ? CachedPid : AroundPid;
      bit [47:0] boundary = new_page(2 + ((256 << size) / PageBytes)) + 48'(PageBytes);
      cb_burst   bursts[$];
      bit        crossing[$];
      if (round % 6 == 0) pick_backpressure();

      // legal writes of both edges between good bursts
      bursts = '{good_burst(1, port, id),
                 edge_burst(1, (port + 1) % NumPorts, id, boundary, size, below, below, pid),
                 edge_burst(1, (port + 2) % NumPorts, id ^ 1, boundary, size, above, 0, pid)};
      crossing = '{0, 0, 0};

      // crossing write, then crossing read
      for (int write = 1; write >= 0; write--) begin
        int beats;
        int low_beats;
        case ((round + write) % 4)
          0: begin
            beats = $urandom_range(16, 2);
            low_beats = 1;
          end
          1: begin
            beats = $urandom_range(most, 2);
            low_beats = beats - 1;
          end
          2: begin
            beats = 256;
            low_beats = $urandom_range(most < 255 ? most : 255, 1);
          end
          default: begin
            beats = $urandom_range(256, 2);
            low_beats = $urandom_range(beats - 1 < most ? beats - 1 : most, 1);
          end
        endcase
        bursts.push_back(edge_burst(write, (port + 3) % NumPorts, id, boundary, size, beats,
                                    low_beats, pid));
        crossing.push_back(1);
        if (write) crossing_writes++;
        else crossing_reads++;
      end

      // legal reads of both edges between good bursts
      bursts = {bursts, good_burst(0, port, id),
                edge_burst(0, port, id ^ 1, boundary, size, below, below, pid),
                edge_burst(0, (port + 1) % NumPorts, id, boundary, size, above, 0, pid),
                good_burst(1, (port + 2) % NumPorts, id)};
      crossing = {crossing, 1'b0, 1'b0, 1'b0, 1'b0};

      foreach (bursts[i]) begin
        if (bursts[i].refused() != crossing[i]) begin
          fail($sformatf("round %0d: burst %0d refused %0d, crossing %0d: %s", round, i,
                         bursts[i].refused(), crossing[i], bursts[i].describe()));
        end
        issue(bursts[i]);
      end
    end
    $display("INFO: %0d crossing reads and %0d crossing writes issued", crossing_reads,
             crossing_writes);
    burst_checks();
  endtask

  // SAME ID OVER A STALLED SLICE
  // Fresh lines of the stalled slice miss, and a write miss goes around the
  // cache, so a burst touching the stalled slice cannot be answered before
  // the stall ends. Bursts behind it with its ID lie in other slices and must
  // still be answered after it.
  task b_same_id_stall(int rounds);
    bit [41:0] cursor = 42'h0500_0000;
    burst_setup(36'h0500_0000);
    for (int round = 0; round < rounds; round++) begin
      int        stalled = round % NumSlices;
      int        port = (round / NumSlices) % NumPorts;
      int        id = round % 8;
      longint    stall_end;
      cb_burst   slow[$];
      cb_burst   all[$];
      bit [41:0] slow_line = env.line_in_slice(stalled, cursor);
      bit [41:0] slow_write = env.line_in_slice(stalled, cursor);
      bit [41:0] fast_lines[$];
      for (int k = 0; k < 6; k++) begin
        fast_lines.push_back(env.line_in_slice((stalled + 1 + k % 3) % NumSlices, cursor));
      end
      // the multi-line bursts start a fresh 4 KiB page and stay inside it
      cursor = (cursor | 42'd63) + 42'd1;

      env.tick(2);
      stall_end = env.now + StallCycles;
      env.mem[stalled].stall_until = stall_end;

      slow.push_back(env.new_read(port, {slow_line, 6'd0} + 48'($urandom_range(63)), CachedPid, 0,
                                  $urandom_range(6), BurstIncr, id));
      all.push_back(env.new_read(port, {fast_lines[0], 6'd0}, CachedPid, 3, 4, BurstIncr, id));
      all.push_back(env.new_read(port, {fast_lines[1], 6'd0} + 48'(16), CachedPid, 7, 3, BurstWrap,
                                 id));
      all.push_back(env.new_read(port, {cursor, 6'd0}, CachedPid, 11, 6, BurstIncr, id));
      all.push_back(env.new_read(port, {fast_lines[2], 6'd0} + 48'(5), AroundPid, 3, 0, BurstFixed,
                                 id));
      slow.push_back(env.new_write(port, {slow_write, 6'd0} + 48'(8), AroundPid, 3, 3, BurstIncr,
                                   id));
      all.push_back(env.new_write(port, {fast_lines[3], 6'd0}, CachedPid, 1, 5, BurstIncr, id));
      all.push_back(env.new_write(port, {fast_lines[4], 6'd0} + 48'(32), AroundPid, 3, 4, BurstWrap,
                                  id));
      all.push_back(env.new_write(port, {cursor + 42'd16, 6'd0}, AroundPid, 11, 6, BurstIncr, id));
      all.push_back(env.new_write(port, {fast_lines[5], 6'd0} + 48'(1), CachedPid, 2, 2, BurstFixed,
                                  id));
      cursor += 42'd32;

      // slow read and write first, then the rest with their ID
      issue(slow[0]);
      issue(slow[1]);
      foreach (all[i]) begin
        if (all[i].write) pick_strobes(all[i]);
        issue(all[i]);
      end
      env.wait_idle(20_000);
      foreach (slow[i]) begin
        if (slow[i].t_done < stall_end) begin
          fail($sformatf("answered at %0d before its slice's stall ended at %0d: %s",
                         slow[i].t_done, stall_end, slow[i].describe()));
        end
      end
      foreach (all[i]) begin
        cb_burst first = all[i].write ? slow[1] : slow[0];
        if (all[i].t_done <= first.t_done) begin
          fail($sformatf("answered at %0d before the same-ID burst answered at %0d: %s",
                         all[i].t_done, first.t_done, all[i].describe()));
        end
      end
    end
    burst_checks();
  endtask

  // SEVERAL IDS
  // Every burst kind on every port with eight IDs, random stalls of single
  // memory ports, and reads of pages written earlier. INCR bursts stay inside
  // their 4 KiB page, because one that crosses it is refused.
  task b_ids_mixed(int bursts);
    bit [47:0] written[$];
    int        owner[bit [47:0]];
    burst_setup(36'h0600_0000);
    window = 12;
    for (int i = 0; i < bursts; i++) begin
      int      port = i % NumPorts;
      int      id = $urandom_range(7);
      bit      write = $urandom_range(1);
      int      kind = $urandom_range(9);
      cb_burst b;
      if ($urandom_range(99) < 2) begin
        int slice = $urandom_range(NumSlices - 1);
        if (env.mem[slice].stall_until < env.now) begin
          env.mem[slice].stall_until = env.now + StallCycles;
        end
      end
      if (kind == 0) begin
        b = refused_burst(write, port, id, $urandom_range(3));
      end else if (!write && kind < 5 && written.size() > 0) begin
        bit [47:0] page = written[$urandom_range(written.size() - 1)];
        shape_t    s;
        s.size = $urandom_range(6);
        s.burst = 2'($urandom_range(2));
        s.len = s.burst == BurstWrap ? (2 << $urandom_range(3)) - 1 : $urandom_range(15);
        s.addr = page + 48'($urandom_range(PageBytes / 2 - 1));
        if (s.burst == BurstWrap) s.addr &= ~48'((1 << s.size) - 1);
        s.pid = owner[page];
        b = shape_burst(s, 0, port, id);
      end else begin
        shape_t s;
        s.size = $urandom_range(6);
        s.burst = 2'($urandom_range(2));
        s.len = s.burst == BurstWrap ? (2 << $urandom_range(3)) - 1 :
            $urandom_range(kind == 9 ? 255 : 15);
        if (s.burst == BurstIncr && (s.len + 1) << s.size > PageBytes) begin
          s.len = (PageBytes >> s.size) - 1;
        end
        s.addr = new_page(2);
        if (s.burst == BurstIncr) begin
          s.addr += 48'($urandom_range(PageBytes - ((s.len + 1) << s.size)));
        end else begin
          s.addr += 48'($urandom_range(PageBytes - 1));
        end
        if (s.burst == BurstWrap) s.addr &= ~48'((1 << s.size) - 1);
        s.pid = $urandom_range(1) ? CachedPid : AroundPid;
        b = shape_burst(s, write, port, id);
        if (write) begin
          written.push_back({s.addr[47:12], 12'd0});
          owner[{s.addr[47:12], 12'd0}] = s.pid;
        end
      end
      issue(b);
    end
    burst_checks();
  endtask

  // DISPATCH
  virtual task run(string name);
    case (name)
      "b_incr_narrow": b_incr_split(0, 3);
      "b_incr_wide": b_incr_split(4, 6);
      "b_wrap_split": b_wrap_split();
      "b_fixed_split": b_fixed_split();
      "b_illegal_mix": b_illegal_mix(96);
      "b_cross_4k": b_cross_4k(56);
      "b_same_id_stall": b_same_id_stall(24);
      "b_ids_mixed": b_ids_mixed(1500);
      default: super.run(name);
    endcase
  endtask
endclass
