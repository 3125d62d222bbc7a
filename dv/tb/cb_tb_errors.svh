// ERROR-INJECTION TESTS
class cb_error_tests extends cb_tests;
  localparam int unsigned KindTag = 1;
  localparam int unsigned KindRptr = 2;
  localparam int unsigned KindData = 3;
  localparam int unsigned KindPoisonWb = 6;
  localparam int unsigned IrqUncorr = 3;
  localparam int unsigned DataCodeword = 72;

  function new(cb_env env);
    super.new(env);
  endfunction

  // INJECTION
  // Which free line a miss takes is not known, so a data or pointer error
  // goes into every line of the cluster. Installs overwrite the free ones.
  function bit [575:0] flips(int lsb, int count);
    bit [575:0] mask = '0;
    for (int f = 0; f < count; f++) mask[lsb+5*f] = 1'b1;
    return mask;
  endfunction

  function void inject_data(int slice, int cluster, int word, int count);
    for (int line = 0; line < env.cfg.LinesPerCluster; line++) begin
      cb_inject_t request;
      request.kind = InjectData;
      request.slice = slice;
      request.unit = cluster;
      request.addr = line;
      request.mask = flips(DataCodeword * word + 3, count);
      inject_queue.push_back(request);
    end
  endfunction

  function void inject_rptr(int slice, int cluster, int count);
    for (int line = 0; line < env.cfg.LinesPerCluster; line++) begin
      cb_inject_t request;
      request.kind = InjectRptr;
      request.slice = slice;
      request.unit = cluster;
      request.addr = line;
      request.mask = flips(2, count);
      inject_queue.push_back(request);
    end
  endfunction

  function void inject_tag(int slice, int skew, int set, int way, int count);
    cb_inject_t request;
    request.kind = InjectTag;
    request.slice = slice;
    request.unit = skew;
    request.bank = set % env.cfg.TagBanks;
    request.way = way;
    request.addr = set / env.cfg.TagBanks;
    request.mask = flips(7, count);
    inject_queue.push_back(request);
  endfunction

  task inject_settle();
    while (inject_queue.size() > 0) env.tick();
    env.tick(4);
  endtask

  // Tag set of the first install of a partition in an empty slice. Both
  // candidate sets are empty, so the tie bit of draw 0 picks the skew and
  // way 0 is taken. The index key is still the reset key of zero.
  function void first_tag_home(bit [41:0] line, int slice, int pid, bit [127:0] rand_key,
                               output int skew, output int set);
    bit [127:0] cipher;
    bit [127:0] block;
    cbm_aes128('0, {86'd0, line}, cipher);
    cbm_aes128(rand_key, {8'(pid), 8'(slice), 112'd0}, block);
    skew = int'(block[DrawTieBit]);
    set = int'((skew ? cipher[23:12] : cipher[11:0]) & 12'(env.cfg.TagSets - 1));
  endfunction

  // ERROR LOG
  task check_log(int kind, int slice, logic [31:0] where, logic [31:0] where_mask, string what);
    logic [31:0] info;
    logic [31:0] location;
    logic [31:0] irq;
    env.tick(QuiesceCycles);
    env.reg_read(RegErrInfo, info);
    env.reg_read(RegErrInfo + 12'h4, location);
    env.reg_read(RegIrqStatus, irq);
    if (!info[0] || int'(info[6:4]) != kind || int'(info[9:8]) != slice) begin
      fail($sformatf("%s: ERR_INFO 0x%08h, kind %0d from slice %0d expected", what, info, kind,
                     slice));
    end else if ((location & where_mask) != (where & where_mask)) begin
      fail($sformatf("%s: ERR_WHERE 0x%08h, 0x%08h expected under mask 0x%08h", what, location,
                     where, where_mask));
    end
    if (!irq[IrqUncorr]) fail($sformatf("%s: IRQ_STATUS.UNCORR not set", what));
  endtask

  task clear_log();
    env.reg_write(RegErrInfo, 32'h1);
    env.reg_write(RegIrqStatus, 32'h1f);
  endtask

  task check_global(logic [11:0] addr, int expected, string name);
    logic [31:0] value;
    read_global(addr, value);
    if (value != 32'(expected)) fail($sformatf("%s %0d, %0d expected", name, value, expected));
  endtask

  task expect_read(int port, bit [41:0] line, int pid, bit error, string what);
    cb_burst b = env.new_read(port, {line, 6'd0}, pid);
    env.run(b);
    if (error && (b.error_beats != 1 || b.resp_seen != RespSlvErr)) begin
      fail($sformatf("%s: read answered %0d, SLVERR expected", what, b.resp_seen));
    end
    if (!error && b.any_error) fail($sformatf("%s: read answered %0d, OKAY expected", what, b.resp_seen));
  endtask

  task expect_write(int port, bit [41:0] line, int pid, bit [63:0] strobes, bit error, string what);
    cb_burst b = env.new_write(port, {line, 6'd0}, pid);
    b.wstrb[0] = strobes;
    env.run(b);
    if (b.resp_seen != (error ? RespSlvErr : RespOkay)) begin
      fail($sformatf("%s: B %0d, %s expected", what, b.resp_seen, error ? "SLVERR" : "OKAY"));
    end
  endtask

  task check_occupancy(int pid, int expected, string what);
    check_occupancy_range(pid, expected, expected, what);
  endtask

  task check_occupancy_range(int pid, int least, int most, string what);
    logic [31:0] value;
    env.tick(QuiesceCycles);
    env.read_counter(pid, CntRegOcc, value);
    if (value < 32'(least) || value > 32'(most)) begin
      fail($sformatf("%s: OCCUPANCY %0d, %0d to %0d expected", what, value, least, most));
    end
  endtask

  // DATA WORDS
  task e_data_ecc();
    bit [41:0] cursor = 42'h1a0_0000;
    bit [41:0] good_line = env.line_in_slice(0, cursor);
    bit [41:0] bad_line = env.line_in_slice(1, cursor);
    cb_burst   b;
    env.bring_up();
    env.reg_write(RegIrqEnable, 32'h1 << IrqUncorr);
    env.program_part(1, clusters(1, 1));
    env.line_access(0, good_line, 1, KindRead, b);
    env.line_access(1, bad_line, 1, KindRead, b);
    env.tick(20);
    inject_data(0, 1, 5, 1);
    inject_data(1, 1, 0, 2);
    inject_settle();

    // a corrected word is counted by every op that reads it
    env.line_access(2, good_line, 1, KindRead, b);
    env.line_access(3, good_line, 1, KindRead, b);
    if (b.any_error) fail("read of a corrected word not answered OKAY");
    check_global(RegEccCorrCount, 2, "ECC_CORR_COUNT after two reads of a corrected word");

    // an uncorrectable word answers SLVERR and the line stays resident
    expect_uncorr[bad_line] = 1;
    env.line_access(2, bad_line, 1, KindRead, b);
    if (b.error_beats != 1 || b.resp_seen != RespSlvErr) fail("uncorrectable word read without SLVERR");
    env.line_access(3, bad_line, 1, KindRead, b);
    if (b.error_beats != 1 || b.resp_seen != RespSlvErr) fail("second read of an uncorrectable word without SLVERR");
    if (env.mem[1].line_reads[bad_line] != 1) fail("line with an uncorrectable word was fetched again");
    check_log(KindData, 1, 32'h1 << 10, 32'hffff_fc00, "uncorrectable data word");
    check_global(RegEccUncorrCount, 2, "ECC_UNCORR_COUNT after two reads of an uncorrectable word");
    if (env.sys.irq !== 1'b1) fail("irq_o low with IRQ_STATUS.UNCORR enabled and set");

    // a full-line write hit overwrites the bad word
    expect_uncorr.delete(bad_line);
    env.line_access(0, bad_line, 1, KindWrite, b, 1);
    if (b.resp_seen != RespOkay) fail("full-line write over an uncorrectable word not answered OKAY");
    env.line_access(1, bad_line, 1, KindRead, b);
    if (b.any_error) fail("read after a full-line write over an uncorrectable word failed");
    check_global(RegEccUncorrCount, 2, "ECC_UNCORR_COUNT after the line was rewritten");
    env.check_counters(1);
  endtask

  // A partial write into an uncorrectable word is answered SLVERR after the
  // check, and the line reads SLVERR until a full-line write replaces it
  task r10_poison();
    bit [41:0]   cursor = 42'h1b0_0000;
    bit [41:0]   line = env.line_in_slice(0, cursor);
    bit [41:0]   victim = env.line_in_slice(1, cursor);
    bit [63:0]   word2_half = 64'h0000_0000_000f_0000;
    cb_burst     b;
    int          pushed = 0;
    env.bring_up();
    env.reg_write(RegIrqEnable, 32'h1 << IrqUncorr);
    env.program_part(3, clusters(1, 1));
    env.line_access(0, line, 3, KindRead, b);
    env.line_access(1, victim, 3, KindRead, b);
    env.line_access(2, victim, 3, KindWrite, b, 1);
    env.tick(20);
    inject_data(0, 1, 2, 2);
    inject_data(1, 1, 2, 2);
    inject_settle();

    // merge into the bad word
    expect_uncorr[line] = 1;
    expect_write(0, line, 3, word2_half, 1, "partial write into an uncorrectable word");
    check_log(KindData, 0, 32'h1 << 10, 32'hffff_fc00, "partial write into an uncorrectable word");
    check_global(RegEccUncorrCount, 1, "ECC_UNCORR_COUNT after the partial write");

    // the bytes the write did not touch never come back as good data
    expect_read(1, line, 3, 1, "first read of the poisoned line");
    expect_read(2, line, 3, 1, "second read of the poisoned line");
    if (env.mem[0].line_reads[line] != 1) fail("poisoned line was fetched again");
    if (env.mem[0].line_writes.exists(line)) fail("poisoned line was written to memory");

    // a full-line write hit makes it good again
    expect_uncorr.delete(line);
    expect_write(3, line, 3, '1, 0, "full-line write over the poisoned line");
    expect_read(0, line, 3, 0, "read after the poison was overwritten");

    // a dirty poisoned line is written back when it is evicted, and logged
    expect_uncorr[victim] = 1;
    expect_write(1, victim, 3, word2_half, 1, "partial write into a dirty line's bad word");
    env.tick(QuiesceCycles);
    clear_log();
    while (!env.mem[1].line_writes.exists(victim) && pushed < 16 * env.cfg.LinesPerCluster) begin
      bit [41:0] fresh = env.line_in_slice(1, cursor);
      env.send(env.new_read(pushed % NumPorts, {fresh, 6'd0}, 3, 0, 6, BurstIncr, pushed % 4));
      pushed++;
      while (env.up[pushed % NumPorts].outstanding >= 2) env.tick();
    end
    env.wait_idle();
    figure = $sformatf("poisoned victim written back after %0d misses", pushed);
    if (!env.mem[1].line_writes.exists(victim)) begin
      fail($sformatf("poisoned dirty line not written back after %0d misses", pushed));
    end else begin
      check_log(KindPoisonWb, 1, 32'(victim), 32'hffff_ffff, "writeback of a poisoned line");
    end
  endtask

  // REVERSE POINTERS
  task s4_rptr_uncorr();
    bit [41:0] cursor = 42'h1c0_0000;
    bit [41:0] clean_line = env.line_in_slice(2, cursor);
    bit [41:0] dirty_line = env.line_in_slice(2, cursor);
    bit [41:0] good_line = env.line_in_slice(3, cursor);
    cb_burst   b;
    env.bring_up();
    env.reg_write(RegIrqEnable, 32'h1 << IrqUncorr);
    env.program_part(1, clusters(1, 1));
    env.line_access(0, clean_line, 1, KindRead, b);
    env.line_access(1, dirty_line, 1, KindRead, b);
    env.line_access(2, good_line, 1, KindRead, b);
    env.line_access(3, dirty_line, 1, KindWrite, b, 1);
    env.tick(20);
    inject_rptr(2, 1, 2);
    inject_rptr(3, 1, 1);
    inject_settle();

    // a corrected pointer still hits
    expect_read(0, good_line, 1, 0, "hit with a corrected reverse pointer");
    if (env.mem[3].line_reads[good_line] != 1) fail("hit with a corrected reverse pointer refetched");
    check_global(RegEccCorrCount, 1, "ECC_CORR_COUNT after a corrected reverse pointer");

    // a bad pointer drops the line and answers SLVERR
    expect_uncorr[clean_line] = 1;
    expect_read(1, clean_line, 1, 1, "hit with an uncorrectable reverse pointer");
    check_log(KindRptr, 2, 32'h1 << 10, 32'hffff_fc00, "uncorrectable reverse pointer");
    expect_uncorr.delete(clean_line);
    expect_read(2, clean_line, 1, 0, "read after the line was dropped");
    if (env.mem[2].line_reads[clean_line] != 2) fail("dropped line was not fetched again");

    // Whether the dropped data line is freed or stays allocated is open, so
    // both counts are accepted
    check_occupancy_range(1, 3, 4, "after the dropped line was installed again");

    // dirty data of a dropped line is lost, and memory's copy is returned
    expect_uncorr[dirty_line] = 1;
    expect_read(3, dirty_line, 1, 1, "dirty hit with an uncorrectable reverse pointer");
    expect_uncorr.delete(dirty_line);
    cbm_drop_line(longint'(dirty_line));
    expect_read(0, dirty_line, 1, 0, "read of a dirty line after it was dropped");
    if (env.mem[2].line_writes.exists(dirty_line)) fail("dropped dirty line was written back");
    check_global(RegEccUncorrCount, 2, "ECC_UNCORR_COUNT after two bad reverse pointers");
  endtask

  // TAGS
  task e_tag_ecc();
    bit [127:0] rand_key = 128'h3243f6a8885a308d313198a2e0370734;
    bit [41:0]  cursor = 42'h1d0_0000;
    bit [41:0]  good_line = env.line_in_slice(0, cursor);
    bit [41:0]  clean_line = env.line_in_slice(1, cursor);
    bit [41:0]  dirty_line = env.line_in_slice(2, cursor);
    int         skew, set;
    cb_burst    b;
    env.wait_init();
    env.firmware_keys(128'h1, rand_key);
    env.reg_write(RegIrqEnable, 32'h1 << IrqUncorr);
    env.program_part(2, clusters(2, 1));
    env.line_access(0, good_line, 2, KindRead, b);
    env.line_access(1, clean_line, 2, KindRead, b);
    env.line_access(2, dirty_line, 2, KindRead, b);
    env.line_access(3, dirty_line, 2, KindWrite, b, 1);
    env.tick(20);
    first_tag_home(good_line, 0, 2, rand_key, skew, set);
    inject_tag(0, skew, set, 0, 1);
    first_tag_home(dirty_line, 2, 2, rand_key, skew, set);
    inject_tag(2, skew, set, 0, 2);
    first_tag_home(clean_line, 1, 2, rand_key, skew, set);
    inject_tag(1, skew, set, 0, 2);
    inject_settle();

    // a corrected tag still hits
    expect_read(0, good_line, 2, 0, "hit on a corrected tag");
    if (env.mem[0].line_reads[good_line] != 1) fail("hit on a corrected tag refetched the line");
    check_global(RegEccCorrCount, 1, "ECC_CORR_COUNT after one lookup of a corrected tag");

    // a lookup that misses beside an uncorrectable entry is refused and allocates nothing
    expect_uncorr[clean_line] = 1;
    expect_read(1, clean_line, 2, 1, "lookup of an uncorrectable tag");
    if (env.mem[1].line_reads[clean_line] != 1) fail("refused lookup fetched the line");
    check_log(KindTag, 1, (32'(skew) << 16) | (32'(set) << 4), 32'h0001_ffff, "uncorrectable tag");
    check_occupancy(2, 3, "after a refused lookup beside an uncorrectable tag");
    expect_read(2, clean_line, 2, 1, "second lookup of the same sets");
    if (env.mem[1].line_reads[clean_line] != 1) fail("second refused lookup fetched the line");
    expect_uncorr.delete(clean_line);

    // a dirty line behind a bad tag is refused, never read as memory's older copy
    clear_log();
    expect_uncorr[dirty_line] = 1;
    expect_read(3, dirty_line, 2, 1, "lookup of a dirty line with an uncorrectable tag");
    if (env.mem[2].line_reads[dirty_line] != 1) fail("dirty line behind a bad tag was fetched again");
    check_log(KindTag, 2, '0, '0, "uncorrectable tag of a dirty line");
    expect_uncorr.delete(dirty_line);
  endtask

  // MSHR LINE BUFFERS
  // MSHR index of the fill of a line, from its memory ARID
  task wait_fill_id(int slice, bit [41:0] line, output int id);
    longint start = env.now;
    id = -1;
    while (id < 0 && env.now - start < 20_000) begin
      foreach (env.mem[slice].reads[i]) begin
        if (env.mem[slice].reads[i].line == line) id = int'(env.mem[slice].reads[i].id);
      end
      env.tick();
    end
    if (id < 0) fail($sformatf("no fill of line 0x%011h in slice %0d", line, slice));
  endtask

  // The fill buffer is written by the R beat, and a read waiting in the MSHR
  // is answered from it a few cycles later, so the flip is armed ahead and
  // made between clock edges right after the handshake.
  task inject_fill(int slice, bit [41:0] line, int word, int count);
    cb_inject_t request;
    int         id;
    wait_fill_id(slice, line, id);
    request.kind = InjectFill;
    request.slice = slice;
    request.addr = id;
    request.mask = flips(DataCodeword * word + 3, count);
    fill_armed.push_back(request);
    while (env.mem[slice].line_in_flight(line)) env.tick();
  endtask

  function void inject_buffers(inject_kind_e kind, int slice, int word, int count);
    for (int id = 0; id < env.cfg.NumMshr; id++) begin
      cb_inject_t request;
      request.kind = kind;
      request.slice = slice;
      request.addr = id;
      request.mask = flips(DataCodeword * word + 3, count);
      inject_queue.push_back(request);
    end
  endfunction

  // Rewriting WR_TOKENS through 0 empties the bucket, so the partition's
  // next memory write waits about 256 cycles in its MSHR buffer
  task hold_writes(int pid);
    env.reg_write(part_cfg_addr(pid, PartTokens), 32'd0);
    env.reg_write(part_cfg_addr(pid, PartTokens), {7'd0, 9'd1, 16'd0});
  endtask

  // ECC counts against the last ones read, which are then updated
  task expect_counts(ref int corrected, ref int uncorrectable, input int corrected_added,
                     int corrected_most, int uncorrectable_added, int uncorrectable_most,
                     string what);
    logic [31:0] corr_now, uncorr_now;
    read_global(RegEccCorrCount, corr_now);
    env.reg_read(RegEccUncorrCount, uncorr_now);
    if (int'(corr_now) < corrected + corrected_added || int'(corr_now) > corrected + corrected_most) begin
      fail($sformatf("%s: ECC_CORR_COUNT %0d, %0d to %0d expected", what, corr_now,
                     corrected + corrected_added, corrected + corrected_most));
    end
    if (int'(uncorr_now) < uncorrectable + uncorrectable_added ||
        int'(uncorr_now) > uncorrectable + uncorrectable_most) begin
      fail($sformatf("%s: ECC_UNCORR_COUNT %0d, %0d to %0d expected", what, uncorr_now,
                     uncorrectable + uncorrectable_added, uncorrectable + uncorrectable_most));
    end
    corrected = int'(corr_now);
    uncorrectable = int'(uncorr_now);
  endtask

  // A dirty capacity victim of slice 2 leaves through the victim buffer of
  // its miss while the partition waits for a write token. A miss may draw a
  // clean victim, so misses go on until a dirty line of the list is written.
  task victim_through_buffer(bit [41:0] dirty[$], inout bit [41:0] cursor, input int word, int count,
                             output bit [41:0] victim);
    longint written[bit [41:0]];
    victim = '1;
    foreach (dirty[i]) begin
      written[dirty[i]] = env.mem[2].line_writes.exists(dirty[i]) ? env.mem[2].line_writes[dirty[i]] : 0;
    end
    for (int attempt = 0; attempt < 8 && victim == '1; attempt++) begin
      bit [41:0] fresh = env.line_in_slice(2, cursor);
      cb_burst   b = env.new_read(3, {fresh, 6'd0}, 3);
      int        id;
      hold_writes(3);
      env.send(b);
      wait_fill_id(2, fresh, id);
      env.tick(20);
      inject_buffers(InjectVictim, 2, word, count);
      env.wait_done(b);
      for (int cycle = 0; cycle < 1000 && victim == '1; cycle++) begin
        foreach (dirty[i]) begin
          if (env.mem[2].line_writes.exists(dirty[i]) && env.mem[2].line_writes[dirty[i]] > written[dirty[i]]) begin
            victim = dirty[i];
          end
        end
        env.tick();
      end
      env.wait_idle();
    end
    if (victim == '1) fail("no dirty victim written back after eight misses");
  endtask

  task e_mshr_ecc();
    bit [41:0] cursor = 42'h1e0_0000;
    bit [41:0] corrected_line = env.line_in_slice(0, cursor);
    bit [41:0] poisoned_line = env.line_in_slice(1, cursor);
    bit [41:0] around_line = env.line_in_slice(3, cursor);
    bit [41:0] dirty[$];
    bit [41:0] victim;
    bit [63:0] word2 = 64'h0000_0000_00ff_0000;
    int        written_back[$];
    int        corrected = 0;
    int        uncorrectable = 0;
    cb_burst   b;
    env.bring_up();
    env.reg_write(RegIrqEnable, 32'h1 << IrqUncorr);
    env.program_part(1, clusters(1, 1));
    env.program_part(3, clusters(2, 1));

    // fill buffer, one bit
    b = env.new_read(0, {corrected_line, 6'd0}, 1);
    env.send(b);
    inject_fill(0, corrected_line, 4, 1);
    env.wait_done(b);
    if (b.any_error) fail("read of a fill with a corrected word not answered OKAY");
    expect_read(1, corrected_line, 1, 0, "hit on a line installed from a corrected fill");
    expect_counts(corrected, uncorrectable, 1, 2, 0, 0, "after a corrected fill word");

    // fill buffer, two bits: the read and every later read get SLVERR
    expect_uncorr[poisoned_line] = 1;
    b = env.new_read(0, {poisoned_line, 6'd0}, 1);
    env.send(b);
    inject_fill(1, poisoned_line, 6, 2);
    env.wait_done(b);
    if (b.error_beats != 1 || b.resp_seen != RespSlvErr) fail("read of a damaged fill without SLVERR");
    check_log(KindData, 1, 32'h1 << 10, 32'hffff_fc00, "uncorrectable fill word");
    expect_counts(corrected, uncorrectable, 0, 0, 1, 2, "after an uncorrectable fill word");
    expect_read(2, poisoned_line, 1, 1, "hit on a line installed from a damaged fill");
    if (env.mem[1].line_reads[poisoned_line] != 1) fail("line installed poisoned was fetched again");
    expect_counts(corrected, uncorrectable, 0, 0, 1, 1, "after a read of the poisoned line");
    expect_uncorr.delete(poisoned_line);
    clear_log();

    // write buffer of a write-around, one bit, then two
    hold_writes(2);
    b = env.new_write(1, {around_line, 6'd0}, 2);
    b.wstrb[0] = word2;
    env.send(b);
    env.tick(100);
    inject_buffers(InjectWbuf, 3, 2, 1);
    env.wait_done(b, 2000);
    if (b.resp_seen != RespOkay) fail("write-around with a corrected word not answered OKAY");
    expect_read(2, around_line, 2, 0, "read-through after a corrected write-around");
    expect_counts(corrected, uncorrectable, 1, 1, 0, 0, "after a corrected write-around");
    expect_uncorr[around_line] = 1;
    hold_writes(2);
    b = env.new_write(1, {around_line, 6'd0}, 2);
    b.wstrb[0] = word2;
    env.send(b);
    env.tick(100);
    inject_buffers(InjectWbuf, 3, 2, 2);
    env.wait_done(b, 2000);
    if (b.resp_seen != RespSlvErr) fail($sformatf("write-around with a damaged word: B %0d, SLVERR expected", b.resp_seen));
    if (env.mem[3].line_writes[around_line] != 2) fail("damaged write-around not sent to memory");
    check_log(KindPoisonWb, 3, 32'(around_line), 32'hffff_ffff, "write-around of a damaged word");
    expect_counts(corrected, uncorrectable, 0, 0, 1, 1, "after a damaged write-around");
    expect_uncorr.delete(around_line);
    cbm_drop_line(longint'(around_line));
    clear_log();

    // victim buffer, one bit, then two
    lines_of_slice(2, int'(env.cfg.LinesPerCluster), cursor, dirty);
    foreach (dirty[i]) begin
      env.line_access(i % NumPorts, dirty[i], 3, KindRead, b);
      env.line_access(i % NumPorts, dirty[i], 3, KindWrite, b);
    end
    victim_through_buffer(dirty, cursor, 5, 1, victim);
    expect_read(0, victim, 3, 0, "read of a victim written back from a corrected word");

    // the read evicts another line, whose writeback waits for a token
    env.tick(600);
    expect_counts(corrected, uncorrectable, 1, 1, 0, 0, "after a corrected victim word");
    written_back = dirty.find_first_index(line) with (line == victim);
    if (written_back.size() > 0) dirty.delete(written_back[0]);
    victim_through_buffer(dirty, cursor, 5, 2, victim);
    check_log(KindPoisonWb, 2, 32'(victim), 32'hffff_ffff, "writeback of a damaged victim word");
    expect_counts(corrected, uncorrectable, 0, 0, 1, 1, "after a damaged victim word");
    cbm_drop_line(longint'(victim));
  endtask

  // DISPATCH
  virtual task run(string name);
    case (name)
      "e_data_ecc": e_data_ecc();
      "e_tag_ecc": e_tag_ecc();
      "r10_poison": r10_poison();
      "s4_rptr_uncorr": s4_rptr_uncorr();
      "e_mshr_ecc": e_mshr_ecc();
      default: super.run(name);
    endcase
  endtask
endclass
