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

  // A pointer copied from another resident line of the same cluster is a
  // valid codeword naming that line's tag, whatever the code and the layout.
  function void copy_rptr(int slice, int cluster, int line, int source);
    cb_inject_t request;
    request.kind = InjectRptrCopy;
    request.slice = slice;
    request.unit = cluster;
    request.addr = line;
    request.source = source;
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
  // A slice of -1 accepts a report from any slice
  task check_log(int kind, int slice, logic [31:0] where, logic [31:0] where_mask, string what);
    logic [31:0] info;
    logic [31:0] location;
    logic [31:0] irq;
    env.tick(QuiesceCycles);
    env.reg_read(RegErrInfo, info);
    env.reg_read(RegErrInfo + 12'h4, location);
    env.reg_read(RegIrqStatus, irq);
    if (!info[0] || int'(info[6:4]) != kind || (slice >= 0 && int'(info[9:8]) != slice)) begin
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

  // A hit whose pointer names another resident tag drops its own line and
  // leaves the named one alone. One cluster per slice makes the first two
  // installs take data lines 0 and 1.
  task s4_rptr_mismatch();
    bit [41:0] cursor = 42'h1c8_0000;
    bit [41:0] clean_line = env.line_in_slice(2, cursor);
    bit [41:0] named_dirty = env.line_in_slice(2, cursor);
    bit [41:0] dirty_line = env.line_in_slice(3, cursor);
    bit [41:0] named_clean = env.line_in_slice(3, cursor);
    bit [63:0] word3_half = 64'h0000_000f_0000_0000;
    cb_burst   b;
    env.bring_up();
    env.reg_write(RegIrqEnable, 32'h1 << IrqUncorr);
    env.program_part(1, clusters(1, 1));
    env.line_access(0, clean_line, 1, KindRead, b);
    env.line_access(1, named_dirty, 1, KindRead, b);
    env.line_access(2, named_dirty, 1, KindWrite, b);
    env.line_access(3, dirty_line, 1, KindRead, b);
    env.line_access(0, named_clean, 1, KindRead, b);
    env.line_access(1, dirty_line, 1, KindWrite, b);
    env.tick(20);
    copies_unchanged = 0;
    copy_rptr(2, 1, 0, 1);
    copy_rptr(3, 1, 0, 1);
    inject_settle();
    if (copies_unchanged != 0) fail("data lines 0 and 1 hold equal reverse pointers, nothing injected");

    // read hit on a clean line whose pointer names a dirty line
    expect_uncorr[clean_line] = 1;
    expect_read(2, clean_line, 1, 1, "read hit whose reverse pointer names another tag");
    expect_uncorr.delete(clean_line);
    check_log(KindRptr, 2, 32'h1 << 10, 32'h0000_ffff, "read hit with a mismatched reverse pointer");
    check_global(RegEccUncorrCount, 1, "ECC_UNCORR_COUNT after one pointer mismatch");
    if (env.sys.irq !== 1'b1) fail("irq_o low after a pointer mismatch with IRQ_ENABLE.UNCORR set");
    check_occupancy(1, 3, "after a line was dropped for a pointer mismatch");
    expect_read(3, named_dirty, 1, 0, "read of the line that the bad pointer named");
    if (env.mem[2].line_reads[named_dirty] != 1) fail("line named by the bad pointer was fetched again");
    if (env.mem[2].line_writes.exists(named_dirty)) fail("line named by the bad pointer was written back");
    expect_read(0, clean_line, 1, 0, "read after the mismatched line was dropped");
    if (env.mem[2].line_reads[clean_line] != 2) fail("line dropped for a pointer mismatch was not fetched again");
    check_occupancy(1, 4, "after the dropped line was installed again");
    clear_log();

    // partial write hit on a dirty line whose pointer names a clean line
    expect_uncorr[dirty_line] = 1;
    expect_write(1, dirty_line, 1, word3_half, 1, "partial write hit whose reverse pointer names another tag");
    expect_uncorr.delete(dirty_line);
    cbm_drop_line(longint'(dirty_line));
    check_log(KindRptr, 3, 32'h1 << 10, 32'h0000_ffff, "write hit with a mismatched reverse pointer");
    check_global(RegEccUncorrCount, 2, "ECC_UNCORR_COUNT after two pointer mismatches");
    expect_read(2, named_clean, 1, 0, "read of the clean line that the bad pointer named");
    if (env.mem[3].line_reads[named_clean] != 1) fail("clean line named by the bad pointer was fetched again");
    expect_read(3, dirty_line, 1, 0, "read of a dirty line dropped for a pointer mismatch");
    if (env.mem[3].line_reads[dirty_line] != 2) fail("dirty line dropped for a pointer mismatch was not fetched again");
    if (env.mem[3].line_writes.exists(dirty_line)) fail("dirty line dropped for a pointer mismatch was written back");
    check_global(RegEccCorrCount, 0, "ECC_CORR_COUNT after pointer mismatches");
    check_occupancy(1, 4, "after the dropped dirty line was installed again");
  endtask

  // The Errors rule answers a hit with a mismatched pointer SLVERR, and a
  // full-line write hit is otherwise acknowledged at commit, before the
  // pointer is read. The line is dropped either way, so an OKAY loses data.
  task s4_rptr_mismatch_full_write();
    bit [41:0] cursor = 42'h1cc_0000;
    bit [41:0] line = env.line_in_slice(1, cursor);
    bit [41:0] named = env.line_in_slice(1, cursor);
    cb_burst   b;
    env.bring_up();
    env.reg_write(RegIrqEnable, 32'h1 << IrqUncorr);
    env.program_part(1, clusters(1, 1));
    env.line_access(0, line, 1, KindRead, b);
    env.line_access(1, named, 1, KindRead, b);
    env.tick(20);
    copies_unchanged = 0;
    copy_rptr(1, 1, 0, 1);
    inject_settle();
    if (copies_unchanged != 0) fail("data lines 0 and 1 hold equal reverse pointers, nothing injected");
    expect_uncorr[line] = 1;
    b = env.new_write(2, {line, 6'd0}, 1);
    env.run(b);
    expect_uncorr.delete(line);
    if (b.resp_seen != RespSlvErr) begin
      fail($sformatf("full-line write hit whose reverse pointer names another tag: B %0d, SLVERR expected", b.resp_seen));
    end else begin
      cbm_drop_line(longint'(line));
    end
    check_log(KindRptr, 1, 32'h1 << 10, 32'h0000_ffff, "full-line write hit with a mismatched reverse pointer");
    check_global(RegEccUncorrCount, 1, "ECC_UNCORR_COUNT after a full-line write hit with a mismatched pointer");
    expect_read(3, line, 1, 0, "read after a full-line write hit with a mismatched pointer");
    expect_read(0, named, 1, 0, "read of the line that the bad pointer named");
    if (env.mem[1].line_reads[named] != 1) fail("line named by the bad pointer was fetched again");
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

  // One request to the RAM wrapper at a path below the design. A path with
  // no RAM model fails the test, because the error could not be injected.
  function void inject_at(string below_top, int addr, bit [575:0] mask, bit after_write = 0);
    cb_inject_t request;
    request.kind = InjectAt;
    request.path = ram_path(below_top);
    request.addr = addr;
    request.mask = mask;
    request.after_write = after_write;
    if (!ram_models.exists(request.path)) begin
      fail($sformatf("no RAM model at %s", below_top));
      return;
    end
    inject_queue.push_back(request);
  endfunction

  function string mshr_buffer(int slice, string buffer);
    return $sformatf("g_slice[%0d].u_slice.u_mshr.u_buf.%s", slice, buffer);
  endfunction

  // The fill buffer is written by the R beat, so the flip is armed for that
  // write and lands one cycle after it
  task inject_fill(int slice, bit [41:0] line, int word, int count);
    int id;
    wait_fill_id(slice, line, id);
    inject_at(mshr_buffer(slice, "u_fill_ram"), id, flips(DataCodeword * word + 3, count), 1);
    while (env.mem[slice].line_in_flight(line)) env.tick();
  endtask

  function void inject_buffers(string buffer, int slice, int word, int count);
    for (int id = 0; id < env.cfg.NumMshr; id++) begin
      inject_at(mshr_buffer(slice, buffer), id, flips(DataCodeword * word + 3, count));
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
      inject_buffers("u_victim_ram", 2, word, count);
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
    cb_burst   b, merged, late;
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

    // fill buffer, two bits. The allocating read may take its answer before
    // the flip lands, and is then data-checked. A read sent at the fill gets
    // SLVERR from the MSHR or from the poisoned line, and a write merged
    // into the MSHR away from the bad word keeps its OKAY.
    expect_uncorr[poisoned_line] = 1;
    b = env.new_read(0, {poisoned_line, 6'd0}, 1);
    merged = env.new_write(3, {poisoned_line, 6'd0}, 1);
    merged.wstrb[0] = 64'hff;
    env.send(b);
    env.tick(4);
    env.send(merged);
    inject_fill(1, poisoned_line, 6, 2);
    late = env.new_read(1, {poisoned_line, 6'd0}, 1);
    env.send(late);
    env.wait_done(b);
    env.wait_done(merged);
    env.wait_done(late);
    if (late.error_beats != 1 || late.resp_seen != RespSlvErr) fail("read after a damaged fill without SLVERR");
    if (merged.resp_seen != RespOkay) fail($sformatf("write merged beside a damaged fill word: B %0d, OKAY expected", merged.resp_seen));
    check_log(KindData, 1, 32'h1 << 10, 32'hffff_fc00, "uncorrectable fill word");
    expect_counts(corrected, uncorrectable, 0, 0, 2, 3, "after an uncorrectable fill word");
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
    inject_buffers("u_wbuf_ram", 3, 2, 1);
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
    inject_buffers("u_wbuf_ram", 3, 2, 2);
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

  // A miss whose fill is held back, with a partial write merged into its
  // MSHR and that write's word damaged in the write buffer. A partial stash
  // allocates by itself, and a write merges behind a read miss.
  task damaged_merge(int port, bit [41:0] line, int pid, bit [63:0] strobes, bit stash,
                     output cb_burst miss, output cb_burst write);
    int slice = slice_of_line(line);
    int id;
    env.mem[slice].latency = 600;
    write = env.new_write(port, {line, 6'd0}, pid, 0, 6, BurstIncr, 0, stash);
    write.wstrb[0] = strobes;
    miss = stash ? write : env.new_read(port, {line, 6'd0}, pid);
    env.send(miss);
    wait_fill_id(slice, line, id);
    if (!stash) env.send(write);
    env.tick(80);
    inject_at(mshr_buffer(slice, "u_wbuf_ram"), id, flips(DataCodeword * 2 + 3, 2));
    inject_settle();
    env.mem[slice].latency = MemLatency;
  endtask

  // A second write over part of the damaged bytes keeps the word poisoned
  // and is answered SLVERR, as a partial write into an uncorrectable word.
  // One over every damaged byte repairs it. A read merged before the second
  // write may be answered with or without its bytes.
  task e_mshr_merge_damaged();
    bit [41:0] cursor = 42'h1e8_0000;
    bit [41:0] kept_line = env.line_in_slice(0, cursor);
    bit [41:0] repaired_line = env.line_in_slice(1, cursor);
    bit [63:0] word2_low = 64'h0000_0000_000f_0000;
    bit [63:0] word2_first = 64'h0000_0000_0003_0000;
    bit [63:0] word2_all = 64'h0000_0000_00ff_0000;
    int        corrected = 0;
    int        uncorrectable = 0;
    cb_burst   read, first, second;
    env.bring_up();
    env.reg_write(RegIrqEnable, 32'h1 << IrqUncorr);
    env.program_part(1, clusters(1, 1));

    // part of the held bytes rewritten
    expect_uncorr[kept_line] = 1;
    damaged_merge(0, kept_line, 1, word2_low, 0, read, first);
    second = env.new_write(1, {kept_line, 6'd0}, 1);
    second.wstrb[0] = word2_first;
    env.send(second);
    env.wait_done(read);
    env.wait_done(first);
    env.wait_done(second);
    if (read.resp_seen != RespSlvErr) fail($sformatf("read merged with a damaged written word: R %0d, SLVERR expected", read.resp_seen));
    if (first.resp_seen != RespOkay) fail($sformatf("write whose merged word was damaged: B %0d, OKAY expected", first.resp_seen));
    if (second.resp_seen != RespSlvErr) fail($sformatf("write merged over part of a damaged word: B %0d, SLVERR expected", second.resp_seen));
    check_log(KindData, 0, 32'h1 << 10, 32'hffff_fc00, "merge over part of a damaged write-buffer word");
    expect_read(2, kept_line, 1, 1, "read of a line installed with a damaged merged word");
    if (env.mem[0].line_reads[kept_line] != 1) fail("line installed poisoned was fetched again");
    expect_counts(corrected, uncorrectable, 0, 0, 3, 4, "after a merge over part of a damaged word");
    expect_uncorr.delete(kept_line);
    clear_log();

    // every held byte rewritten
    expect_uncorr[repaired_line] = 1;
    damaged_merge(0, repaired_line, 1, word2_low, 0, read, first);
    second = env.new_write(1, {repaired_line, 6'd0}, 1);
    second.wstrb[0] = word2_all;
    env.send(second);
    env.wait_done(read);
    env.wait_done(first);
    env.wait_done(second);
    expect_uncorr.delete(repaired_line);
    if (first.resp_seen != RespOkay) fail($sformatf("write whose bytes were rewritten: B %0d, OKAY expected", first.resp_seen));
    if (second.resp_seen != RespOkay) fail($sformatf("write over every damaged byte: B %0d, OKAY expected", second.resp_seen));
    expect_read(2, repaired_line, 1, 0, "read of a line whose damaged word was rewritten");
    expect_counts(corrected, uncorrectable, 0, 0, 0, 2, "after a merge over every damaged byte");
  endtask

  // A REASSIGN drains the cluster of a stash miss whose written word was
  // damaged, so its bytes go to memory with their own strobes and POISON_WB
  task e_mshr_dropped_damaged();
    bit [41:0]   cursor = 42'h1f0_0000;
    bit [41:0]   line = env.line_in_slice(2, cursor);
    bit [63:0]   word2_low = 64'h0000_0000_000f_0000;
    logic [31:0] value;
    int          corrected = 0;
    int          uncorrectable = 0;
    bit          ok;
    cb_burst     stash, write;
    env.bring_up();
    env.reg_write(RegIrqEnable, 32'h1 << IrqUncorr);
    env.program_part(4, clusters(3, 1));
    expect_uncorr[line] = 1;
    damaged_merge(1, line, 4, word2_low, 1, stash, write);
    maint(OpReassign, ScopeAddr, '0, 0, 3, 0, 1, ok);
    env.wait_done(write, 2000);
    wait_maint();
    if (write.resp_seen != RespSlvErr) fail($sformatf("dropped install with a damaged written word: B %0d, SLVERR expected", write.resp_seen));
    if (!env.mem[2].line_writes.exists(line) || env.mem[2].line_writes[line] != 1) begin
      fail("written bytes of a dropped install not sent to memory once");
    end else if (env.mem[2].line_strobes[line] != word2_low) begin
      fail($sformatf("dropped install written with strobes %h, %h expected", env.mem[2].line_strobes[line], word2_low));
    end
    check_log(KindPoisonWb, 2, 32'(line), 32'hffff_ffff, "written bytes of a dropped install");
    expect_counts(corrected, uncorrectable, 0, 0, 1, 1, "after a dropped install with a damaged word");
    expect_uncorr.delete(line);
    cbm_drop_line(longint'(line));
    env.part_clusters[4] = '0;
    env.reg_read(part_cfg_addr(4, PartClustersLo), value);
    if (value != 32'h0) fail($sformatf("CLUSTERS_LO of partition 4 is 0x%08h after REASSIGN", value));
    check_occupancy(4, 0, "after the only cluster was reassigned");
    expect_read(3, line, 4, 0, "read-through after the dropped install");
  endtask

  // DISPATCH
  virtual task run(string name);
    case (name)
      "e_data_ecc": e_data_ecc();
      "e_tag_ecc": e_tag_ecc();
      "r10_poison": r10_poison();
      "s4_rptr_uncorr": s4_rptr_uncorr();
      "s4_rptr_mismatch": s4_rptr_mismatch();
      "s4_rptr_mismatch_full_write": s4_rptr_mismatch_full_write();
      "e_mshr_ecc": e_mshr_ecc();
      "e_mshr_merge_damaged": e_mshr_merge_damaged();
      "e_mshr_dropped_damaged": e_mshr_dropped_damaged();
      default: super.run(name);
    endcase
  endtask
endclass
