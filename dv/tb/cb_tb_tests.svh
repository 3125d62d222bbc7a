// TOP-LEVEL TESTS
class cb_tests;
  cb_env env;
  string failure;  // set by a test for a failure that is not a checker error
  string figure;   // measurement printed before the result
  bit    background;  // keeps forked traffic loops running; a class member, since forked
                      // processes may take copies of automatic variables

  localparam int unsigned StatusRekeyBusy = 0;
  localparam int unsigned StatusMaintBusy = 1;
  localparam int unsigned IrqRekeyDone = 1;
  localparam int unsigned IrqMaintDone = 2;
  localparam int unsigned OpClean = 0;
  localparam int unsigned OpInval = 1;
  localparam int unsigned OpCleanInval = 2;
  localparam int unsigned OpReassign = 3;
  localparam int unsigned ScopeAddr = 0;
  localparam int unsigned ScopePartition = 1;
  localparam int unsigned ScopeAll = 2;

  function new(cb_env env);
    this.env = env;
  endfunction

  // REGISTER SEQUENCES
  // A refused command ends the test at once, since nothing after it can run
  task reg_write_ok(logic [11:0] addr, logic [31:0] data, output bit ok);
    logic [31:0] rdata;
    bit          slverr;
    env.apb_access(1, addr, data, 4'hF, rdata, slverr);
    ok = !slverr;
    if (slverr) fail($sformatf("APB write 0x%08h to 0x%03h refused", data, addr));
  endtask

  task start_rekey(bit [127:0] key, int rsv_ways, output bit ok);
    env.write_key(RegKeyNext, key);
    reg_write_ok(RegCtrl, {20'd0, 4'(rsv_ways), 8'h01}, ok);
  endtask

  task wait_status_clear(int bit_index, longint limit, string what);
    logic [31:0] value;
    longint      start = env.now;
    do begin
      env.reg_read(RegStatus, value);
      if (env.now - start > limit) begin
        fail($sformatf("%s still busy after %0d cycles", what, limit));
        return;
      end
    end while (value[bit_index]);
  endtask

  task wait_rekey(longint limit = 2_000_000);
    wait_status_clear(StatusRekeyBusy, limit, "STATUS.REKEY_BUSY");
  endtask

  task wait_maint(longint limit = 2_000_000);
    wait_status_clear(StatusMaintBusy, limit, "STATUS.MAINT_BUSY");
  endtask

  function logic [31:0] maint_word(int op, int scope, int pid = 0, int cluster = 0,
                                   int new_pid = 0, bit new_none = 0);
    return (32'(new_none) << 28) | (32'(new_pid) << 24) | (32'(cluster) << 16) |
        (32'(pid) << 8) | (32'(scope) << 4) | 32'(op);
  endfunction

  task maint(int op, int scope, bit [41:0] line = '0, int pid = 0, int cluster = 0,
             int new_pid = 0, bit new_none = 0, output bit ok);
    if (scope == ScopeAddr) begin
      env.reg_write(RegMaintAddrLo, {line[25:0], 6'd0});
      env.reg_write(RegMaintAddrHi, {16'd0, line[41:26]});
    end
    reg_write_ok(RegMaintCmd, maint_word(op, scope, pid, cluster, new_pid, new_none), ok);
  endtask

  task maint_done(int op, int scope, bit [41:0] line = '0, int pid = 0, output bit ok);
    maint(op, scope, line, pid, 0, 0, 0, ok);
    if (ok) wait_maint();
  endtask

  function void fail(string reason);
    if (failure == "") failure = reason;
    env.log.error(reason);
  endfunction

  function bit full_size();
    return env.cfg == CbCfgFull;
  endfunction

  // A cluster count limited to the build's clusters
  function int clusters_up_to(int count);
    return count < int'(env.cfg.Clusters) ? count : int'(env.cfg.Clusters);
  endfunction

  // Some targets assume the full reorder buffer. Below the full size the
  // figure is reported and the target is not applied.
  function bit target_applies();
    if (!full_size()) $display("INFO: target not applied below the full configuration");
    return full_size();
  endfunction

  // Groups of four consecutive lines, one in each slice, for an all-hit
  // stream. A smaller build keeps them to half the partition's lines in a slice.
  function void resident_groups(bit [41:0] cursor, ref bit [41:0] groups[$],
                                ref bit [41:0] resident[$], input int pid = 0);
    int group_count = 256;
    if (longint'(group_count) > env.capacity_lines(pid) / longint'(2 * NumSlices)) begin
      group_count = int'(env.capacity_lines(pid) / longint'(2 * NumSlices));
    end
    for (int g = 0; g < group_count; g++) begin
      groups.push_back(cursor);
      for (int l = 0; l < 4; l++) resident.push_back(cursor + 42'(l));
      cursor += 42'd4;
    end
  endfunction

  // Clusters owned by one partition, counted from cluster first
  function bit [63:0] clusters(int first, int count);
    bit [63:0] mask = '0;
    for (int c = first; c < first + count; c++) mask[c] = 1'b1;
    return mask;
  endfunction

  function int slice_of_line(bit [41:0] line);
    return int'(slice_of(line));
  endfunction

  // Distinct lines of one slice from a private region
  function void lines_of_slice(int slice, int count, ref bit [41:0] cursor,
                               ref bit [41:0] list[$]);
    repeat (count) list.push_back(env.line_in_slice(slice, cursor));
  endfunction

  // With by_slice every line enters through the port of its slice's number,
  // so the commit order in each slice is the list order
  task fill(bit [41:0] list[$], int pid, int per_port = 8, bit by_slice = 0);
    foreach (list[i]) begin
      int port = by_slice ? slice_of_line(list[i]) : i % NumPorts;
      while (env.up[port].outstanding >= per_port) env.tick();
      env.send(env.new_read(port, {list[i], 6'd0}, pid, 0, 6, BurstIncr, i % 8));
    end
    env.wait_idle();
  endtask

  task read_global(logic [11:0] addr, output logic [31:0] value);
    env.tick(QuiesceCycles);
    env.reg_read(addr, value);
  endtask

  // DIRECTED
  task d_read_miss_hit();
    cb_burst   b;
    bit [41:0] line = 42'h12_3456;
    int        slice = slice_of_line(line);
    env.bring_up();
    env.program_part(1, clusters(0, 1));
    env.line_access(0, line, 1, KindRead, b);
    if (env.mem[slice].line_reads[line] != 1) fail("read miss did not read memory once");
    env.line_access(1, line, 1, KindRead, b);
    if (env.mem[slice].line_reads[line] != 1) fail("read hit went to memory");
    if (b.t_first - b.t_accept >= MemLatency) fail("second read took as long as a miss");
    env.check_counters(1);
  endtask

  task d_write_hit();
    cb_burst   b;
    bit [41:0] line = 42'h22_0101;
    int        slice = slice_of_line(line);
    env.bring_up();
    env.program_part(2, clusters(1, 1));
    env.line_access(0, line, 2, KindRead, b);
    env.line_access(1, line, 2, KindWrite, b, 0);
    env.line_access(2, line, 2, KindWrite, b, 1);
    env.line_access(3, line, 2, KindRead, b);
    if (env.mem[slice].writes_seen != 0) fail("write hit reached memory");
    if (env.mem[slice].line_reads[line] != 1) fail("write hit refetched the line");
    env.check_counters(2);
  endtask

  task d_write_around();
    cb_burst    b;
    bit [41:0]  line = 42'h31_7777;
    int         slice = slice_of_line(line);
    bit [511:0] in_memory;
    bit [511:0] expected;
    env.bring_up();
    env.program_part(3, clusters(0, 2));
    env.line_access(0, line, 3, KindWrite, b, 0);
    if (env.mem[slice].writes_seen != 1) fail("write miss did not write memory once");
    if (env.mem[slice].line_reads.exists(line)) fail("write miss read memory");
    cbm_mem_read(longint'(line), in_memory);
    cbm_line_value(longint'(line), expected);
    if (in_memory != expected) fail("memory does not hold the write-around data");
    env.line_access(1, line, 3, KindRead, b);
    env.line_access(2, line, 3, KindRead, b);
    env.check_counters(3);
  endtask

  task d_stash();
    cb_burst   b;
    bit [41:0] full_line = 42'h40_1000;
    bit [41:0] part_line = 42'h40_2001;
    env.bring_up();
    env.program_part(4, clusters(2, 1));
    env.line_access(0, full_line, 4, KindStash, b, 1);
    if (env.mem[slice_of_line(full_line)].line_reads.exists(full_line)) begin
      fail("full-line stash read memory");
    end
    env.line_access(1, full_line, 4, KindRead, b);
    if (env.mem[slice_of_line(full_line)].line_reads.exists(full_line)) begin
      fail("read after a full-line stash missed");
    end
    env.line_access(2, part_line, 4, KindStash, b, 0);
    env.line_access(3, part_line, 4, KindRead, b);
    if (env.mem[slice_of_line(part_line)].line_reads[part_line] != 1) begin
      fail("partial stash did not fetch the rest of the line once");
    end
    if (env.mem[slice_of_line(full_line)].writes_seen + env.mem[slice_of_line(part_line)].writes_seen
        != 0) begin
      fail("stash wrote memory");
    end
    env.check_counters(4);
  endtask

  // Reads and writes to one missing line from every port, every cycle, from
  // before its fill until after its install
  task hammer_line(bit [41:0] line, int pid, int cycles, bit with_writes);
    int lookups = 0;
    for (int c = 0; c < cycles; c++) begin
      for (int port = 0; port < NumPorts; port++) begin
        if (env.up[port].outstanding < 24) begin
          if (with_writes && port == 3 && c % 7 == 3) begin
            env.send(env.new_write(port, {line, 6'd0}, pid, 0, 6, BurstIncr, c % 16, 0, 0));
          end else begin
            env.send(env.new_read(port, {line, 6'd0}, pid, 0, 6, BurstIncr, c % 16));
          end
          lookups++;
        end
      end
      env.tick();
    end
    env.wait_idle();
    if (env.mem[slice_of_line(line)].line_reads[line] != 1) begin
      fail($sformatf("line fetched %0d times", env.mem[slice_of_line(line)].line_reads[line]));
    end
    begin
      logic [31:0] hits, misses;
      env.tick(QuiesceCycles);
      env.read_counter(pid, CntRegHits, hits);
      env.read_counter(pid, CntRegMisses, misses);
      if (misses != 1 || hits != 32'(lookups - 1)) begin
        fail($sformatf("%0d lookups counted as %0d hits and %0d misses", lookups, hits, misses));
      end
    end
  endtask

  task d_merge();
    env.bring_up();
    env.program_part(5, clusters(0, 1));
    hammer_line(42'h55_0003, 5, 40, 1);
  endtask

  task r5_merge_after_fill();
    env.bring_up();
    env.program_part(5, clusters(0, 1));
    hammer_line(42'h56_0010, 5, 200, 0);
  endtask

  task d_same_id_split();
    bit [41:0] cursor = 42'h70_0000;
    bit [41:0] fast_line = env.line_in_slice(1, cursor);
    bit [41:0] slow_line = env.line_in_slice(0, cursor);
    bit [41:0] slow_write = env.line_in_slice(0, cursor);
    bit [41:0] slow_burst = env.line_in_slice(0, cursor);
    cb_burst   first, second, write_first, write_second, split, after;
    env.bring_up();
    env.program_part(6, clusters(0, 1));
    env.run(env.new_read(0, {fast_line, 6'd0}, 6));

    // slice 0 stalled at its memory port, slice 1 hits
    env.mem[0].stall_until = env.now + 400;
    first = env.new_read(0, {slow_line, 6'd0}, 6, 0, 6, BurstIncr, 9);
    second = env.new_read(0, {fast_line, 6'd0}, 6, 0, 6, BurstIncr, 9);
    write_first = env.new_write(1, {slow_write, 6'd0}, 6, 0, 6, BurstIncr, 9);
    write_second = env.new_write(1, {fast_line, 6'd0}, 6, 0, 6, BurstIncr, 9);
    env.send(first);
    env.send(second);
    env.send(write_first);
    env.send(write_second);
    env.wait_idle(5000);
    if (!(first.t_done < second.t_done)) fail("same-ID reads returned out of order");
    if (!(write_first.t_done < write_second.t_done)) fail("same-ID writes acknowledged out of order");
    if (first.t_done - first.t_accept < 300) fail("slow read was not held by the stall");

    // one burst whose lines lie in several slices, then a hit with its ID
    env.mem[0].stall_until = env.now + 300;
    split = env.new_read(2, {slow_burst, 6'd0}, 6, 7, 6, BurstIncr, 3);
    after = env.new_read(2, {fast_line, 6'd0}, 6, 0, 6, BurstIncr, 3);
    env.send(split);
    env.send(after);
    env.wait_idle(5000);
    if (!(split.t_done < after.t_done)) fail("same-ID burst overtaken");

    // more same-ID reads behind a stalled slice than the reorder buffer holds
    begin
      cb_burst reads[$];
      longint  refused = env.up[3].ar_refused;
      env.mem[0].stall_until = env.now + 600;
      for (int i = 0; i < int'(env.cfg.RobEntries) + 8; i++) begin
        bit [41:0] line = i % 2 ? fast_line : env.line_in_slice(0, cursor);
        reads.push_back(env.new_read(3, {line, 6'd0}, 6, 0, 6, BurstIncr, 7));
        env.send(reads[i]);
      end
      env.wait_idle(20_000);
      for (int i = 1; i < reads.size(); i++) begin
        if (!(reads[i-1].t_done < reads[i].t_done)) begin
          fail($sformatf("same-ID read %0d returned before read %0d", i, i - 1));
          break;
        end
      end
      if (env.up[3].ar_refused == refused) fail("a full reorder buffer did not hold AR ready low");
    end
  endtask

  task d_no_clusters();
    cb_burst   b;
    bit [41:0] line = 42'h0a_0a0a;
    int        slice = slice_of_line(line);
    env.bring_up();
    env.program_part(0, clusters(0, 1));
    cbm_cnt_owns(7, 0);
    env.line_access(0, line, 7, KindRead, b);
    env.line_access(1, line, 7, KindRead, b);
    env.line_access(2, line, 7, KindWrite, b, 0);
    env.line_access(3, line, 7, KindStash, b, 1);
    env.line_access(0, line, 7, KindRead, b);
    if (env.mem[slice].line_reads[line] != 3) begin
      fail($sformatf("partition without clusters: %0d memory reads, 3 expected",
                     env.mem[slice].line_reads[line]));
    end
    env.check_counters(7);
  endtask

  task d_capacity();
    bit [41:0]   cursor = 42'h100_0000;
    bit [41:0]   resident[$];
    bit [41:0]   extra[$];
    logic [31:0] value;
    longint      capacity;
    env.bring_up();
    env.program_part(8, clusters(3, 1));
    capacity = env.capacity_lines(8);
    for (int s = 0; s < NumSlices; s++) lines_of_slice(s, int'(capacity) / NumSlices, cursor, resident);
    fill(resident, 8);
    env.tick(QuiesceCycles);
    env.read_counter(8, CntRegOcc, value);
    if (value != 32'(capacity)) fail($sformatf("OCCUPANCY %0d at capacity %0d", value, capacity));

    // dirty half the lines, then push new lines through
    foreach (resident[i]) begin
      if (i % 2 == 0) env.send(env.new_write(i % NumPorts, {resident[i], 6'd0}, 8, 0, 6, BurstIncr,
                                             0, 0, 0));
      while (env.up[i % NumPorts].outstanding >= 8) env.tick();
    end
    env.wait_idle();
    for (int s = 0; s < NumSlices; s++) lines_of_slice(s, int'(capacity) / NumSlices / 2, cursor, extra);
    fill(extra, 8);
    env.tick(8);
    // an SAE frees a line, which stays free until the partition's next miss
    begin
      logic [31:0] saes;
      read_global(RegSaeCount, saes);
      env.read_counter(8, CntRegOcc, value);
      if (value > 32'(capacity) || longint'(value) + longint'(saes) < capacity) begin
        fail($sformatf("OCCUPANCY %0d after evictions with %0d SAEs, capacity %0d", value, saes,
                       capacity));
      end
    end
    begin
      longint memory_writes = 0;
      foreach (env.mem[i]) memory_writes += env.mem[i].writes_seen;
      env.read_counter(8, CntRegWritebacks, value);
      if (value == 0) fail("no dirty victim was written back");
      if (value != 32'(memory_writes)) begin
        fail($sformatf("WRITEBACKS %0d, memory saw %0d writebacks", value, memory_writes));
      end
    end
    env.read_back(resident, 8);
    env.read_back(extra, 8);
    env.check_request_counts();
  endtask

  task d_reset_mid();
    int        pids[$] = '{1, 2};
    cb_burst   first_read, first_write;
    bit [41:0] pool_lines[$];
    env.bring_up();
    env.program_part(1, clusters(0, 2));
    env.program_part(2, clusters(2, 1));
    env.make_pool(4);
    foreach (env.pages[i]) begin
      for (int l = 0; l < 64; l++) pool_lines.push_back(env.pages[i][47:6] + 42'(l));
    end
    fork
      env.random_traffic(1000, 50, pids, 8);
    join_none
    env.tick(3000);
    disable fork;

    // reset under traffic, then the same traffic again
    env.reset_dut(16);
    env.bring_up();
    env.program_part(1, clusters(0, 2));
    env.program_part(2, clusters(2, 1));
    env.random_traffic(100, 50, pids, 8);
    env.read_back(pool_lines, 1);

    // reset again with a read and a write waiting for its first cycle
    fork
      env.random_traffic(1000, 50, pids, 8);
    join_none
    env.tick(500);
    disable fork;
    env.reset_assert();
    env.tick(4);
    first_read = env.new_read(0, {pool_lines[0], 6'd0}, 1);
    first_write = env.new_write(1, {pool_lines[1], 6'd0}, 1);
    env.send(first_read);
    env.send(first_write);
    env.reset_release();
    env.wait_done(first_read, 200_000);
    env.wait_done(first_write, 200_000);
    env.read_back(pool_lines, 1);
  endtask

  task d_first_cycle();
    // the tb releases reset only after this task has queued the accesses
    cb_burst r = env.new_read(0, 48'h0000_0bad_0040, 0);
    cb_burst w = env.new_write(1, 48'h0000_0bad_0080, 0, 1, 6, BurstIncr, 2, 0, 0);
    env.send(r);
    env.send(w);
    env.wait_done(r, 200_000);
    env.wait_done(w, 200_000);
    env.run(env.new_read(2, 48'h0000_0bad_0080, 0, 1));
  endtask

  // Once a read of STATUS shows INIT_DONE, every init walk has ended, so an idle
  // cache writes no RAM. The wait is twice the full-size walk.
  task d_init_quiet();
    time quiet_from;
    env.wait_init();
    quiet_from = $time;
    if (!ram_written) fail("no RAM write seen before INIT_DONE");
    env.tick(2048);
    if (last_ram_write > quiet_from) begin
      fail($sformatf("a RAM was written %0t after STATUS showed INIT_DONE", last_ram_write - quiet_from));
    end
  endtask

  task d_regs();
    logic [31:0] value;
    bit          slverr;
    env.wait_init();
    env.reg_read(RegHwConfig, value);
    if (value[7:0] != 8'(env.cfg.Clusters) || value[15:8] != 8'(env.cfg.NumMshr) ||
        value[19:16] != 4'(env.cfg.BaseWays) || value[23:20] != 4'(env.cfg.ReserveWays) ||
        (1 << value[27:24]) != env.cfg.LinesPerCluster || (1 << value[31:28]) != env.cfg.TagSets) begin
      fail($sformatf("HW_CONFIG 0x%08h does not match the build", value));
    end
    env.reg_read(RegCtrl, value);
    if (value != {20'd0, 4'(env.cfg.ReserveWays), 8'd0}) fail($sformatf("CTRL reset 0x%08h", value));
    env.reg_read(part_cfg_addr(3, PartMshr), value);
    if (value != {9'd0, 7'(env.cfg.NumMshr), 16'd0}) fail($sformatf("PART_CFG.MSHR reset 0x%08h", value));
    env.reg_read(part_cfg_addr(3, PartWeight), value);
    if (value != 1) fail($sformatf("PART_CFG.WEIGHT reset 0x%08h", value));
    env.reg_read(RegRekeyShare, value);
    if (value != 2) fail($sformatf("REKEY_SHARE reset 0x%08h", value));
    env.apb_access(0, 12'h018, '0, 4'h0, value, slverr);
    if (!slverr || value != 0) fail("unmapped read not refused");
    env.apb_access(1, part_cfg_addr(0, PartWeight), 32'h5, 4'h3, value, slverr);
    if (!slverr) fail("partial-strobe write not refused");
    env.reg_write(RegStatus, 32'h0, 1);
    env.reg_write(RegRekeyShare, 32'd0, 1);
    env.reg_write(RegRekeyShare, 32'd17, 1);
    env.reg_write(part_cfg_addr(0, PartMshr), {9'd0, 7'd0, 9'd0, 7'd0}, 1);
    env.reg_write(part_cfg_addr(0, PartMshr), {9'd0, 7'd4, 9'd0, 7'd5}, 1);
    env.reg_write(part_cfg_addr(0, PartTokens), {7'd0, 9'd257, 7'd0, 9'd0}, 1);
    env.reg_write(RegKeyNext, 32'hdead_beef);
    env.reg_read(RegKeyNext, value);
    if (value != 0) fail("KEY_NEXT reads back");
    env.program_part(1, clusters(0, 1));
    env.reg_write(part_cfg_addr(2, PartClustersLo), 32'h1, 1);
    env.reg_write(part_cfg_addr(1, PartClustersLo), 32'h0, 1);
    env.reg_read(part_cfg_addr(1, PartClustersLo), value);
    if (value != 1) fail($sformatf("CLUSTERS_LO of partition 1 reads 0x%08h", value));
  endtask


  // Stash writes into a partition at capacity evict its own lines only
  task d_stash_capacity();
    bit [41:0]   cursor = 42'h180_0000;
    bit [41:0]   resident[$];
    bit [41:0]   neighbour[$];
    bit [41:0]   stashed[$];
    logic [31:0] value;
    longint      capacity;
    env.bring_up();
    env.program_part(9, clusters(1, 1));
    env.program_part(10, clusters(2, 1));
    capacity = env.capacity_lines(9);
    for (int s = 0; s < NumSlices; s++) lines_of_slice(s, int'(capacity) / NumSlices, cursor, resident);
    for (int s = 0; s < NumSlices; s++) lines_of_slice(s, int'(capacity) / NumSlices, cursor, neighbour);
    fill(resident, 9);
    fill(neighbour, 10);
    foreach (resident[i]) begin
      if (i % 2 == 0) env.send(env.new_write(i % NumPorts, {resident[i], 6'd0}, 9, 0, 6, BurstIncr,
                                             i % 4, 0, 1));
      while (env.up[i % NumPorts].outstanding >= 8) env.tick();
    end
    env.wait_idle();
    for (int s = 0; s < NumSlices; s++) lines_of_slice(s, int'(capacity) / NumSlices / 2, cursor, stashed);
    foreach (stashed[i]) begin
      while (env.up[i % NumPorts].outstanding >= 8) env.tick();
      env.send(env.new_write(i % NumPorts, {stashed[i], 6'd0}, 9, 0, 6, BurstIncr, i % 4, 1, i % 2));
    end
    env.wait_idle();
    env.tick(QuiesceCycles);
    env.read_counter(9, CntRegOcc, value);
    if (value != 32'(capacity)) fail($sformatf("OCCUPANCY %0d after stashes at capacity %0d", value, capacity));
    env.read_counter(10, CntRegOcc, value);
    if (value != 32'(capacity)) fail($sformatf("partition 10 holds %0d lines, %0d expected", value, capacity));
    env.read_counter(9, CntRegWritebacks, value);
    if (value == 0) fail("no dirty victim of the stashes was written back");
    env.read_back(stashed, 9);
    begin
      longint fetched = 0;
      foreach (neighbour[i]) fetched += env.mem[slice_of_line(neighbour[i])].line_reads[neighbour[i]];
      env.read_back(neighbour, 10);
      foreach (neighbour[i]) fetched -= env.mem[slice_of_line(neighbour[i])].line_reads[neighbour[i]];
      if (fetched != 0) fail($sformatf("%0d lines of partition 10 were evicted by stashes of partition 9", -fetched));
    end
    env.read_back(resident, 9);
  endtask

  // Memory reads of a regulated partition stay within the token bound, and
  // an unregulated partition is not held behind it
  task d_tokens();
    bit [41:0]   cursor = 42'h1c0_0000;
    bit [41:0]   other_cursor = 42'h1e0_0000;
    longint      reads_before[NumSlices];
    longint      window = 4096;
    longint      bound;
    int          rate = 8;
    logic [31:0] value;
    cb_burst     probe;
    env.bring_up();
    // MSHRs are shared above the minimums, so the probe partition keeps two
    env.program_part(11, clusters(0, 2), 1, 0, env.cfg.NumMshr / 2, rate, rate);
    env.program_part(12, clusters(2, 1), 1, 2);
    background = 1;
    fork
      while (background) begin
        for (int port = 0; port < NumPorts; port++) begin
          if (env.up[port].outstanding < 8) begin
            cursor += 42'd1;
            env.send(env.new_read(port, {cursor, 6'd0}, 11, 0, 6, BurstIncr, port));
          end
        end
        env.tick();
      end
    join_none
    env.tick(1000);
    foreach (reads_before[i]) reads_before[i] = env.mem[i].reads_seen;
    env.tick(int'(window));
    bound = rate * window / 256 + rate + 1;
    foreach (reads_before[i]) begin
      longint issued = env.mem[i].reads_seen - reads_before[i];
      if (issued > bound) begin
        fail($sformatf("slice %0d issued %0d reads of a partition with RD_TOKENS %0d in %0d cycles, at most %0d allowed",
                       i, issued, rate, window, bound));
      end
    end
    figure = $sformatf("RD_TOKENS %0d: %0d %0d %0d %0d memory reads per slice in %0d cycles (bound %0d)",
                       rate, env.mem[0].reads_seen - reads_before[0], env.mem[1].reads_seen - reads_before[1],
                       env.mem[2].reads_seen - reads_before[2], env.mem[3].reads_seen - reads_before[3],
                       window, bound);

    // a miss of an unregulated partition goes straight to memory meanwhile
    probe = env.new_read(0, {env.line_in_slice(1, other_cursor), 6'd0}, 12, 0, 6, BurstIncr, 200);
    env.run(probe);
    if (probe.t_done - probe.t_accept > 3 * MemLatency) begin
      fail($sformatf("unregulated miss took %0d cycles beside a token-starved partition",
                     probe.t_done - probe.t_accept));
    end
    background = 0;
    env.wait_idle();
    env.tick(QuiesceCycles);
    env.read_counter(11, CntRegStallToken, value);
    if (value == 0) fail("STALL_TOKEN stayed 0 for a partition held by its tokens");
    env.read_counter(12, CntRegStallToken, value);
    if (value != 0) fail($sformatf("STALL_TOKEN %0d for a partition with TOKENS 0", value));
  endtask

  // SET STORM
  // Lines whose index sets under the reset key are sets 0 and 1 in both
  // skews crowd sixteen tag entries, so with no reserve ways their installs
  // take SAEs. Full-line stashes leave every victim dirty, and late memory
  // writes keep the writeback buffer full.
  function void hot_lines(int slice, int count, ref bit [41:0] cursor, ref bit [41:0] lines[$],
                          input bit [127:0] key = '0, input int sets = 2);
    bit [127:0] cipher;
    bit [11:0]  mask = 12'(env.cfg.TagSets - 1);
    int         found = 0;
    while (found < count) begin
      cursor = env.line_in_slice(slice, cursor);
      cbm_aes128(key, {86'd0, cursor}, cipher);
      if ((cipher[11:0] & mask) < 12'(sets) && (cipher[23:12] & mask) < 12'(sets)) begin
        lines.push_back(cursor);
        found++;
      end
    end
  endfunction

  task set_storm(int rounds, ref bit [41:0] storm[$]);
    bit [41:0] cursor = 42'h2000_0000;
    for (int s = 0; s < NumSlices; s++) hot_lines(s, 24, cursor, storm);
    for (int round = 0; round < rounds; round++) begin
      foreach (storm[i]) begin
        int port = i % NumPorts;
        while (env.up[port].outstanding >= 12) env.tick();
        env.send(env.new_write(port, {storm[i], 6'd0}, 2, 0, 6, BurstIncr, i % 8, 1, 1));
      end
    end
    env.wait_idle(400_000);
  endtask

  // SAEs forced with no reserve ways: freed lines, cross-partition victims
  // and their writebacks under random traffic. The set storm of partition 2
  // makes at least one SAE certain while no SAE of the traffic has rekeyed.
  task s1_sae_forced();
    int          pids[$] = '{0, 1, 2};
    bit [41:0]   storm[$];
    bit [41:0]   pool_lines[$];
    logic [31:0] value;
    env.bring_up();
    env.reg_write(RegCtrl, 32'h0);
    env.reg_write(RegIrqEnable, 32'h1);
    env.program_part(0, clusters(0, 2));
    env.program_part(1, clusters(2, 1));
    env.program_part(2, clusters(3, 1));
    env.make_pool(16);
    env.stash_pct = 20;
    background = 1;
    fork
      env.random_traffic(1600, 40, pids, 12);
      set_storm(2, storm);
    join
    background = 0;
    wait_rekey();
    foreach (env.pages[i]) begin
      for (int l = 0; l < 64; l++) pool_lines.push_back(env.pages[i][47:6] + 42'(l));
    end
    foreach (storm[i]) pool_lines.push_back(storm[i]);
    env.read_back(pool_lines, 0);
    read_global(RegSaeCount, value);
    figure = $sformatf("%0d SAEs with no reserve ways", value);
    if (value == 0) fail("no SAE occurred with no reserve ways");
    env.reg_read(RegIrqStatus, value);
    if (!value[0]) fail("IRQ_STATUS.SAE not set after SAEs");
    if (env.sys.irq !== 1'b1) fail("irq_o low with IRQ_STATUS.SAE enabled and set");
  endtask

  // A firmware rekey under traffic changes no outcome and counts four rekeys
  task d_rekey();
    int          pids[$] = '{3};
    bit [41:0]   pool_lines[$];
    logic [31:0] value;
    longint      start;
    // At most four passes of 2 * TagSets walk-reads, each followed by up to one
    // relocation per way, with service ops taking 2 of every 16 issue slots
    // (REKEY_SHARE at reset). The factor of four covers relocations that wait
    // for a writeback entry, so a walker that never ends fails here rather than
    // at the watchdog.
    longint      rekey_limit = 4 * 2 * env.cfg.TagSets * (1 + cfg_ways(env.cfg)) * (16 / 2) * 4;
    env.bring_up();
    env.program_part(3, clusters(0, 2));
    env.make_pool(4);
    fork
      env.random_traffic(300, 40, pids, 8);
    join_none
    env.tick(500);
    env.write_key(RegKeyNext, 128'h2b7e151628aed2a6abf7158809cf4f3c);
    env.reg_read(RegStatus, value);
    if (value[0]) fail($sformatf("STATUS 0x%08h: REKEY_BUSY set before any rekey", value));
    env.reg_write(RegCtrl, {20'd0, 4'(env.cfg.ReserveWays), 8'h01});
    start = env.now;
    do begin
      env.reg_read(RegStatus, value);
      if (env.now - start > rekey_limit) begin
        fail($sformatf("STATUS.REKEY_BUSY still set %0d cycles after CTRL.REKEY", rekey_limit));
        break;
      end
    end while (value[0]);
    $display("INFO: rekey of every slice took %0d cycles, limit %0d", env.now - start, rekey_limit);
    wait fork;
    foreach (env.pages[i]) begin
      for (int l = 0; l < 64; l++) pool_lines.push_back(env.pages[i][47:6] + 42'(l));
    end
    env.read_back(pool_lines, 3);
    read_global(RegRekeyCount, value);
    if (value != 4) fail($sformatf("REKEY_COUNT %0d after one CTRL.REKEY, 4 expected", value));
  endtask

  // Ten dirty lines of slice 0 whose next-key sets are the same two sets, with no
  // reserve ways. Eight fit, so two relocations find both sets full on the third
  // pass and evict their own lines. The sets come from the C model's AES.
  task d_rekey_sae();
    localparam int unsigned Lines = 10;
    localparam int unsigned SetBits = $clog2(CbCfgReduced.TagSets);
    localparam longint RekeyLimit = 400_000;
    bit [127:0]  next_key = 128'h000102030405060708090a0b0c0d0e0f;
    bit [127:0]  cipher;
    bit [41:0]   cursor = 42'h100_0000;
    bit [41:0]   lines[$];
    int          target[NumSkews];
    int          old_use[NumSkews][int];
    int          usable;
    logic [31:0] value;
    logic [31:0] misses;
    longint      start;
    cb_burst     b;
    if (env.cfg.TagSets != CbCfgReduced.TagSets) begin
      fail("d_rekey_sae is built for the reduced configuration");
      return;
    end
    usable = env.cfg.BaseWays;
    env.bring_up();
    env.reg_write(RegCtrl, 32'h0);
    env.reg_write(RegIrqEnable, 32'h1);
    env.program_part(0, clusters(0, env.cfg.Clusters));

    // LINE CHOICE
    // Every old set is shared by at most the usable ways, so no install takes an
    // SAE, and no old set is a new set of the same skew, so no tag keeps its way.
    target = '{-1, -1};
    while (lines.size() < Lines) begin
      int old_set[NumSkews];
      int new_set[NumSkews];
      bit take = 1;
      void'(env.line_in_slice(0, cursor));
      cbm_aes128(next_key, {86'd0, cursor}, cipher);
      for (int s = 0; s < NumSkews; s++) new_set[s] = int'(cipher[12*s+:SetBits]);
      cbm_aes128('0, {86'd0, cursor}, cipher);
      for (int s = 0; s < NumSkews; s++) old_set[s] = int'(cipher[12*s+:SetBits]);
      if (target[0] < 0) target = new_set;
      for (int s = 0; s < NumSkews; s++) begin
        if (new_set[s] != target[s] || old_set[s] == target[s]) take = 0;
        if (old_use[s].exists(old_set[s]) && old_use[s][old_set[s]] >= usable) take = 0;
      end
      if (!take) continue;
      for (int s = 0; s < NumSkews; s++) old_use[s][old_set[s]]++;
      lines.push_back(cursor);
    end

    // FILL AND DIRTY
    foreach (lines[i]) env.line_access(i % NumPorts, lines[i], 0, KindRead, b);
    foreach (lines[i]) env.line_access(i % NumPorts, lines[i], 0, KindWrite, b);
    env.read_counter(0, CntRegOcc, value);
    if (value != Lines) fail($sformatf("OCCUPANCY %0d before the rekey, %0d expected", value, Lines));

    // REKEY
    env.write_key(RegKeyNext, next_key);
    env.reg_write(RegCtrl, {20'd0, 4'd0, 8'h01});
    start = env.now;
    do begin
      env.reg_read(RegStatus, value);
      if (env.now - start > RekeyLimit) begin
        fail($sformatf("STATUS.REKEY_BUSY still set after %0d cycles", RekeyLimit));
        return;
      end
    end while (value[0]);
    figure = $sformatf("rekey and queued rekeys done in %0d cycles", env.now - start);

    // OUTCOME
    read_global(RegSaeCount, value);
    if (value != Lines - 2 * usable)
      fail($sformatf("SAE_COUNT %0d, %0d expected", value, Lines - 2 * usable));
    read_global(RegRekeyCount, value);
    if (value != 4 + Lines - 2 * usable)
      fail($sformatf("REKEY_COUNT %0d, %0d expected", value, 4 + Lines - 2 * usable));
    env.reg_read(RegIrqStatus, value);
    if (!value[0]) fail("IRQ_STATUS.SAE not set after a relocation SAE");
    env.read_counter(0, CntRegOcc, value);
    if (value != 2 * usable) fail($sformatf("OCCUPANCY %0d after the rekey, %0d expected", value,
                                            2 * usable));
    env.read_counter(0, CntRegWritebacks, value);
    if (value != 0) fail($sformatf("WRITEBACKS %0d, SAE victims are not counted", value));

    // Every line reads back its written data, the two evicted ones from memory
    env.read_counter(0, CntRegMisses, misses);
    env.read_back(lines, 0);
    env.read_counter(0, CntRegMisses, value);
    if (value != misses + Lines - 2 * usable)
      fail($sformatf("%0d misses on read-back, %0d expected", value - misses, Lines - 2 * usable));
  endtask

  // RANDOM
  task rnd_mixed(int pages, int bursts, int write_pct, bit backpressure, bit errors);
    int        pids[$] = '{0, 1, 2, 3, 5};
    bit [41:0] pool_lines[$];
    env.bring_up();
    env.program_part(0, clusters(0, 1));
    env.program_part(1, clusters(1, 1), 2);
    env.program_part(2, clusters(2, 1), 1, 1, 3);
    env.program_part(3, clusters(3, env.cfg.Clusters > 4 ? 4 : 1), 3);
    cbm_cnt_owns(5, 0);
    env.make_pool(pages);
    if (backpressure) begin
      foreach (env.up[i]) begin
        env.up[i].rready_pct = 40 + 15 * i;
        env.up[i].bready_pct = 90 - 15 * i;
        env.up[i].avalid_pct = 70;
        env.up[i].wvalid_pct = 60;
      end
      foreach (env.mem[i]) begin
        env.mem[i].ar_ready_pct = 50 + 10 * i;
        env.mem[i].aw_ready_pct = 80 - 10 * i;
        env.mem[i].w_ready_pct = 60;
      end
    end
    if (errors) begin
      foreach (env.mem[i]) begin
        env.mem[i].err_permille = 20;
        env.mem[i].reorder = 1;
      end
    end
    env.random_traffic(bursts, write_pct, pids, 12);
    foreach (env.mem[i]) env.mem[i].err_permille = 0;
    foreach (env.pages[i]) begin
      for (int l = 0; l < 64; l++) pool_lines.push_back(env.pages[i][47:6] + 42'(l));
    end
    env.read_back(pool_lines, 0);
    if (errors) begin
      logic [31:0] value;
      read_global(RegMemErrCount, value);
      if (value != 32'(env.total_mem_errors())) begin
        fail($sformatf("MEM_ERR_COUNT %0d, memory sent %0d error responses", value,
                       env.total_mem_errors()));
      end
    end
    begin
      logic [31:0] value;
      read_global(RegSaeCount, value);
      $display("INFO: %0d SAEs during the run", value);
      if (env.cfg.TagSets == CbCfgFull.TagSets && value != 0) fail($sformatf("%0d SAEs at full size", value));
    end
    env.check_request_counts();
  endtask

  // MEASUREMENTS
  task m_hit_latency();
    bit [41:0] cursor = 42'h200_0000;
    bit [41:0] list[$];
    longint    worst = 0;
    env.bring_up();
    env.program_part(0, clusters(0, clusters_up_to(8)));
    for (int s = 0; s < NumSlices; s++) lines_of_slice(s, 4, cursor, list);
    fill(list, 0, 1);
    foreach (list[i]) begin
      cb_burst b = env.new_read(i % NumPorts, {list[i], 6'd0}, 0);
      env.run(b);
      if (b.t_first - b.t_accept > worst) worst = b.t_first - b.t_accept;
      env.tick(40);
    end
    figure = $sformatf("hit latency %0d cycles from AR acceptance to the first R beat (target 28)",
                       worst);
    if (worst > 28) fail($sformatf("hit latency %0d cycles, target 28", worst));
  endtask

  // All-hit or all-write-hit stream from every port over a resident working set
  task stream_measure(int ports, bit writes, int window, output real worst_rate, output real rates[NumSlices],
                      input bit rekey = 0);
    bit [41:0] cursor = 42'h300_0000;
    bit [41:0] groups[$];
    longint    baseline[NumSlices];
    longint    start;
    bit [41:0] resident[$];
    longint    reads_before = 0;
    resident_groups(cursor, groups, resident);
    fill(resident, 0, 16);
    foreach (env.mem[s]) reads_before += env.mem[s].reads_seen;
    foreach (env.up[i]) begin
      env.up[i].check_data = 1;
      env.up[i].rready_pct = 100;
      env.up[i].bready_pct = 100;
    end
    background = 1;
    fork
      begin
        while (background) begin
          for (int port = 0; port < ports; port++) begin
            if (env.up[port].outstanding < (writes ? 16 : 12)) begin
              bit [41:0] group = groups[$urandom_range(groups.size() - 1)];
              if (writes) env.send(env.new_write(port, {group, 6'd0}, 0, 3, 6, BurstIncr, port, 0, 1));
              else env.send(env.new_read(port, {group, 6'd0}, 0, 3, 6, BurstIncr, port));
            end
          end
          env.tick();
        end
      end
    join_none
    env.tick(1000);
    if (rekey) begin
      env.write_key(RegKeyNext, 128'h2b7e151628aed2a6abf7158809cf4f3c);
      env.reg_write(RegCtrl, {20'd0, 4'(env.cfg.ReserveWays), 8'h01});
    end
    foreach (baseline[s]) begin
      baseline[s] = 0;
      foreach (env.up[p]) baseline[s] += writes ? 0 : env.up[p].slice_beats[s];
    end
    if (writes) foreach (env.mem[s]) baseline[s] = count_acked_lines(s);
    start = env.now;
    env.tick(window);
    worst_rate = 1.0;
    foreach (rates[s]) begin
      longint after = 0;
      if (writes) after = count_acked_lines(s);
      else foreach (env.up[p]) after += env.up[p].slice_beats[s];
      rates[s] = real'(after - baseline[s]) / real'(env.now - start);
      if (rates[s] < worst_rate) worst_rate = rates[s];
    end
    background = 0;
    env.wait_idle();
    foreach (env.mem[s]) reads_before -= env.mem[s].reads_seen;
    if (reads_before != 0) fail($sformatf("%0d lookups of the resident lines missed", -reads_before));
  endtask

  function longint count_acked_lines(int slice);
    longint sum = 0;
    foreach (env.up[p]) sum += env.up[p].slice_lines_acked[slice];
    return sum;
  endfunction

  task m_all_hit();
    real worst, rates[NumSlices];
    env.bring_up();
    env.program_part(0, clusters(0, clusters_up_to(16)));
    stream_measure(NumPorts, 0, 5000, worst, rates);
    figure = $sformatf("all-hit four-port stream: %.3f %.3f %.3f %.3f lookups per cycle per slice (target 0.9)",
                       rates[0], rates[1], rates[2], rates[3]);
    // A smaller reorder buffer holds too few lines in flight to cover the hit latency
    if (target_applies() && worst < 0.9) fail($sformatf("all-hit stream %.3f lookups per cycle in the slowest slice, target 0.9", worst));
  endtask

  // The same stream while every slice rekeys; the window must end inside the rekey
  task m_rekey_lookups();
    real         worst, rates[NumSlices];
    logic [31:0] value;
    env.bring_up();
    env.program_part(0, clusters(0, clusters_up_to(16)));

    // A reduced slice is rekeyed in about 1,500 cycles
    stream_measure(NumPorts, 0, full_size() ? 5000 : 1000, worst, rates, 1);
    env.reg_read(RegStatus, value);
    if (!value[0]) fail("the rekey ended inside the measurement window");
    figure = $sformatf("all-hit four-port stream during a rekey: %.3f %.3f %.3f %.3f lookups per cycle per slice (target 0.75)",
                       rates[0], rates[1], rates[2], rates[3]);
    if (target_applies() && worst < 0.75) fail($sformatf("all-hit stream during a rekey %.3f lookups per cycle in the slowest slice, target 0.75", worst));
  endtask

  task r9_port_bandwidth();
    real worst, rates[NumSlices];
    real total = 0;
    env.bring_up();
    env.program_part(0, clusters(0, clusters_up_to(16)));
    stream_measure(1, 0, 5000, worst, rates);
    foreach (rates[s]) total += rates[s];
    figure = $sformatf("one port, all hits: %.3f lines per cycle (target 0.9)", total);
    if (target_applies() && total < 0.9) fail($sformatf("one port returns %.3f lines per cycle, target 0.9", total));
  endtask

  task r12_write_hit_throughput();
    real worst, rates[NumSlices];
    env.bring_up();
    env.program_part(0, clusters(0, clusters_up_to(8)));
    stream_measure(NumPorts, 1, 5000, worst, rates);
    figure = $sformatf("all-write-hit stream, one %0d-cluster partition: %.3f %.3f %.3f %.3f lookups per cycle per slice (target 0.9); port 0: %0d W beats, %0d cycles W refused, %0d cycles W not offered, %0d cycles AW refused, mean AW-to-B %.1f cycles",
                       clusters_up_to(8), rates[0], rates[1], rates[2], rates[3], env.up[0].w_beats,
                       env.up[0].w_refused, env.up[0].w_unoffered, env.up[0].aw_refused,
                       real'(env.up[0].write_latency_sum) / real'(env.up[0].writes_done));
    // A slot holds its write data until commit, about 20 cycles, so four
    // slots per port and slice in a reduced build cap the stream near 0.8
    if (target_applies() && worst < 0.9) fail($sformatf("write-hit stream %.3f lookups per cycle, target 0.9", worst));
  endtask

  // Four partitions saturate slice 0 from their own ports. Each port takes
  // up to four clusters and keeps its lines to half of them in the slice.
  task weighted_shares(int weights[NumPorts], int pids[NumPorts], int window,
                       output real shares[NumPorts]);
    bit [41:0] cursor = 42'h400_0000;
    bit [41:0] lines[NumPorts][$];
    bit [63:0] masks[NumParts];
    longint    baseline[NumPorts];
    longint    total = 0;
    int        per_port = clusters_up_to(4 * NumPorts) / NumPorts;
    int        line_count = per_port * int'(env.cfg.LinesPerCluster) / 2;
    if (line_count > 64) line_count = 64;
    foreach (masks[q]) masks[q] = '0;
    for (int p = 0; p < NumPorts; p++) masks[pids[p]] |= clusters(per_port * p, per_port);
    for (int p = 0; p < NumPorts; p++) begin
      if (pids[p] != pids[0] || p == 0) env.program_part(pids[p], masks[pids[p]], weights[p]);
      lines_of_slice(0, line_count, cursor, lines[p]);
    end
    for (int p = 0; p < NumPorts; p++) fill(lines[p], pids[p], 16);
    background = 1;
    fork
      begin
        while (background) begin
          for (int p = 0; p < NumPorts; p++) begin
            if (env.up[p].outstanding < 48) begin
              env.send(env.new_read(p, {lines[p][$urandom_range(line_count - 1)], 6'd0}, pids[p], 0, 6,
                                    BurstIncr, $urandom_range(3)));
            end
          end
          env.tick();
        end
      end
    join_none
    env.tick(2000);
    foreach (baseline[p]) baseline[p] = env.up[p].r_beats;
    env.tick(window);
    foreach (baseline[p]) begin
      baseline[p] = env.up[p].r_beats - baseline[p];
      total += baseline[p];
    end
    foreach (shares[p]) shares[p] = real'(baseline[p]) / real'(total);
    background = 0;
    env.wait_idle();
  endtask

  // The full-size run measures over the 200,000 cycles of the target
  // (+SHARE_CYCLES), and the reduced run over 20,000.
  task m_drr_weights();
    int  weights[NumPorts] = '{8, 4, 2, 2};
    int  pids[NumPorts] = '{4, 5, 6, 7};
    int  window = 20_000;
    real shares[NumPorts];
    void'($value$plusargs("SHARE_CYCLES=%d", window));
    env.bring_up();
    weighted_shares(weights, pids, window, shares);
    figure = $sformatf("lookup shares %.4f %.4f %.4f %.4f for weights 8:4:2:2 over %0d cycles (targets 0.5 0.25 0.125 0.125, within 3%%)",
                       shares[0], shares[1], shares[2], shares[3], window);
    foreach (shares[p]) begin
      real target = real'(weights[p]) / 16.0;
      if (shares[p] < target * 0.97 || shares[p] > target * 1.03) begin
        fail($sformatf("partition %0d share %.4f, weight share %.4f", pids[p], shares[p], target));
      end
    end
  endtask

  task s5_enqueue_fair();
    int  weights[NumPorts] = '{1, 1, 1, 1};
    int  pids[NumPorts] = '{9, 9, 9, 9};
    real shares[NumPorts];
    env.bring_up();
    weighted_shares(weights, pids, 20_000, shares);
    figure = $sformatf("four ports into one partition queue: shares %.4f %.4f %.4f %.4f (target 0.25 each, within 3%%)",
                       shares[0], shares[1], shares[2], shares[3]);
    foreach (shares[p]) begin
      if (shares[p] < 0.25 * 0.97 || shares[p] > 0.25 * 1.03) begin
        fail($sformatf("port %0d share %.4f of one partition queue", p, shares[p]));
      end
    end
  endtask

  // STALLED MASTER
  function longint lines_returned(int first_port);
    longint sum = 0;
    for (int p = first_port; p < NumPorts; p++) begin
      sum += env.up[p].r_beats;
      foreach (env.up[p].slice_lines_acked[s]) sum += env.up[p].slice_lines_acked[s];
    end
    return sum;
  endfunction

  function real others_rate(longint baseline, longint start);
    return real'(lines_returned(1) - baseline) / real'(env.now - start);
  endfunction

  // Port 0 holds RREADY and BREADY low with more reads than its reorder
  // buffer while ports 1 to 3 read and write the resident groups at random.
  // Their rate must stay within 3% of the rate of the same stream with port 0
  // idle, and port 0 may hold at most RobEntries + 4 read lines.
  task x_stalled_master();
    bit [41:0] cursor = 42'h500_0000;
    bit [41:0] groups[$];
    bit [41:0] resident[$];
    int        window = 6000;
    int        stalled_reads = int'(env.cfg.RobEntries) + 16;
    int        stalled_writes = 8;
    longint    baseline, start, port0_beats, port0_refused;
    real       idle_rate, stalled_rate;
    env.bring_up();
    env.program_part(0, clusters(0, clusters_up_to(16)));
    resident_groups(cursor, groups, resident);
    fill(resident, 0, 16);

    // ports 1 to 3
    background = 1;
    fork
      while (background) begin
        for (int port = 1; port < NumPorts; port++) begin
          if (env.up[port].outstanding < 8) begin
            bit [41:0] group = groups[$urandom_range(groups.size() - 1)];
            if ($urandom_range(1)) begin
              env.send(env.new_write(port, {group, 6'd0}, 0, 3, 6, BurstIncr, $urandom_range(3)));
            end else begin
              env.send(env.new_read(port, {group, 6'd0}, 0, 3, 6, BurstIncr, $urandom_range(3)));
            end
          end
        end
        env.tick();
      end
    join_none
    env.tick(1000);
    baseline = lines_returned(1);
    start = env.now;
    env.tick(window);
    idle_rate = others_rate(baseline, start);

    // port 0 stops taking responses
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
    env.tick(1000);
    port0_beats = env.up[0].r_beats;
    port0_refused = env.up[0].ar_refused;
    baseline = lines_returned(1);
    start = env.now;
    env.tick(window);
    stalled_rate = others_rate(baseline, start);
    if (env.up[0].r_beats != port0_beats) fail("port 0 took R beats with RREADY low");
    begin
      int accepted = 0;
      foreach (env.up[0].reads_out[id]) accepted += env.up[0].reads_out[id].size();
      if (accepted > int'(env.cfg.RobEntries) + 4) begin
        fail($sformatf("stalled port 0 accepted %0d reads of one line, at most %0d allowed", accepted,
                       env.cfg.RobEntries + 4));
      end
    end
    if (env.up[0].ar_refused - port0_refused < longint'(window) / 2) begin
      fail($sformatf("port 0 AR refused in %0d of %0d cycles with its reorder buffer full",
                     env.up[0].ar_refused - port0_refused, window));
    end

    // port 0 takes its responses again
    env.up[0].rready_pct = 100;
    env.up[0].bready_pct = 100;
    env.tick(1000);
    background = 0;
    env.wait_idle();
    if (env.up[0].r_beats - port0_beats != longint'(stalled_reads)) begin
      fail($sformatf("port 0 got %0d of its %0d read beats after RREADY rose",
                     env.up[0].r_beats - port0_beats, stalled_reads));
    end
    figure = $sformatf("ports 1 to 3: %.3f lines per cycle with port 0 idle, %.3f with port 0 stalled (bound 97%%)",
                       idle_rate, stalled_rate);
    if (stalled_rate < 0.97 * idle_rate) begin
      fail($sformatf("ports 1 to 3 fell to %.3f lines per cycle with port 0 stalled, %.3f with it idle",
                     stalled_rate, idle_rate));
    end
  endtask

  // DESIGN-REVIEW CASES
  task r1_mshr_max();
    bit [41:0]   cursor = 42'h500_0000;
    bit [41:0]   list[$];
    bit [41:0]   shared_line;
    logic [31:0] stall;
    env.bring_up();
    env.program_part(3, clusters(0, 2), 1, 0, 2);
    lines_of_slice(1, 24, cursor, list);
    shared_line = env.line_in_slice(1, cursor);
    foreach (list[i]) env.send(env.new_read(i % NumPorts, {list[i], 6'd0}, 3, 0, 6, BurstIncr, i));
    for (int i = 0; i < 3 * env.cfg.MshrTargets; i++) begin
      env.send(env.new_read(i % NumPorts, {shared_line, 6'd0}, 3, 0, 6, BurstIncr, 100 + i));
    end
    env.wait_idle(50_000);
    list.push_back(shared_line);
    env.read_back(list, 3);
    env.tick(QuiesceCycles);
    env.read_counter(3, CntRegStallMshr, stall);
    if (stall == 0) fail("STALL_MSHR stayed 0 past MSHR_MAX");
    env.read_counter(3, CntRegStallHazard, stall);
    if (stall == 0) fail("STALL_HAZARD stayed 0 past a full target list");
  endtask

  // Writes and reads to a partition at capacity while its misses pick victims
  task r2_victim_hazard();
    bit [41:0] cursor = 42'h600_0000;
    bit [41:0] resident[$];
    bit [41:0] fresh[$];
    longint    capacity;
    env.bring_up();
    env.program_part(2, clusters(1, 1));
    capacity = env.capacity_lines(2);
    lines_of_slice(0, int'(capacity) / NumSlices, cursor, resident);
    fill(resident, 2);
    for (int round = 0; round < 40; round++) begin
      bit [41:0] line = env.line_in_slice(0, cursor);
      fresh.push_back(line);
      env.send(env.new_read(0, {line, 6'd0}, 2));
      for (int delay = 0; delay < 100; delay++) begin
        for (int port = 1; port < NumPorts; port++) begin
          if (env.up[port].outstanding < 8) begin
            bit [41:0] target = resident[$urandom_range(resident.size() - 1)];
            if (port == 3) env.send(env.new_read(port, {target, 6'd0}, 2));
            else env.send(env.new_write(port, {target, 6'd0}, 2, 0, 6, BurstIncr, delay % 4, 0,
                                        $urandom_range(1)));
          end
        end
        env.tick();
      end
      env.wait_idle();
      resident.push_back(line);
    end
    env.read_back(resident, 2);
  endtask

  // Write-backs, write-arounds and refetches of the same lines with memory
  // write responses reordered across IDs
  task r11_write_order();
    int        pids[$] = '{1, 2};
    bit [41:0] pool_lines[$];
    env.bring_up();
    env.program_part(1, clusters(0, 1));
    cbm_cnt_owns(2, 0);
    foreach (env.mem[i]) begin
      env.mem[i].reorder = 1;
      env.mem[i].latency_jitter = 80;
    end
    env.make_pool(6);
    env.stash_pct = 0;
    env.random_traffic(600, 60, pids, 12);
    foreach (env.pages[i]) begin
      for (int l = 0; l < 64; l++) pool_lines.push_back(env.pages[i][47:6] + 42'(l));
    end
    env.read_back(pool_lines, 1);
    env.check_request_counts();
  endtask

  // REASSIGN of a cluster holding dirty lines of its owner, under traffic
  task s2_reassign_under_traffic();
    bit [41:0]   cursor = 42'h700_0000;
    bit [41:0]   lines[$];
    logic [31:0] value;
    int          pids[$] = '{1};
    longint      start;
    env.bring_up();
    env.program_part(1, clusters(0, 2));
    for (int s = 0; s < NumSlices; s++) lines_of_slice(s, 2 * env.cfg.LinesPerCluster, cursor, lines);
    fill(lines, 1);
    foreach (lines[i]) begin
      if (i % 3 == 0) env.send(env.new_write(i % NumPorts, {lines[i], 6'd0}, 1, 0, 6, BurstIncr, 0, 0, 0));
      while (env.up[i % NumPorts].outstanding >= 8) env.tick();
    end
    env.wait_idle();
    env.pages.delete();
    env.pages.push_back({lines[0], 6'd0} & ~48'hfff);
    env.pages.push_back({lines[lines.size() - 1], 6'd0} & ~48'hfff);
    fork
      env.random_traffic(200, 50, pids, 6);
    join_none
    env.tick(50);
    // REASSIGN of cluster 1, leaving it without an owner
    env.reg_write(RegMaintCmd, (32'd1 << 28) | (32'd1 << 16) | 32'd3);
    env.reg_read(RegDrainLo, value);
    if (value != 32'h2) fail($sformatf("DRAIN_LO 0x%08h while cluster 1 is reassigned", value));
    start = env.now;
    do begin
      env.reg_read(RegStatus, value);
      if (env.now - start > 400_000) begin
        fail("REASSIGN never finished");
        break;
      end
    end while (value[1]);
    wait fork;
    env.reg_read(part_cfg_addr(1, PartClustersLo), value);
    if (value != 32'h1) fail($sformatf("CLUSTERS_LO 0x%08h after REASSIGN of cluster 1", value));
    env.read_counter(1, CntRegOcc, value);
    if (value > 32'(env.cfg.LinesPerCluster * NumSlices)) begin
      fail($sformatf("OCCUPANCY %0d after REASSIGN, at most %0d expected", value,
                     env.cfg.LinesPerCluster * NumSlices));
    end
    env.read_back(lines, 1);
  endtask

  // One partition's hit and miss outcomes must not change with another's load.
  // Partition 1 keeps six requests outstanding in slice 2, past its capacity
  // there, so free-line claims follow each other closely and victims are
  // drawn. A request is a miss when it waits for the memory's latency, since
  // distinct lines in a group never merge. Full-line writes then probe which
  // lines stay resident, because a write that misses goes around the cache.
  localparam int S3Latency = 300;

  task s3_run(bit with_neighbour, output bit outcomes[$], output bit resident[$], output int saes);
    bit [41:0]   cursor = 42'h800_0000;
    bit [41:0]   lines[$];
    bit [41:0]   other[$];
    logic [31:0] value;
    int unsigned draw = 32'd12345;
    outcomes.delete();
    resident.delete();
    env.wait_init();
    env.firmware_keys(128'h0f1e2d3c4b5a69788796a5b4c3d2e1f0, 128'h0123456789abcdeffedcba9876543210);
    env.program_part(1, clusters(0, 2), 1, 4);
    env.program_part(2, clusters(2, 2));
    foreach (env.mem[i]) env.mem[i].latency = S3Latency;
    lines_of_slice(2, env.cfg.LinesPerCluster * 3, cursor, lines);
    lines_of_slice(2, env.cfg.LinesPerCluster * 4, cursor, other);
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

    for (int group = 0; group < 40; group++) begin
      cb_burst sent[$];
      int      picked[$];
      while (picked.size() < 6) begin
        int index;
        draw  = draw * 32'd1103515245 + 32'd12345;
        index = int'(draw >> 8) % lines.size();
        if (!(index inside {picked})) picked.push_back(index);
      end
      foreach (picked[i]) begin
        cb_burst b;
        if (i == 5) b = env.new_write(0, {lines[picked[i]], 6'd0}, 1, 0, 6, BurstIncr, i);
        else b = env.new_read(0, {lines[picked[i]], 6'd0}, 1, 0, 6, BurstIncr, i);
        env.send(b);
        sent.push_back(b);
      end
      foreach (sent[i]) begin
        env.wait_done(sent[i]);
        outcomes.push_back(sent[i].t_done - sent[i].t_accept >= S3Latency);
      end
    end

    foreach (lines[i]) begin
      cb_burst b = env.new_write(0, {lines[i], 6'd0}, 1);
      env.run(b);
      resident.push_back(b.t_done - b.t_accept < S3Latency);
    end
    background = 0;
    env.wait_idle();
    env.read_back(lines, 1);
    read_global(RegSaeCount, value);
    saes = int'(value);
  endtask

  task s3_noninterference();
    bit alone[$], loaded[$];
    bit alone_resident[$], loaded_resident[$];
    int saes_alone, saes_loaded;
    int differ = 0;
    int resident_differ = 0;
    s3_run(0, alone, alone_resident, saes_alone);
    env.reset_dut(8);
    s3_run(1, loaded, loaded_resident, saes_loaded);
    foreach (alone[i]) if (alone[i] != loaded[i]) differ++;
    foreach (alone_resident[i]) if (alone_resident[i] != loaded_resident[i]) resident_differ++;
    if (alone.sum() with (int'(item)) == 0 || alone.sum() with (int'(item)) == alone.size()) begin
      fail("the partition's requests were all hits or all misses, so the comparison shows nothing");
    end
    figure = $sformatf("%0d of %0d outcomes and %0d of %0d resident lines differ, SAEs %0d alone and %0d loaded",
                       differ, alone.size(), resident_differ, alone_resident.size(), saes_alone,
                       saes_loaded);
    if (saes_alone + saes_loaded != 0) fail("an SAE occurred, so the comparison does not apply");
    if (differ != 0) fail($sformatf("%0d hit/miss outcomes changed with a neighbour's load", differ));
    if (resident_differ != 0) begin
      fail($sformatf("%0d lines' residency changed with a neighbour's load", resident_differ));
    end
  endtask

  // Victim positions within a partition at capacity, learned by probing with
  // full-line writes: a write hit is acknowledged at once, a miss goes around
  // the cache to memory and is acknowledged only after the memory latency.
  // Each slice draws its own sequence, so trials alternate between slices 0
  // and 1, and the file gives the slice of every victim.
  localparam int unsigned ChisqSlices = 2;

  task chisq_victims(int trials);
    bit [41:0]   cursor = 42'h900_0000;
    bit [41:0]   resident[ChisqSlices][$];
    int          per_slice;
    int          fd;
    int          latency = 200;
    logic [31:0] misses;
    longint      probe_misses = 0;
    env.bring_up();
    env.program_part(1, clusters(2, 1));
    foreach (env.mem[i]) env.mem[i].latency = latency;
    per_slice = env.cfg.LinesPerCluster;
    for (int s = 0; s < ChisqSlices; s++) begin
      lines_of_slice(s, per_slice, cursor, resident[s]);
      fill(resident[s], 1);
    end
    fd = $fopen(victims_file, "w");
    if (fd == 0) begin
      fail($sformatf("cannot write %s", victims_file));
      return;
    end
    $fdisplay(fd, "lines %0d", per_slice);
    for (int t = 0; t < trials; t++) begin
      cb_burst   probes[$];
      int        slice = t % ChisqSlices;
      bit [41:0] fresh = env.line_in_slice(slice, cursor);
      int        victim = -1;
      int        found = 0;
      env.run(env.new_read(0, {fresh, 6'd0}, 1));
      env.wait_idle();
      // Every probe has its own ID, so a hit's B never waits behind the
      // victim's B on the same ID.
      for (int i = 0; i < resident[slice].size(); i++) begin
        cb_burst b = env.new_write(i % NumPorts, {resident[slice][i], 6'd0}, 1, 0, 6, BurstIncr, i,
                                   0, 1);
        while (env.up[i % NumPorts].outstanding >= 4) env.tick();
        env.send(b);
        probes.push_back(b);
      end
      env.wait_idle();
      for (int i = 0; i < probes.size(); i++) begin
        // a write-around waits for the memory, so it takes at least its latency
        if (probes[i].t_done - probes[i].t_accept >= latency) begin
          victim = i;
          found++;
          $display("INFO: trial %0d slice %0d probe %0d line 0x%011h took %0d cycles", t, slice, i,
                   resident[slice][i], probes[i].t_done - probes[i].t_accept);
        end
      end
      probe_misses += found;
      if (found != 1) begin
        logic [31:0] saes;
        env.reg_read(RegSaeCount, saes);
        fail($sformatf("trial %0d: %0d resident lines missed in slice %0d, 1 expected (SAE_COUNT %0d)",
                       t, found, slice, saes));
        break;
      end
      $fdisplay(fd, "%0d %0d", slice, victim);
      resident[slice].delete(victim);
      resident[slice].push_back(fresh);
      if (env.log.errors > 0) break;
    end
    $fclose(fd);
    env.tick(QuiesceCycles);
    env.read_counter(1, CntRegMisses, misses);
    if (misses != 32'(ChisqSlices * per_slice + trials + probe_misses)) begin
      fail($sformatf("MISSES %0d, expected %0d fills, %0d trial misses and %0d probe misses", misses,
                     ChisqSlices * per_slice, trials, probe_misses));
    end
    figure = $sformatf("%0d victims in slices 0 and 1 written to %s", trials, victims_file);
  endtask

  // Fills that fail give their data lines back, so the partition still holds as
  // many lines as it owns and none of them is evicted on the way there
  task r4_fill_error_capacity();
    bit [41:0]   cursor = 42'h500_0000;
    bit [41:0]   failed[$];
    bit [41:0]   resident[$];
    logic [31:0] value;
    logic [31:0] misses;
    longint      capacity;
    env.bring_up();
    env.program_part(3, clusters(1, 1));
    capacity = env.capacity_lines(3);
    foreach (env.mem[i]) env.mem[i].err_permille = 1000;
    for (int s = 0; s < NumSlices; s++) lines_of_slice(s, env.cfg.LinesPerCluster / 2, cursor, failed);
    fill(failed, 3);
    foreach (env.mem[i]) env.mem[i].err_permille = 0;
    if (env.total_mem_errors() != failed.size()) fail("not every fill of the first lines failed");

    for (int s = 0; s < NumSlices; s++) lines_of_slice(s, int'(capacity) / NumSlices, cursor, resident);
    fill(resident, 3);
    env.tick(QuiesceCycles);
    env.read_counter(3, CntRegOcc, value);
    if (value != 32'(capacity)) fail($sformatf("OCCUPANCY %0d at capacity %0d", value, capacity));
    env.read_counter(3, CntRegMisses, misses);
    env.read_back(resident, 3);
    env.tick(QuiesceCycles);
    env.read_counter(3, CntRegMisses, value);
    if (value != misses) begin
      fail($sformatf("%0d of %0d lines were evicted before the partition was full", value - misses,
                     resident.size()));
    end
    figure = $sformatf("%0d failed fills, then %0d lines resident of %0d", failed.size(),
                       resident.size() - int'(value - misses), capacity);
  endtask

  // Candidate sets of a line in skews 0 and 1 under the reset index key
  function void sets_of(bit [41:0] line, output int sets[2]);
    bit [127:0] cipher;
    cbm_aes128('0, {86'd0, line}, cipher);
    for (int skew = 0; skew < 2; skew++) begin
      sets[skew] = int'(cipher[SetW*skew+:SetW]) % env.cfg.TagSets;
    end
  endfunction

  // Sends a read or a full-line write and tells the model that it may be
  // answered with an error, as for a memory error on the line
  task send_refusable(cb_burst b, bit [41:0] line);
    env.send(b);
    while (b.t_accept == 0) env.tick();
    cbm_mem_err(longint'(line), b.t_accept);
    env.wait_done(b);
  endtask

  // A dirty line whose tag entry becomes uncorrectable must not be read back
  // from memory as good data. Every way of both its candidate sets is broken,
  // so its lookups miss beside an uncorrectable entry and are refused, while
  // a line with other sets still hits.
  task r3_tag_uncorrectable();
    bit [41:0]   cursor = 42'h600_0000;
    bit [41:0]   found[$];
    bit [41:0]   line;
    bit [41:0]   other;
    int          line_sets[2];
    int          other_sets[2];
    logic [31:0] uncorr_before;
    logic [31:0] value;
    int          refused = 0;
    cb_burst     b;
    env.bring_up();
    env.program_part(5, clusters(0, 1));
    lines_of_slice(0, 1, cursor, found);
    line = found[0];
    sets_of(line, line_sets);
    do begin
      found.delete();
      lines_of_slice(0, 1, cursor, found);
      other = found[0];
      sets_of(other, other_sets);
    end while (other_sets[0] == line_sets[0] || other_sets[1] == line_sets[1]);

    env.run(env.new_read(0, {line, 6'd0}, 5));
    env.run(env.new_read(1, {other, 6'd0}, 5));
    env.run(env.new_write(0, {line, 6'd0}, 5));
    env.wait_idle();
    read_global(RegEccUncorrCount, uncorr_before);

    for (int skew = 0; skew < 2; skew++) begin
      for (int way = 0; way < env.cfg.BaseWays + env.cfg.ReserveWays; way++) begin
        cb_inject_t request;
        request.kind = InjectTag;
        request.slice = 0;
        request.unit = skew;
        request.bank = line_sets[skew] % env.cfg.TagBanks;
        request.way = way;
        request.addr = line_sets[skew] / env.cfg.TagBanks;
        request.mask = 'b11;
        inject_queue.push_back(request);
      end
    end
    while (inject_queue.size() != 0) env.tick();
    env.tick(4);

    for (int attempt = 0; attempt < 2; attempt++) begin
      b = env.new_read(attempt, {line, 6'd0}, 5);
      send_refusable(b, line);
      refused += b.any_error;
      if (!b.any_error) fail($sformatf("read %0d of the line with a broken tag answered OKAY", attempt));
    end
    b = env.new_write(2, {line, 6'd0}, 5);
    send_refusable(b, line);
    refused += b.any_error;
    if (!b.any_error) fail("write to the line with a broken tag answered OKAY");

    b = env.new_read(3, {other, 6'd0}, 5);
    env.run(b);
    if (b.any_error) fail("a line with other candidate sets was refused");
    env.wait_idle();
    read_global(RegEccUncorrCount, value);
    if (value < uncorr_before + 3) begin
      fail($sformatf("ECC_UNCORR_COUNT rose by %0d for three refused lookups", value - uncorr_before));
    end
    figure = $sformatf("%0d of 3 lookups refused, ECC_UNCORR_COUNT %0d to %0d", refused,
                       uncorr_before, value);
  endtask

  // DISPATCH
  virtual task run(string name);
    case (name)
      "d_read_miss_hit": d_read_miss_hit();
      "d_write_hit": d_write_hit();
      "d_write_around": d_write_around();
      "d_stash": d_stash();
      "d_merge": d_merge();
      "d_same_id_split": d_same_id_split();
      "d_no_clusters": d_no_clusters();
      "d_capacity": d_capacity();
      "d_reset_mid": d_reset_mid();
      "d_first_cycle": d_first_cycle();
      "d_regs": d_regs();
      "d_init_quiet": d_init_quiet();
      "d_stash_capacity": d_stash_capacity();
      "d_rekey": d_rekey();
      "d_rekey_sae": d_rekey_sae();
      "d_tokens": d_tokens();
      "s1_sae_forced": s1_sae_forced();
      "rnd_mixed": rnd_mixed(8, 300, 40, 0, 0);
      "rnd_backpressure": rnd_mixed(8, 300, 40, 1, 0);
      "rnd_mem_errors": rnd_mixed(6, 300, 40, 1, 1);
      "rnd_hot": rnd_mixed(1, 400, 50, 1, 0);
      "m_hit_latency": m_hit_latency();
      "m_all_hit": m_all_hit();
      "m_rekey_lookups": m_rekey_lookups();
      "m_drr_weights": m_drr_weights();
      "r1_mshr_max": r1_mshr_max();
      "r2_victim_hazard": r2_victim_hazard();
      "r5_merge_after_fill": r5_merge_after_fill();
      "r4_fill_error_capacity": r4_fill_error_capacity();
      "r3_tag_uncorrectable": r3_tag_uncorrectable();
      "r9_port_bandwidth": r9_port_bandwidth();
      "r11_write_order": r11_write_order();
      "r12_write_hit_throughput": r12_write_hit_throughput();
      "s2_reassign_under_traffic": s2_reassign_under_traffic();
      "s3_noninterference": s3_noninterference();
      "s5_enqueue_fair": s5_enqueue_fair();
      "x_stalled_master": x_stalled_master();
      "chisq_victims": chisq_victims(480);
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask
endclass
