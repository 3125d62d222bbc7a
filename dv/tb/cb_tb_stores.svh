// CROSSBAR AND WRITEBACK-BUFFER STORE ERRORS
class cb_store_tests extends cb_error_tests;
  localparam int unsigned KindXbar = 7;
  localparam int unsigned StoreRequest = 0;
  localparam int unsigned StoreRouting = 1;
  localparam int unsigned StoreRelease = 2;
  localparam int unsigned StoreWdata = 3;
  localparam int unsigned StoreResponse = 4;
  localparam int unsigned RequestLsb = 3;  // request codeword in bits 114:0
  localparam int unsigned RoutingLsb = 118;  // routing codeword in bits 134:115
  localparam int unsigned QueueRows = 32;  // queue RAM rows per partition
  localparam int unsigned HoldLatency = 1500;

  function new(cb_env env);
    super.new(env);
  endfunction

  // PATHS
  function string queue_ram(int slice);
    return $sformatf("u_xbar.g_slice[%0d].u_slice.u_queue_ram", slice);
  endfunction

  function string release_ram(int slice);
    return $sformatf("u_xbar.g_slice[%0d].u_slice.u_release_ram", slice);
  endfunction

  function string wdata_ram(int slice, int port);
    return $sformatf("u_xbar.g_slice[%0d].u_slice.g_port[%0d].u_wbuf.u_ram", slice, port);
  endfunction

  function string return_ram(int slice);
    return $sformatf("u_xbar.u_ret.g_slice[%0d].u_ram", slice);
  endfunction

  function string writeback_ram(int slice);
    return $sformatf("g_slice[%0d].u_slice.u_mshr.u_wb.u_ram", slice);
  endfunction

  // Every queue row of one partition. Rows without a request are rewritten
  // whole when a request is enqueued there.
  function void inject_partition_rows(string path, int pid, int lsb, int count);
    for (int position = 0; position < int'(env.cfg.PartQueueDepth); position++) begin
      inject_at(path, pid * QueueRows + position, flips(lsb, count));
    end
  endfunction

  // HOLDING A REQUEST IN ITS QUEUE
  // With MSHR_MAX at 1 and the partition's one MSHR waiting for a slow fill,
  // its next miss in that slice retries and stays queued. The holder's fill
  // comes when the latency is put back.
  task hold_partition(int pid, int cluster, int slice, ref bit [41:0] cursor,
                      output cb_burst holder);
    bit [41:0] line = env.line_in_slice(slice, cursor);
    int        id;
    env.program_part(pid, clusters(cluster, 1), 1, 0, 1);
    env.mem[slice].latency = HoldLatency;
    holder = env.new_read(0, {line, 6'd0}, pid, 0, 6, BurstIncr, 7);
    env.send(holder);
    wait_fill_id(slice, line, id);
    env.mem[slice].latency = MemLatency;
  endtask

  task expect_xbar_log(int slice, int store, logic [31:0] where, logic [31:0] where_mask,
                       string what);
    check_log(KindXbar, slice, (32'(store) << 16) | where, 32'h0007_0000 | where_mask, what);
  endtask

  task expect_misses(int pid, int expected, string what);
    logic [31:0] value;
    env.tick(QuiesceCycles);
    env.read_counter(pid, CntRegMisses, value);
    if (value != 32'(expected)) fail($sformatf("%s: MISSES %0d, %0d expected", what, value, expected));
  endtask

  // PARTITION QUEUE AND RELEASE WORDS
  task x_queue_ecc();
    bit [41:0]   cursor = 42'h2a0_0000;
    bit [41:0]   corrected_line, refused_line, around_line;
    bit [63:0]   word1 = 64'h0000_0000_0000_ff00;
    int          corrected = 0;
    int          uncorrectable = 0;
    cb_burst     holder, waiting;
    env.bring_up();
    env.reg_write(RegIrqEnable, 32'h1 << IrqUncorr);

    // one bit in the request part is corrected, and the request proceeds
    hold_partition(2, 1, 1, cursor, holder);
    corrected_line = env.line_in_slice(1, cursor);
    waiting = env.new_read(1, {corrected_line, 6'd0}, 2);
    env.send(waiting);
    env.tick(60);
    inject_partition_rows(queue_ram(1), 2, RequestLsb, 1);
    inject_settle();
    env.wait_done(holder, 4000);
    env.wait_done(waiting);
    if (waiting.any_error) fail("request with a corrected queue word not answered OKAY");
    expect_counts(corrected, uncorrectable, 1, 1 << 20, 0, 0, "after a corrected queue word");

    // two bits in the request part: refused at K
    hold_partition(2, 1, 1, cursor, holder);
    refused_line = env.line_in_slice(1, cursor);
    expect_uncorr[refused_line] = 1;
    waiting = env.new_read(1, {refused_line, 6'd0}, 2);
    env.send(waiting);
    env.tick(60);
    inject_partition_rows(queue_ram(1), 2, RequestLsb, 2);
    inject_settle();
    env.wait_done(waiting);
    if (waiting.error_beats != 1 || waiting.resp_seen != RespSlvErr) begin
      fail($sformatf("read with an uncorrectable request part: R %0d, SLVERR expected", waiting.resp_seen));
    end
    env.wait_done(holder, 4000);
    if (env.mem[1].line_reads.exists(refused_line)) fail("request with an uncorrectable request part read memory");
    expect_xbar_log(1, StoreRequest, 32'h2 << 8, 32'h0000_0f00, "uncorrectable request part");
    expect_counts(corrected, uncorrectable, 0, 1 << 20, 1, 1, "after an uncorrectable request part");
    expect_misses(2, 4, "after one refused request and three misses");
    expect_uncorr.delete(refused_line);
    clear_log();

    // two bits in the release word of a waiting write-around
    hold_partition(2, 1, 1, cursor, holder);
    around_line = env.line_in_slice(1, cursor);
    waiting = env.new_write(1, {around_line, 6'd0}, 2);
    waiting.wstrb[0] = word1;
    env.send(waiting);
    env.tick(60);
    inject_partition_rows(release_ram(1), 2, 2, 2);
    inject_settle();
    env.wait_done(holder, 4000);
    env.wait_done(waiting);
    if (waiting.resp_seen != RespOkay) fail($sformatf("write-around with a damaged release word: B %0d, OKAY expected", waiting.resp_seen));
    if (!env.mem[1].line_writes.exists(around_line)) fail("write-around with a damaged release word not written");
    expect_xbar_log(1, StoreRelease, 32'h2 << 8, 32'h0000_0f00, "uncorrectable release word");
    expect_counts(corrected, uncorrectable, 0, 1 << 20, 1, 1, "after an uncorrectable release word");
  endtask

  // The routing part is kept twice, so a request whose routing part is
  // uncorrectable is still answered, with SLVERR, and the port's later reads
  // with its ID follow it
  task x_queue_routing();
    bit [41:0] cursor = 42'h2b0_0000;
    bit [41:0] lost_line, behind_line;
    cb_burst   holder, lost, behind;
    env.bring_up();
    env.reg_write(RegIrqEnable, 32'h1 << IrqUncorr);
    hold_partition(3, 2, 2, cursor, holder);
    lost_line = env.line_in_slice(2, cursor);
    behind_line = env.line_in_slice(3, cursor);
    expect_uncorr[lost_line] = 1;
    lost = env.new_read(2, {lost_line, 6'd0}, 3, 0, 6, BurstIncr, 5);
    env.send(lost);
    env.tick(60);
    inject_partition_rows(queue_ram(2), 3, RoutingLsb, 2);
    inject_settle();
    behind = env.new_read(2, {behind_line, 6'd0}, 3, 0, 6, BurstIncr, 5);
    env.send(behind);
    env.wait_done(holder, 4000);
    env.wait_done(lost, 4000);
    env.wait_done(behind, 4000);
    if (!lost.done) fail("read with an uncorrectable routing part not answered");
    else if (lost.error_beats != 1 || lost.resp_seen != RespSlvErr) begin
      fail($sformatf("read with an uncorrectable routing part answered %0d, SLVERR expected", lost.resp_seen));
    end
    if (!behind.done) fail("read behind one with a lost routing part and the same ID not answered");
    else if (behind.any_error || behind.t_done < lost.t_done) begin
      fail($sformatf("read behind the refused one answered %0d at cycle %0d, the refused one at %0d",
                     behind.resp_seen, behind.t_done, lost.t_done));
    end
    if (env.mem[2].line_reads.exists(lost_line)) fail("request with an uncorrectable routing part read memory");
    expect_xbar_log(2, StoreRouting, 32'h3 << 8, 32'h0000_0f00, "uncorrectable routing part");
    check_global(RegEccUncorrCount, 1, "ECC_UNCORR_COUNT after an uncorrectable routing part");
    expect_uncorr.delete(lost_line);
    env.reset_dut();
    env.bring_up();
    env.program_part(3, clusters(2, 1));
    expect_read(2, lost_line, 3, 0, "read of the lost line after reset");
  endtask

  // WRITE-DATA SLOTS
  task x_wdata_ecc();
    bit [41:0]   cursor = 42'h2c0_0000;
    bit [41:0]   corrected_line, refused_line;
    bit [63:0]   word3 = 64'h0000_00ff_0000_0000;
    int          corrected = 0;
    int          uncorrectable = 0;
    cb_burst     holder, waiting;
    env.bring_up();
    env.reg_write(RegIrqEnable, 32'h1 << IrqUncorr);

    // one bit: the write proceeds with its own data
    hold_partition(4, 1, 3, cursor, holder);
    corrected_line = env.line_in_slice(3, cursor);
    waiting = env.new_write(2, {corrected_line, 6'd0}, 4);
    waiting.wstrb[0] = word3;
    env.send(waiting);
    env.tick(60);
    for (int slot = 0; slot < int'(env.cfg.WdataSlots); slot++) begin
      inject_at(wdata_ram(3, 2), slot, flips(DataCodeword * 3 + 3, 1));
    end
    inject_settle();
    env.wait_done(holder, 4000);
    env.wait_done(waiting);
    if (waiting.resp_seen != RespOkay) fail($sformatf("write with a corrected data word: B %0d, OKAY expected", waiting.resp_seen));
    expect_read(1, corrected_line, 4, 0, "read after a write with a corrected data word");
    expect_counts(corrected, uncorrectable, 1, 1 << 20, 0, 0, "after a corrected write-data word");

    // two bits: refused at K, nothing written
    hold_partition(4, 1, 3, cursor, holder);
    refused_line = env.line_in_slice(3, cursor);
    expect_uncorr[refused_line] = 1;
    waiting = env.new_write(2, {refused_line, 6'd0}, 4);
    waiting.wstrb[0] = word3;
    env.send(waiting);
    env.tick(60);
    for (int slot = 0; slot < int'(env.cfg.WdataSlots); slot++) begin
      inject_at(wdata_ram(3, 2), slot, flips(DataCodeword * 3 + 3, 2));
    end
    inject_settle();
    env.wait_done(waiting);
    if (waiting.resp_seen != RespSlvErr) fail($sformatf("write with an uncorrectable data word: B %0d, SLVERR expected", waiting.resp_seen));
    env.wait_done(holder, 4000);
    expect_uncorr.delete(refused_line);
    cbm_drop_line(longint'(refused_line));
    if (env.mem[3].line_writes.exists(refused_line)) fail("write with an uncorrectable data word reached memory");
    expect_xbar_log(3, StoreWdata, 32'h2 << 12, 32'h0000_3000, "uncorrectable write-data word");
    expect_counts(corrected, uncorrectable, 0, 1 << 20, 1, 1 << 20, "after an uncorrectable write-data word");
    expect_misses(4, 5, "after one refused write and four misses");
    expect_read(1, refused_line, 4, 0, "read after a refused write");
  endtask

  // RETURN QUEUES
  // A response waits in a return queue while its port takes other slices'
  // lines. Memory holds every slice's fill until one cycle, so each slice
  // answers a miss and a read merged into it on port 0 at once. A flip lands
  // in the cycle after a response is stored, so it reaches the responses
  // that wait, and the tries go on until one line is answered SLVERR.
  task x_return_ecc();
    bit [41:0] cursor = 42'h2d0_0000;
    int        damaged = 0;
    int        tries = 0;
    cb_burst   reads[$];
    env.bring_up();
    env.reg_write(RegIrqEnable, 32'h1 << IrqUncorr);
    env.program_part(5, clusters(2, 1));
    while (damaged == 0 && tries < 8) begin
      reads.delete();
      foreach (env.mem[slice]) env.mem[slice].stall_until = env.now + 200;
      for (int slice = 0; slice < NumSlices; slice++) begin
        bit [41:0] line = env.line_in_slice(slice, cursor);
        expect_uncorr[line] = 1;
        reads.push_back(env.new_read(0, {line, 6'd0}, 5, 0, 6, BurstIncr, 2 * slice));
        reads.push_back(env.new_read(0, {line, 6'd0}, 5, 0, 6, BurstIncr, 2 * slice + 1));
      end
      foreach (reads[i]) env.send(reads[i]);
      for (int slice = 0; slice < NumSlices; slice++) begin
        for (int position = 0; position < int'(env.cfg.RetQueueDepth); position++) begin
          inject_at(return_ram(slice), position, flips(DataCodeword * 4 + 3, 2), 1);
        end
      end
      foreach (reads[i]) begin
        env.wait_done(reads[i]);
        damaged += reads[i].error_beats;
      end
      tries++;
    end
    expect_uncorr.delete();
    figure = $sformatf("%0d of 8 reads answered SLVERR at try %0d", damaged, tries);
    if (damaged == 0) begin
      fail($sformatf("no response waited in a return queue in %0d tries", tries));
    end else begin
      expect_xbar_log(-1, StoreResponse, 32'h0, 32'h0000_3000, "uncorrectable return-queue word");
    end
  endtask

  // WRITEBACK BUFFER
  // Memory holds AWREADY low, write-arounds of a partition without clusters
  // fill the memory port's write queue, and a CLEAN of the partition then
  // sends its dirty lines, so the buffer fills and its victims wait in the
  // RAM. Every entry is flipped then, and the words are checked on the lines
  // that the memory port takes.
  task clean_through_buffer(bit [41:0] lines[$], int pid, int count, ref bit [41:0] cursor,
                            output int found, output logic [31:0] where);
    bit [511:0] in_memory, expected;
    bit [511:0] other_words = ~(512'hffff_ffff_ffff_ffff << 384);
    bit         ok;
    int         slice = slice_of_line(lines[0]);
    foreach (lines[i]) begin
      while (env.up[i % NumPorts].outstanding >= 4) env.tick();
      env.send(env.new_write(i % NumPorts, {lines[i], 6'd0}, pid));
    end
    env.wait_idle();
    clear_log();
    env.mem[slice].aw_ready_pct = 0;
    for (int i = 0; i < int'(env.cfg.NumMshr); i++) begin
      env.send(env.new_write(i % NumPorts, {env.line_in_slice(slice, cursor), 6'd0}, 7, 0, 6,
                             BurstIncr, 4 + i / NumPorts));
    end
    env.tick(200);
    maint(OpClean, ScopePartition, '0, pid, 0, 0, 0, ok);
    env.tick(600);
    for (int entry = 0; entry < int'(env.cfg.NumWb); entry++) begin
      inject_at(writeback_ram(slice), entry, flips(DataCodeword * 6 + 3, count));
    end
    inject_settle();
    env.mem[slice].aw_ready_pct = 100;
    wait_maint();
    env.tick(QuiesceCycles);
    env.reg_read(RegErrInfo + 12'h4, where);
    found = 0;
    foreach (lines[i]) begin
      cbm_mem_read(longint'(lines[i]), in_memory);
      cbm_line_value(longint'(lines[i]), expected);
      if (in_memory != expected) found++;
      if (count == 1 && in_memory != expected) begin
        fail($sformatf("line 0x%011h written back from a corrected word differs in memory", lines[i]));
      end
      if ((in_memory & other_words) != (expected & other_words)) begin
        fail($sformatf("line 0x%011h written back with a damaged word differs outside that word", lines[i]));
      end
    end
  endtask

  task e_wb_buffer_ecc();
    bit [41:0]   cursor = 42'h2e0_0000;
    bit [41:0]   lines[$];
    logic [31:0] where;
    int          found;
    int          corrected = 0;
    int          uncorrectable = 0;
    int          listed[$];
    env.bring_up();
    env.reg_write(RegIrqEnable, 32'h1 << IrqUncorr);
    env.program_part(6, clusters(3, 1));
    lines_of_slice(1, 16, cursor, lines);
    fill(lines, 6);

    // one bit: corrected in every line sent
    clean_through_buffer(lines, 6, 1, cursor, found, where);
    expect_counts(corrected, uncorrectable, 1, int'(env.cfg.NumWb), 0, 0, "after corrected writeback words");

    // two bits: sent with the word undefined, counted and logged
    clean_through_buffer(lines, 6, 2, cursor, found, where);
    expect_counts(corrected, uncorrectable, 0, 0, 1, int'(env.cfg.NumWb), "after damaged writeback words");
    check_log(KindPoisonWb, 1, '0, '0, "damaged writeback-buffer word");
    listed = lines.find_index(line) with (32'(line) == where);
    if (listed.size() == 0) fail($sformatf("POISON_WB logged for line 0x%08h, not one of the lines cleaned", where));
    figure = $sformatf("%0d lines written back with a damaged word, %0d counted", found,
                       uncorrectable);
    foreach (lines[i]) cbm_drop_line(longint'(lines[i]));
  endtask

  // DISPATCH
  virtual task run(string name);
    case (name)
      "x_queue_ecc": x_queue_ecc();
      "x_queue_routing": x_queue_routing();
      "x_wdata_ecc": x_wdata_ecc();
      "x_return_ecc": x_return_ecc();
      "e_wb_buffer_ecc": e_wb_buffer_ecc();
      default: super.run(name);
    endcase
  endtask
endclass
