// Directed cases of tb_cb_mshr, included inside the testbench module.

localparam strb_t LowWord = 64'h0000_0000_0000_00ff;
localparam strb_t AllBytes = '1;

function automatic line_t data_of(int seed);
  line_t value;
  for (int i = 0; i < DataW / 32; i++) value[i*32+:32] = 32'hdead_0000 ^ (32'(seed) << 8) ^ 32'(i);
  return value;
endfunction

// READ MISS, FILL AND INSTALL
task automatic test_read_miss();
  int r;
  k_result_t result;
  k_result_t inst;
  int unsigned pops_before;
  line_addr_t line;
  test_name = "read_miss";
  $display("TEST %0d %s", cycle, test_name);
  line = 42'h100;
  pops_before = pops[1];
  send_read(4'd1, line, r);
  expect_act(r, ActAlloc, result);
  if (pops[1] != pops_before + 1) fail("an allocating miss pops one draw");
  expect_read(r, RespOkay, pattern(line));
  if (last_rd.line != line || last_rd.id != MemIdW'(result.mshr))
    fail("memory read names its line and MSHR");
  if (!last_rd_regulated || last_rd_pid != 4'd1) fail("a fill is regulated under its partition");
  wait_install(result.mshr, inst);
  if (inst.act != ActInstall) fail($sformatf("install act %s", inst.act.name()));
  if (inst.wdata != pattern(line)) fail("install carries the fill");
  settle();
endtask

// TWO READS, ONE FILL
// The second read follows the first by gap issue slots.
task automatic test_merge(int unsigned gap);
  int r1;
  int r2;
  k_result_t result;
  cb_pipe_t op;
  line_addr_t line;
  int unsigned reads_before;
  test_name = $sformatf("merge_gap%0d", gap);
  $display("TEST %0d %s", cycle, test_name);
  line = 42'h200 + 42'(gap);
  reads_before = mem_reads;
  send_read(4'd1, line, r1);
  repeat (gap - 1) send('0);
  op = request(OpRead, 4'd2, line, '0, 1'b0, r2);
  send(op);
  expect_act(r1, ActAlloc, result);
  wait_k(r2, result);
  if (result.act != ActMerge) begin
    fail($sformatf(
         "read %0d slots behind a miss of its line: act %s (%s), expected ActMerge",
         gap,
         result.act.name(),
         result.retry.name()
         ));
    k_results[r2] = result;
    resend_until_done(op, r2, result);
  end
  expect_read(r1, RespOkay, pattern(line));
  expect_read(r2, RespOkay, pattern(line));
  settle();
endtask

// READ THAT MEETS A FILLED MSHR BEFORE ITS INSTALL
task automatic test_filled();
  int r1;
  int r2;
  k_result_t result;
  k_result_t inst;
  line_addr_t line;
  int unsigned start;
  test_name = "filled";
  $display("TEST %0d %s", cycle, test_name);
  line = 42'h300;
  auto_install = 1'b0;
  send_read(4'd1, line, r1);
  expect_act(r1, ActAlloc, result);
  expect_read(r1, RespOkay, pattern(line));
  repeat (4) @(negedge clk);
  start = cycle;
  send_read(4'd1, line, r2);
  expect_act(r2, ActMerge, inst);
  expect_read(r2, RespOkay, pattern(line));
  if (cycle - start > 12) fail("a read of a filled MSHR is answered at once");
  auto_install = 1'b1;
  wait_install(result.mshr, inst);
  settle();
endtask

// PARTIAL WRITE MERGED BEFORE THE FILL
task automatic test_write_merge();
  int r;
  int w;
  int unsigned at;
  k_result_t result;
  k_result_t merged;
  k_result_t inst;
  line_addr_t line;
  line_t expected;
  test_name = "write_merge";
  $display("TEST %0d %s", cycle, test_name);
  line = 42'h400;
  auto_install = 1'b0;
  send_read(4'd1, line, r);
  send('0);
  send_write(OpWrite, 4'd1, line, LowWord, data_of(1), w);
  expect_act(r, ActAlloc, result);
  expect_act(w, ActMerge, merged);
  expected = merge(pattern(line), data_of(1), LowWord);
  expect_read(r, RespOkay, expected);
  expect_silent(w, 30);
  auto_install = 1'b1;
  wait_install(result.mshr, inst);
  if (inst.wdata != expected) fail("install carries the fill under the written bytes");
  expect_write(w, RespOkay, at);
  settle();
endtask

// A WRITE BEHIND A READ WHOSE ANSWER WAITS
// The write does not merge until the answer has left, so the answer never
// carries its bytes.
task automatic test_answer_first();
  int r1;
  int r2;
  int w;
  int unsigned at;
  k_result_t result;
  k_result_t merged;
  k_result_t inst;
  cb_pipe_t op;
  line_addr_t line;
  test_name = "answer_first";
  $display("TEST %0d %s", cycle, test_name);
  line = 42'h340;
  auto_install = 1'b0;
  send_read(4'd1, line, r1);
  expect_act(r1, ActAlloc, result);
  expect_read(r1, RespOkay, pattern(line));
  repeat (4) @(negedge clk);
  send_read(4'd1, line, r2);
  op = request(OpWrite, 4'd1, line, LowWord, 1'b0, w);
  wdata_slot[int'({op.op.port, op.op.wslot})] = data_of(2);
  send(op);
  expect_act(r2, ActMerge, merged);
  wait_k(w, merged);
  if (merged.act != ActRetry || merged.retry != RetryLine) begin
    fail($sformatf("a write behind a waiting answer: act %s (%s), expected a retry",
                   merged.act.name(), merged.retry.name()));
  end
  expect_read(r2, RespOkay, pattern(line));
  auto_install = 1'b1;
  wait_install(result.mshr, inst);
  k_results[w] = merged;
  resend_until_done(op, w, merged);
  expect_write(w, RespOkay, at);
  settle();
endtask

// WRITE-AROUND, AND A READ THAT MEETS IT
task automatic test_write_around();
  int w;
  int r;
  int unsigned at;
  k_result_t result;
  line_addr_t line;
  line_t expected;
  test_name = "write_around";
  $display("TEST %0d %s", cycle, test_name);
  line = 42'h500;
  held_b_lines.push_back(line);
  woken = '0;
  send_write(OpWrite, 4'd1, line, LowWord, data_of(2), w);
  wait_k(w, result);
  if (result.act == ActRetry) fail("a write miss allocates");
  repeat (MemLatency + 4) @(negedge clk);
  if (last_wr.line != line || last_wr.strb != LowWord)
    fail("write-around carries the written strobes");
  if (last_wr.id != MemIdW'(result.mshr)) fail("write-around uses its MSHR's ID");
  send_read(4'd1, line, r);
  expect_retry(r, RetryLine);
  repeat (20) @(negedge clk);
  if (woken[1]) fail("woken before the write-around retired");
  if (wr_rsps.exists(w)) fail("write-around acknowledged before its B");
  held_b_lines.delete();
  expected = merge(pattern(line), data_of(2), LowWord);
  expect_write(w, RespOkay, at);
  repeat (10) @(negedge clk);
  if (!woken[1]) fail("no wake after the write-around retired");
  send_read(4'd1, line, r);
  expect_act(r, ActAlloc, result);
  expect_read(r, RespOkay, expected);
  settle();
endtask

// MSHR_MAX
task automatic test_quota_max();
  int r1;
  int r2;
  k_result_t result;
  k_result_t first;
  test_name = "quota_max";
  $display("TEST %0d %s", cycle, test_name);
  part_cfg[2].mshr_max = 7'd1;
  auto_install = 1'b0;
  woken = '0;
  send_read(4'd2, 42'h600, r1);
  expect_act(r1, ActAlloc, first);
  expect_read(r1, RespOkay, pattern(42'h600));
  send_read(4'd2, 42'h601, r2);
  expect_retry(r2, RetryQuota);
  repeat (3 * MemLatency) @(negedge clk);
  if (woken[2]) fail("woken while the partition still holds its maximum");
  auto_install = 1'b1;
  wait_install(first.mshr, result);
  repeat (10) @(negedge clk);
  if (!woken[2]) fail("no wake after the partition's MSHR retired");
  send_read(4'd2, 42'h601, r2);
  expect_act(r2, ActAlloc, result);
  expect_read(r2, RespOkay, pattern(42'h601));
  settle();
  part_cfg[2].mshr_max = MshrCountW'(Cfg.NumMshr);
endtask

// MSHR_MIN AND THE SHARED POOL
task automatic test_pool();
  int keys[$];
  int r;
  int extra;
  int pool_keys[$];
  k_result_t result;
  int unsigned pool;
  test_name = "pool";
  $display("TEST %0d %s", cycle, test_name);
  part_cfg[3].mshr_min = 7'd3;
  auto_install = 1'b0;
  pool = Cfg.NumMshr - 3;
  for (int i = 0; i < int'(pool); i++) begin
    send_read(4'd4, 42'h700 + 42'(i), r);
    keys.push_back(r);
  end
  pool_keys = keys;
  foreach (keys[i]) expect_act(keys[i], ActAlloc, result);
  send_read(4'd4, 42'h7f0, extra);
  expect_retry(extra, RetryQuota);
  keys.delete();
  for (int i = 0; i < 3; i++) begin
    send_read(4'd3, 42'h780 + 42'(i), r);
    keys.push_back(r);
  end
  foreach (keys[i]) expect_act(keys[i], ActAlloc, result);
  auto_install = 1'b1;
  for (int i = 0; i < int'(pool); i++)
    expect_read(pool_keys[i], RespOkay, pattern(42'h700 + 42'(i)));
  for (int i = 0; i < 3; i++) expect_read(keys[i], RespOkay, pattern(42'h780 + 42'(i)));
  settle();
  part_cfg[3].mshr_min = '0;
endtask

// TARGET LIST FULL
task automatic test_targets();
  int keys[$];
  int r;
  k_result_t result;
  line_addr_t line;
  test_name = "targets";
  $display("TEST %0d %s", cycle, test_name);
  line = 42'h800;
  auto_install = 1'b0;
  for (int i = 0; i <= int'(Cfg.MshrTargets); i++) begin
    send_read(4'd1, line, r);
    send('0);
    keys.push_back(r);
  end
  expect_act(keys[0], ActAlloc, result);
  for (int i = 1; i < int'(Cfg.MshrTargets); i++) expect_act(keys[i], ActMerge, result);
  expect_retry(keys[Cfg.MshrTargets], RetryTargets);
  for (int i = 0; i < int'(Cfg.MshrTargets); i++) expect_read(keys[i], RespOkay, pattern(line));
  auto_install = 1'b1;
  settle();
endtask

// EMPTY RANDOM STREAM
task automatic test_rand();
  int r;
  k_result_t result;
  int unsigned pops_before;
  test_name = "rand";
  $display("TEST %0d %s", cycle, test_name);
  rand_avail[5] = 1'b0;
  woken = '0;
  pops_before = pops[5];
  send_read(4'd5, 42'h900, r);
  expect_retry(r, RetryRand);
  if (pops[5] != pops_before) fail("a retried miss pops its stream");
  repeat (10) @(negedge clk);
  rand_avail[5] = 1'b1;
  repeat (10) @(negedge clk);
  if (!woken[5]) fail("no wake when the stream refilled");
  send_read(4'd5, 42'h900, r);
  expect_act(r, ActAlloc, result);
  expect_read(r, RespOkay, pattern(42'h900));
  settle();
endtask

// DIRTY VICTIM WRITTEN BACK BY ITS MSHR
task automatic test_victim();
  int r;
  int rv;
  k_result_t result;
  k_result_t inst;
  line_addr_t line;
  line_addr_t vline;
  test_name = "victim";
  $display("TEST %0d %s", cycle, test_name);
  line = 42'ha00;
  vline = 42'ha80;
  alloc_victim = 1'b1;
  alloc_line = 16'h0021;
  victim_plan[16'h0021] = '{vline, 1'b1, data_of(3)};
  held_b_lines.push_back(vline);
  woken = '0;
  send_read(4'd6, line, r);
  expect_act(r, ActAlloc, result);
  if (!result.avictim || result.aline != 16'h0021) fail("allocation names its victim line");
  alloc_victim = 1'b0;
  expect_read(r, RespOkay, pattern(line));
  wait_install(result.mshr, inst);
  repeat (4) @(negedge clk);
  if (last_wr.line != vline || last_wr.strb != AllBytes || last_wr.data != data_of(3)) begin
    fail("victim written back in full");
  end
  if (last_wr.id != MemIdW'(result.mshr)) fail("victim writeback uses its MSHR's ID");
  if (!last_wr_regulated) fail("a capacity writeback is regulated under its partition");
  send_read(4'd6, vline, rv);
  expect_retry(rv, RetryLine);
  repeat (10) @(negedge clk);
  if (woken[6]) fail("woken before the victim's B");
  held_b_lines.delete();
  repeat (MemLatency + 10) @(negedge clk);
  if (!woken[6]) fail("no wake after the victim's B");
  send_read(4'd6, vline, rv);
  expect_act(rv, ActAlloc, result);
  expect_read(rv, RespOkay, data_of(3));
  settle();
endtask

// FILL ERROR
task automatic test_fill_error();
  int r;
  int w;
  int unsigned at;
  int unsigned errs_before;
  k_result_t result;
  k_result_t merged;
  line_addr_t line;
  test_name = "fill_error";
  $display("TEST %0d %s", cycle, test_name);
  line = 42'hb00;
  error_lines.push_back(line);
  errs_before = mem_errs;
  send_read(4'd7, line, r);
  send('0);
  send_write(OpWrite, 4'd7, line, LowWord, data_of(4), w);
  expect_act(r, ActAlloc, result);
  expect_act(w, ActMerge, merged);
  expect_read(r, RespSlvErr, '0);
  expect_write(w, RespSlvErr, at);
  if (mem_errs == errs_before) fail("a fill error is reported");
  repeat (30) @(negedge clk);
  if (k_results.exists(1000 + int'(result.mshr))) fail("a failed fill installed");
  if (!fill_fails.exists(result.mshr) || fill_fails[result.mshr] != 1) begin
    fail("a failed fill gives its line back once");
  end
  fill_fails.delete();
  error_lines.delete();
  send_read(4'd7, line, r);
  expect_act(r, ActAlloc, result);
  expect_read(r, RespOkay, pattern(line));
  settle();
endtask

// INSTALL WITH NO ELIGIBLE LINE
task automatic test_no_line();
  int r;
  int w;
  int unsigned at;
  k_result_t result;
  k_result_t merged;
  k_result_t inst;
  line_addr_t line;
  line_t expected;
  test_name = "no_line";
  $display("TEST %0d %s", cycle, test_name);
  line = 42'hc00;
  auto_install = 1'b0;
  send_read(4'd8, line, r);
  send('0);
  send_write(OpWrite, 4'd8, line, LowWord, data_of(5), w);
  expect_act(r, ActAlloc, result);
  expect_act(w, ActMerge, merged);
  expected = merge(pattern(line), data_of(5), LowWord);
  expect_read(r, RespOkay, expected);
  line_ok_force = 1'b0;
  auto_install  = 1'b1;
  wait_install(result.mshr, inst);
  if (inst.act != ActDrop) fail($sformatf("install without a line: act %s", inst.act.name()));
  line_ok_force = 1'b1;
  expect_write(w, RespOkay, at);
  if (last_wr.line != line || last_wr.strb != LowWord)
    fail("written bytes go to memory with their strobes");
  if (mem_value(line) != expected) fail("memory holds the written bytes");
  settle();
endtask

// A WRITE THAT MEETS A DROPPED INSTALL
// That MSHR will not install, so the write waits for it to retire and then
// writes around. Merged into the MSHR after its own write had left, its bytes
// would be acknowledged without reaching memory.
task automatic test_no_line_late_write();
  int w1;
  int w2;
  int unsigned at;
  k_result_t result;
  k_result_t inst;
  k_result_t late;
  cb_pipe_t op;
  line_addr_t line;
  line_t expected;
  test_name = "no_line_late_write";
  $display("TEST %0d %s", cycle, test_name);
  line = 42'hc40;
  auto_install = 1'b0;
  send_write(OpStash, 4'd8, line, LowWord, data_of(5), w1);
  expect_act(w1, ActAlloc, result);
  repeat (MemLatency + 4) @(negedge clk);
  held_b_lines.push_back(line);
  line_ok_force = 1'b0;
  auto_install  = 1'b1;
  wait_install(result.mshr, inst);
  line_ok_force = 1'b1;
  if (inst.act != ActDrop) fail($sformatf("install without a line: act %s", inst.act.name()));
  repeat (MemLatency / 2) @(negedge clk);
  op = request(OpWrite, 4'd8, line, 64'hff00, 1'b0, w2);
  wdata_slot[int'({op.op.port, op.op.wslot})] = data_of(6);
  woken = '0;
  send(op);
  wait_k(w2, late);
  if (late.act != ActRetry) fail("a write merged into an MSHR whose install was dropped");
  held_b_lines.delete();
  expect_write(w1, RespOkay, at);
  if (late.act == ActRetry) begin
    while (!woken[8] && cycle - at < WaitLimit) @(negedge clk);
    @(negedge clk);
    op.op.gen = part_gen[8];
    send(op);
    expect_act(w2, ActMerge, late);
  end
  expect_write(w2, RespOkay, at);
  expected = merge(merge(pattern(line), data_of(5), LowWord), data_of(6), 64'hff00);
  if (mem_value(line) != expected) fail("memory holds the bytes of both writes");
  settle();
endtask

// UNCORRECTABLE TAGS
// A miss beside an uncorrectable entry is refused without allocating, and a
// hit beside one is served.
task automatic test_tag_uncorr();
  int r;
  k_result_t result;
  cb_pipe_t op;
  test_name = "tag_uncorr";
  $display("TEST %0d %s", cycle, test_name);
  op = request(OpRead, 4'd9, 42'hd40, '0, 1'b0, r);
  op.tag_uncorr = 1'b1;
  send(op);
  expect_act(r, ActTagErr, result);
  expect_read(r, RespSlvErr, '0);
  op = request(OpRead, 4'd9, 42'hd40, '0, 1'b1, r);
  op.tag_uncorr = 1'b1;
  hit_data[r] = data_of(7);
  send(op);
  expect_act(r, ActReadHit, result);
  expect_read(r, RespOkay, data_of(7));
  settle();
endtask

// HITS
task automatic test_hits();
  int r;
  int w;
  int unsigned at;
  int unsigned start;
  k_result_t result;
  cb_pipe_t op;
  test_name = "hits";
  $display("TEST %0d %s", cycle, test_name);
  op = request(OpRead, 4'd9, 42'hd00, '0, 1'b1, r);
  hit_data[r] = data_of(6);
  send(op);
  expect_act(r, ActReadHit, result);
  expect_read(r, RespOkay, data_of(6));
  start = cycle;
  op = request(OpWrite, 4'd9, 42'hd00, AllBytes, 1'b1, w);
  send(op);
  expect_act(w, ActWriteHit, result);
  expect_write(w, RespOkay, at);
  if (at - start > 12) fail("a full-line write hit is acknowledged at K");
  decl_force = 1'b1;
  op = request(OpRead, 4'd9, 42'hd00, '0, 1'b1, r);
  hit_data[r] = data_of(13);
  send(op);
  wait_k(r, result);
  decl_force = 1'b0;
  if (result.act != ActRetry || result.retry != RetryHazard)
    fail("a hit on a declared line retries");
  k_results[r] = result;
  resend_until_done(op, r, result);
  if (result.act != ActReadHit) fail("a hit retried on a declared line hits again");
  expect_read(r, RespOkay, data_of(13));
  settle();
endtask

// PARTITION WITH NO CLUSTER
task automatic test_read_through();
  int r;
  k_result_t result;
  int unsigned pops_before;
  test_name = "read_through";
  $display("TEST %0d %s", cycle, test_name);
  alloc_no_cluster = 1'b1;
  pops_before = pops[10];
  send_read(4'd10, 42'he00, r);
  expect_act(r, ActReadThru, result);
  expect_read(r, RespOkay, pattern(42'he00));
  if (pops[10] != pops_before) fail("a read-through pops a draw");
  repeat (30) @(negedge clk);
  if (k_results.exists(1000 + int'(result.mshr))) fail("a read-through installed");
  alloc_no_cluster = 1'b0;
  settle();
endtask

// FULL-LINE AND PARTIAL STASH MISSES
task automatic test_stash();
  int w;
  int unsigned at;
  int unsigned reads_before;
  k_result_t result;
  k_result_t inst;
  line_addr_t line;
  test_name = "stash";
  $display("TEST %0d %s", cycle, test_name);
  line = 42'h1000;
  reads_before = mem_reads;
  send_write(OpStash, 4'd11, line, AllBytes, data_of(7), w);
  expect_act(w, ActAlloc, result);
  wait_install(result.mshr, inst);
  if (mem_reads != reads_before) fail("a full-line stash reads memory");
  if (inst.wdata != data_of(7)) fail("full-line stash installs its data");
  expect_write(w, RespOkay, at);
  line = 42'h1001;
  send_write(OpStash, 4'd11, line, LowWord, data_of(8), w);
  expect_act(w, ActAlloc, result);
  wait_install(result.mshr, inst);
  if (mem_reads != reads_before + 1) fail("a partial stash reads the line");
  if (inst.wdata != merge(pattern(line), data_of(8), LowWord))
    fail("partial stash installs over the fill");
  expect_write(w, RespOkay, at);
  settle();
endtask

// MEMORY WRITE ERRORS
task automatic test_write_errors();
  int w;
  int r;
  int unsigned at;
  int unsigned errs_before;
  k_result_t result;
  k_result_t inst;
  line_addr_t line;
  line_addr_t vline;
  test_name = "write_errors";
  $display("TEST %0d %s", cycle, test_name);
  line = 42'h1100;
  error_lines.push_back(line);
  errs_before = mem_errs;
  send_write(OpWrite, 4'd1, line, LowWord, data_of(9), w);
  expect_write(w, RespSlvErr, at);
  if (mem_errs == errs_before) fail("a write-around error is reported");
  vline = 42'h1180;
  error_lines.push_back(vline);
  alloc_victim = 1'b1;
  alloc_line = 16'h0033;
  victim_plan[16'h0033] = '{vline, 1'b1, data_of(10)};
  errs_before = mem_errs;
  send_read(4'd1, 42'h1101, r);
  expect_act(r, ActAlloc, result);
  alloc_victim = 1'b0;
  expect_read(r, RespOkay, pattern(42'h1101));
  wait_install(result.mshr, inst);
  repeat (2 * MemLatency) @(negedge clk);
  if (mem_errs == errs_before) fail("a victim writeback error is reported");
  error_lines.delete();
  settle();
endtask

// A PARTITION WITHOUT TOKENS
task automatic test_tokens();
  int r1;
  int r2;
  k_result_t result;
  test_name = "tokens";
  $display("TEST %0d %s", cycle, test_name);
  token_block[2] = 1'b1;
  send_read(4'd2, 42'h1200, r1);
  send('0);
  send_read(4'd3, 42'h1201, r2);
  expect_act(r1, ActAlloc, result);
  expect_act(r2, ActAlloc, result);
  expect_read(r2, RespOkay, pattern(42'h1201));
  if (!rd_wait[2]) fail("a partition without tokens shows its waiting read");
  if (rd_rsps.exists(r1)) fail("a read went out without tokens");
  token_block[2] = 1'b0;
  expect_read(r1, RespOkay, pattern(42'h1200));
  settle();
endtask

// SAE VICTIM THROUGH THE WRITEBACK BUFFER
task automatic test_sae();
  int r;
  int rv;
  k_result_t result;
  k_result_t inst;
  line_addr_t vline;
  test_name = "sae";
  $display("TEST %0d %s", cycle, test_name);
  vline = 42'h1380;
  sae_line = vline;
  sae_dirty = 1'b1;
  sae_data = data_of(11);
  sae_next = 1'b1;
  held_b_lines.push_back(vline);
  woken = '0;
  send_read(4'd1, 42'h1300, r);
  expect_act(r, ActAlloc, result);
  expect_read(r, RespOkay, pattern(42'h1300));
  wait_install(result.mshr, inst);
  repeat (10) @(negedge clk);
  if (last_wr.line != vline || last_wr.data != data_of(11) || last_wr.strb != AllBytes) begin
    fail("SAE victim written back in full");
  end
  if (last_wr.id < MemIdWbBase || last_wr.id >= MemIdWbBase + MemIdW'(Cfg.NumWb))
    fail("SAE victim uses a writeback ID");
  if (last_wr_regulated) fail("writeback-buffer traffic is not regulated");
  send_read(4'd1, vline, rv);
  expect_retry(rv, RetryLine);
  repeat (10) @(negedge clk);
  if (woken[1]) fail("woken before the writeback's B");
  held_b_lines.delete();
  repeat (MemLatency + 10) @(negedge clk);
  if (!woken[1]) fail("no wake after the writeback's B");
  send_read(4'd1, vline, rv);
  expect_act(rv, ActAlloc, result);
  expect_read(rv, RespOkay, data_of(11));
  sae_dirty = 1'b0;
  settle();
endtask

// RESET UNDER TRAFFIC, THEN A MISS IN THE FIRST CYCLE AFTER IT
task automatic test_reset();
  int r;
  int w;
  k_result_t result;
  test_name = "reset";
  $display("TEST %0d %s", cycle, test_name);
  send_read(4'd1, 42'h1400, r);
  send_read(4'd2, 42'h1401, r);
  send_write(OpWrite, 4'd3, 42'h1402, LowWord, data_of(12), w);
  repeat (MemLatency / 2) @(negedge clk);
  rst_n = 1'b0;
  repeat (3) begin
    @(negedge clk);
    if (mem_rd.valid || mem_wr.valid) fail("memory request in reset");
    if (rsp_rd_valid || rsp_wr_valid) fail("response in reset");
    if (offers_valid()) fail("install offer in reset");
    if (commit.valid || wake != '0) fail("commit or wake in reset");
  end
  mem_q.delete();
  t3_q.delete();
  rd_rsps.delete();
  wr_rsps.delete();
  k_results.delete();
  woken = '0;
  send_read(4'd4, 42'h1403, r);
  rst_n = 1'b1;
  expect_act(r, ActAlloc, result);
  expect_read(r, RespOkay, pattern(42'h1403));
  settle();
endtask

// QUOTA RETRY IN THE CYCLE THE PARTITION'S ONLY MSHR RETIRES
// The victim's B is released a few cycles around the retry of the next
// miss, so some run has the retirement and the retry in one cycle.
task automatic test_wake_race();
  int r;
  int c;
  k_result_t result;
  k_result_t inst;
  cb_pipe_t op;
  line_addr_t vline;
  test_name = "wake_race";
  $display("TEST %0d %s", cycle, test_name);
  part_cfg[15].mshr_max = 7'd1;
  for (int offset = 0; offset < 6; offset++) begin
    vline = 42'h1580 + 42'(offset);
    alloc_victim = 1'b1;
    alloc_line = 16'h0044;
    victim_plan[16'h0044] = '{vline, 1'b1, data_of(20 + offset)};
    held_b_lines.push_back(vline);
    send_read(4'd15, 42'h1500 + 42'(offset), r);
    expect_act(r, ActAlloc, result);
    alloc_victim = 1'b0;
    expect_read(r, RespOkay, pattern(42'h1500 + 42'(offset)));
    wait_install(result.mshr, inst);
    repeat (MemLatency + 4) @(negedge clk);
    op = request(OpRead, 4'd15, 42'h1540 + 42'(offset), '0, 1'b0, c);
    send(op);
    repeat (offset) @(negedge clk);
    held_b_lines.delete();
    resends = 0;
    resend_until_done(op, c, result);
    $display("INFO wake_race: offset %0d, %0d retries", offset, resends);
    if (result.act != ActAlloc)
      fail($sformatf("offset %0d: miss ends as %s", offset, result.act.name()));
    expect_read(c, RespOkay, pattern(42'h1540 + 42'(offset)));
    settle();
  end
  part_cfg[15].mshr_max = MshrCountW'(Cfg.NumMshr);
endtask

// OP RIGHT BEHIND A RETRY
// The crossbar takes a retry a cycle after K1, so the hit right behind the
// retrying miss still carries the current generation. It must be dropped, or
// it commits ahead of the retried miss. An install of the same partition right
// behind a retry is no queued request and must still install.
task automatic test_retry_behind();
  int r1;
  int r2;
  int r3;
  k_result_t result;
  k_result_t first;
  test_name = "retry_behind";
  $display("TEST %0d %s", cycle, test_name);
  part_cfg[3].mshr_max = 7'd1;
  auto_install = 1'b0;
  for (int behind_hit = 0; behind_hit < 2; behind_hit++) begin
    send_read(4'd3, 42'h700 + 42'(behind_hit), r1);
    expect_act(r1, ActAlloc, first);
    expect_read(r1, RespOkay, pattern(42'h700 + 42'(behind_hit)));
    repeat (4) @(negedge clk);
    part_commits[3] = 0;
    send_read(4'd3, 42'h710 + 42'(behind_hit), r2);
    if (behind_hit == 0) begin
      auto_install = 1'b1;
      @(negedge clk);
      auto_install = 1'b0;
      expect_retry(r2, RetryQuota);
      expect_act(1000 + int'(first.mshr), ActInstall, result);
    end else begin
      send(request(OpRead, 4'd3, 42'h720, '0, 1'b1, r3));
      expect_retry(r2, RetryQuota);
      repeat (12) @(negedge clk);
      if (k_results.exists(r3))
        fail($sformatf("the hit behind the retry left K as %s", k_results[r3].act.name()));
      if (rd_rsps.exists(r3)) fail("the hit behind the retry was answered");
      if (part_commits[3] != 1)
        fail($sformatf("%0d commits of partition 3, expected the retry alone", part_commits[3]));
      auto_install = 1'b1;
      wait_install(first.mshr, result);
    end
    settle();
  end
  auto_install = 1'b1;
  part_cfg[3].mshr_max = MshrCountW'(Cfg.NumMshr);
endtask

task automatic run_tests();
  test_read_miss();
  test_merge(1);
  test_merge(2);
  test_merge(4);
  test_filled();
  test_write_merge();
  test_write_around();
  test_quota_max();
  test_pool();
  test_targets();
  test_rand();
  test_victim();
  test_fill_error();
  test_no_line();
  test_no_line_late_write();
  test_hits();
  test_answer_first();
  test_tag_uncorr();
  test_read_through();
  test_stash();
  test_write_errors();
  test_tokens();
  test_sae();
  test_sae_pair();
  test_reset();
  test_wake_race();
  test_retry_behind();
  test_ecc_fill();
  test_ecc_merge();
  test_ecc_memory();
  test_wb_rate();
  test_ecc_wb();
  test_answer_stream();
  test_maint_wait();
  test_lost_write_data();
  test_stale_match();
  test_random();
endtask
