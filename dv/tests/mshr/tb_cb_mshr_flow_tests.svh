// Directed cases of the registered response hold, the maintenance wait and lost write data.

// MSHR ANSWERS BESIDE STREAMING HITS
// Reads merge into filled MSHRs while read hits stream and the ports take
// responses only now and then, so the return queues sit at or near full.
task automatic test_answer_stream();
  localparam int unsigned Lines = 6;
  int miss[Lines];
  int merged[Lines];
  int hits[$];
  k_result_t result;
  cb_pipe_t op;
  line_addr_t line[Lines];
  int unsigned held_before;
  bit stalling;
  test_name = "answer_stream";
  $display("TEST %0d %s", cycle, test_name);
  auto_install = 1'b0;
  for (int n = 0; n < int'(Lines); n++) begin
    line[n] = 42'h2100 + 42'(n);
    alloc_line = 16'h0040 + 16'(n);
    send_read(4'd1, line[n], miss[n]);
    expect_act(miss[n], ActAlloc, result);
  end
  for (int n = 0; n < int'(Lines); n++) expect_read(miss[n], RespOkay, pattern(line[n]));

  held_before = ret_held_cycles;
  stalling = 1'b1;
  fork
    while (stalling) begin
      ret_stall = $urandom_range(0, 3) != 0;
      @(negedge clk);
    end
  join_none
  for (int n = 0; n < 6 * int'(Lines); n++) begin
    int key;
    if (n % 6 == 3) begin
      op = request(OpRead, 4'd2, line[n/6], '0, 1'b0, merged[n/6]);
    end else begin
      op = request(OpRead, 4'd9, 42'h2200 + 42'(n), '0, 1'b1, key);
      hit_data[key] = data_of(100 + n);
      hits.push_back(key);
    end
    send(op);
  end
  for (int n = 0; n < int'(Lines); n++) expect_act(merged[n], ActMerge, result);
  foreach (hits[i]) expect_act(hits[i], ActReadHit, result);
  for (int n = 0; n < int'(Lines); n++) expect_read(merged[n], RespOkay, pattern(line[n]));
  foreach (hits[i]) expect_read(hits[i], RespOkay, hit_data[hits[i]]);
  stalling = 1'b0;
  @(negedge clk);
  ret_stall = 1'b0;
  if (ret_held_cycles == held_before) fail("the response hold never met a nearly full queue");
  auto_install = 1'b1;
  settle();
endtask

// MAINTENANCE OP THAT WAITS ON ITS LINE
// Misses of the line retry while the op waits, also the one right behind it,
// and the line is read from memory again only after the op has finished.
task automatic test_maint_wait();
  int r1;
  int r2;
  int r3;
  int r4;
  int m;
  k_result_t result;
  k_result_t inst;
  cb_pipe_t maint;
  line_addr_t line;
  int unsigned reads_before;
  test_name = "maint_wait";
  $display("TEST %0d %s", cycle, test_name);
  line = 42'h2400;
  auto_install = 1'b0;
  alloc_line = 16'h0050;
  reads_before = mem_reads;
  send_read(4'd1, line, r1);
  expect_act(r1, ActAlloc, result);

  maint = request(OpRead, 4'd0, line, '0, 1'b0, m);
  maint.op.kind = OpMaintAddr;
  send(maint);
  send(request(OpRead, 4'd2, line, '0, 1'b0, r2));
  expect_act(m, ActRetry, result);
  expect_retry(r2, RetryHazard);
  send(request(OpWrite, 4'd3, line, LowWord, 1'b0, r3));
  expect_retry(r3, RetryHazard);
  expect_read(r1, RespOkay, pattern(line));

  send(maint);
  expect_act(m, ActRetry, result);
  auto_install = 1'b1;
  wait_install(result.mshr, inst);
  repeat (10) @(negedge clk);
  send(maint);
  expect_act(m, ActDrop, result);

  send_read(4'd2, line, r4);
  expect_act(r4, ActAlloc, result);
  expect_read(r4, RespOkay, pattern(line));
  if (mem_reads != reads_before + 2)
    fail($sformatf("%0d memory reads of the line, expected 2", mem_reads - reads_before));
  settle();
endtask

// MATCH THAT RETIRES DURING A HOLD
// The second write captures the write-around of its line at K0, and that entry
// retires while the write is held at K1. K1 masks the captured match with the
// valid bits of its own cycle, so the write allocates instead of retrying on
// an entry that no longer exists and whose wake has passed.
task automatic test_stale_match();
  int w1;
  int w2;
  int unsigned at;
  int unsigned start;
  k_result_t result;
  cb_pipe_t op;
  line_addr_t line;
  test_name = "stale_match";
  $display("TEST %0d %s", cycle, test_name);
  line = 42'h2600;
  send_write(OpWrite, 4'd6, line, LowWord, data_of(50), w1);
  expect_act(w1, ActMerge, result);
  op = request(OpWrite, 4'd6, line, 64'h0000_ff00, 1'b0, w2);
  wdata_slot[int'({op.op.port, op.op.wslot})] = data_of(51);
  send(op);
  start = cycle;
  while (!(u_dut.k1_valid && u_dut.k1_q.op.tag == op.op.tag && u_dut.k1_q.op.port == op.op.port)
         && cycle - start < WaitLimit)
    @(negedge clk);
  if (!u_dut.k1_fill_match[result.mshr]) fail("the write did not capture the write-around");
  force_hold = 1'b1;
  expect_write(w1, RespOkay, at);
  repeat (8) @(negedge clk);
  if (u_dut.valid_q[result.mshr]) fail("the write-around did not retire during the hold");
  force_hold = 1'b0;
  expect_act(w2, ActMerge, result);
  expect_write(w2, RespOkay, at);
  settle();
endtask

// WRITE DATA LOST IN THE CROSSBAR
function automatic cb_pipe_t lost_write(op_kind_e kind, pid_t pid, line_addr_t line, strb_t mask,
                                        line_t data, output int key);
  cb_pipe_t op;
  op = request(kind, pid, line, mask, 1'b0, key);
  wdata_slot[int'({op.op.port, op.op.wslot})] = data;
  wdata_lost[int'({op.op.port, op.op.wslot})] = 1'b1;
  return op;
endfunction

task automatic test_lost_write_data();
  int r;
  int w;
  int w2;
  int s;
  int unsigned at;
  int unsigned writes_before;
  int unsigned reads_before;
  k_result_t result;
  k_result_t inst;
  line_addr_t line;
  test_name = "lost_write_data";
  $display("TEST %0d %s", cycle, test_name);

  // write-around: never sent to memory
  line = 42'h2500;
  writes_before = mem_writes;
  send(lost_write(OpWrite, 4'd3, line, LowWord, data_of(40), w));
  expect_act(w, ActMerge, result);
  expect_write(w, RespSlvErr, at);
  settle();
  if (mem_writes != writes_before) fail("a write-around with lost data went to memory");

  // merge into a read miss: the install keeps memory's bytes
  line = 42'h2540;
  auto_install = 1'b0;
  alloc_line = 16'h0058;
  send_read(4'd1, line, r);
  expect_act(r, ActAlloc, result);
  expect_read(r, RespOkay, pattern(line));
  send(lost_write(OpWrite, 4'd1, line, LowWord, data_of(41), w));
  expect_act(w, ActMerge, inst);
  auto_install = 1'b1;
  wait_install(result.mshr, inst);
  if (inst.wdata != pattern(line)) fail("install of a line merged with lost write data");
  expect_write(w, RespSlvErr, at);
  settle();

  // full-line stash: the line is read from memory instead
  line = 42'h2580;
  alloc_line = 16'h0059;
  reads_before = mem_reads;
  send(lost_write(OpStash, 4'd2, line, AllBytes, data_of(43), s));
  expect_act(s, ActAlloc, result);
  wait_install(result.mshr, inst);
  if (inst.wdata != pattern(line)) fail("install of a full-line stash with lost data");
  if (mem_reads != reads_before + 1) fail("a full-line stash with lost data reads memory once");
  expect_write(s, RespSlvErr, at);
  settle();

  // partial stash, and a write that merges right behind it
  line = 42'h25c0;
  alloc_line = 16'h005a;
  auto_install = 1'b0;
  send(lost_write(OpStash, 4'd2, line, LowWord, data_of(44), s));
  send_write(OpWrite, 4'd2, line, 64'h0000_ff0f, data_of(45), w2);
  expect_act(s, ActAlloc, result);
  expect_act(w2, ActMerge, inst);
  auto_install = 1'b1;
  wait_install(result.mshr, inst);
  if (inst.wdata != merge(pattern(line), data_of(45), 64'h0000_ff0f))
    fail("install of a stash with lost data and a merged write");
  expect_write(s, RespSlvErr, at);
  expect_write(w2, RespOkay, at);
  settle();
  wdata_lost.delete();
endtask
