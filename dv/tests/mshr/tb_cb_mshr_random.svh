// Random traffic for tb_cb_mshr. The testbench plays tags, data store and crossbar.

// Two partitions own two data lines each and a third owns none. Five line
// addresses are shared, so lines meet in MSHRs and are evicted at capacity.
localparam int unsigned RandLines = 5;
localparam int unsigned RandSlots = 4;
localparam int unsigned RandOps = 2000;
localparam pid_t PidA = 4'd12;
localparam pid_t PidB = 4'd13;
localparam pid_t PidNone = 4'd14;
localparam line_addr_t RandBase = 42'hf00;
localparam strb_t AllBytesMask = '1;

function automatic line_addr_t rand_line(int unsigned i);
  return RandBase + 42'(i);
endfunction

function automatic int unsigned line_index(line_addr_t line);
  return int'(line - RandBase);
endfunction

function automatic line_idx_t slot_line(int unsigned slot);
  return line_idx_t'(slot < 2 ? 16'h0100 + 16'(slot) : 16'h0200 + 16'(slot - 2));
endfunction

function automatic int slot_of(line_idx_t dline);
  if (dline == 16'h0100) return 0;
  if (dline == 16'h0101) return 1;
  if (dline == 16'h0200) return 2;
  if (dline == 16'h0201) return 3;
  return -1;
endfunction

// DATA STORE OF THE TESTBENCH
logic [RandLines-1:0] res_valid;  // line resident
int unsigned res_slot[RandLines];
line_t res_data[RandLines];
logic [RandLines-1:0] res_dirty;
logic [RandLines-1:0] inst_pending;  // install op in T3 or K
int unsigned inst_slot[RandLines];
logic [RandSlots-1:0] slot_used;  // holds a resident line
int unsigned slot_addr[RandSlots];
logic [RandSlots-1:0] slot_reserved;
int slot_mshr[RandSlots];  // -1 until the allocation leaves K

// The design's combinational inputs read copies that change only after the
// clock edge, so the design never samples the testbench's own update.
logic [RandSlots-1:0] slot_used_q;
int unsigned slot_addr_q[RandSlots];
logic [RandSlots-1:0] slot_reserved_q;
int slot_mshr_q[RandSlots];
line_t res_data_q[RandLines];
logic [RandLines-1:0] res_dirty_q;

function automatic cb_alloc_rsp_t random_alloc(cb_alloc_req_t req);
  cb_alloc_rsp_t rsp;
  int unsigned   base;
  int unsigned   pick;
  rsp = '0;
  if (req.pid != PidA && req.pid != PidB) begin
    rsp.no_cluster = 1'b1;
    return rsp;
  end
  base   = req.pid == PidA ? 0 : 2;
  rsp.ok = 1'b1;
  for (int i = 1; i >= 0; i--) begin
    if (!slot_used_q[base+i] && !slot_reserved_q[base+i]) rsp.line = slot_line(base + i);
  end
  if (rsp.line != '0) return rsp;
  rsp.victim = 1'b1;
  pick = base + int'(req.draw[DrawLineLsb]);
  if (slot_reserved_q[pick] && !slot_reserved_q[base+(pick-base+1)%2])
    pick = base + (pick - base + 1) % 2;
  rsp.line = slot_line(pick);
  return rsp;
endfunction

// The line a capacity victim evicts, with its data and dirty bit
function automatic cb_victim_t random_victim(cb_victim_t base, line_idx_t aline);
  cb_victim_t result;
  int slot;
  result = base;
  slot   = slot_of(aline);
  if (slot >= 0 && slot_used_q[slot]) begin
    result.dirty = res_dirty_q[slot_addr_q[slot]];
    result.line  = rand_line(slot_addr_q[slot]);
    result.data  = res_data_q[slot_addr_q[slot]];
  end
  return result;
endfunction

// A hit on a line that an allocation at K or D1..D3 is evicting is declared.
always_comb begin
  decl_hit = decl_force;
  if (random_mode && t3.valid && t3.hit) begin
    if (k_q.valid && k_q.act == ActAlloc && k_q.avictim && k_q.aline == t3.hit_line)
      decl_hit = 1'b1;
    for (int i = 0; i < DLatency; i++) begin
      if (d_stage[i].valid && d_stage[i].act == ActAlloc && d_stage[i].avictim && d_stage[i].aline == t3.hit_line) begin
        decl_hit = 1'b1;
      end
    end
  end
end

always_comb begin
  int slot;
  slot = -1;
  line_ok = line_ok_force;
  if (random_mode && t3.valid && t3.op.kind == OpInstall) begin
    slot = slot_of(t3.op.dline);
    line_ok = slot >= 0 && slot_reserved_q[slot] && slot_mshr_q[slot] == int'(t3.op.mshr);
  end
end

// REQUESTS AND THE EXPECTED VALUES
typedef struct {
  int key;
  cb_pipe_t op;
  int unsigned first_version;
} rand_req_t;

rand_req_t part_pending[NumParts][$];  // sent or waiting, not yet committed
logic [NumParts-1:0] part_blocked;
int unsigned part_retry_at[NumParts];
rand_req_t outstanding[int];  // committed or in flight, not answered
line_t versions[RandLines][$];
logic [RandLines-1:0] write_busy;
line_t write_data[RandLines];
strb_t write_mask[RandLines];
int unsigned rand_answered;
int unsigned rand_retries;
int unsigned rand_errors;
int unsigned act_count[16];
int unsigned retry_count[8];
int unsigned hit_pulses;
int unsigned miss_pulses;

// Lookups read the testbench's tags when they enter T3. An install in
// flight counts as resident, as the declared tag set would make it.
function automatic void prepare(ref cb_pipe_t op);
  int unsigned i;
  if (op.op.kind == OpInstall) begin
    i = line_index(op.op.line);
    if (slot_of(
            op.op.dline
        ) >= 0 && slot_reserved[slot_of(
            op.op.dline
        )] && slot_mshr[slot_of(
            op.op.dline
        )] == int'(op.op.mshr)) begin
      inst_pending[i] = 1'b1;
      inst_slot[i] = slot_of(op.op.dline);
    end
  end else if (op.op.kind != OpNone) begin
    i = line_index(op.op.line);
    op.hit = res_valid[i] || inst_pending[i];
    op.hit_line = slot_line(res_valid[i] ? res_slot[i] : inst_slot[i]);
  end
endfunction

function automatic void send_pending(pid_t p);
  for (int i = 0; i < part_pending[p].size(); i++) begin
    part_pending[p][i].op.op.gen = part_gen[p];
    t3_q.push_back(part_pending[p][i].op);
  end
endfunction

// A response can leave while its op is held in K, ahead of the commit.
bit committed_early[int];
line_t key_data[int];  // data of each write request

function automatic void commit_request(pid_t p, int key);
  if (committed_early.exists(key)) begin
    committed_early.delete(key);
    return;
  end
  if (part_pending[p].size() == 0 || part_pending[p][0].key != key) begin
    fail($sformatf("request %0d of partition %0d committed out of order", key, p));
    return;
  end
  outstanding[key] = part_pending[p].pop_front();
endfunction

function automatic void answer_early(int key);
  if (!outstanding.exists(key) && k_q.valid && int'({k_q.op.port, k_q.op.tag}) == key) begin
    commit_request(k_q.op.pid, key);
    committed_early[key] = 1'b1;
  end
endfunction

function automatic void check_read(int key, logic [1:0] resp, line_t data);
  rand_req_t req;
  int unsigned i;
  bit ok;
  answer_early(key);
  if (!outstanding.exists(key)) begin
    fail($sformatf("read response for unknown request %0d", key));
    return;
  end
  req = outstanding[key];
  outstanding.delete(key);
  i  = line_index(req.op.op.line);
  ok = 1'b0;
  for (int v = int'(req.first_version); v < versions[i].size(); v++)
  if (versions[i][v] == data) ok = 1'b1;
  if (write_busy[i] && merge(versions[i][$], write_data[i], write_mask[i]) == data) ok = 1'b1;
  if (resp != RespOkay && req.op.op.pid != PidNone) begin
    fail($sformatf("read %0d of line %0h: resp %0d", key, req.op.op.line, resp));
  end else if (resp == RespOkay && !ok) begin
    fail($sformatf("read %0d of line %0h returned a value never written", key, req.op.op.line));
  end
  if (resp != RespOkay) rand_errors++;
  rand_answered++;
endfunction

function automatic void check_write(int key, logic [1:0] resp);
  rand_req_t   req;
  int unsigned i;
  answer_early(key);
  if (!outstanding.exists(key)) begin
    fail($sformatf("write response for unknown request %0d", key));
    return;
  end
  req = outstanding[key];
  outstanding.delete(key);
  i = line_index(req.op.op.line);
  // a write answered SLVERR has no effect
  if (resp != RespOkay && req.op.op.pid != PidNone) begin
    fail($sformatf("write %0d of line %0h: resp %0d", key, req.op.op.line, resp));
  end
  if (resp == RespOkay) versions[i].push_back(merge(versions[i][$], write_data[i], write_mask[i]));
  else rand_errors++;
  write_busy[i] = 1'b0;
  rand_answered++;
endfunction

// One clock edge of the testbench's side of the slice, before T3 loads.
task automatic random_step();
  int slot;
  int unsigned i;
  int key;

  if (trace && t3.valid) begin
    $display("%0d T3 p%0d key %0d %s line %0h hit %0d gen %0d/%0d commit %0d/%0d/%s", cycle,
             t3.op.pid, int'({t3.op.port, t3.op.tag}), t3.op.kind.name(), t3.op.line, t3.hit,
             t3.op.gen, part_gen[t3.op.pid], commit.valid, commit.retry, commit.cause.name());
  end

  // statistics
  if (hit_stat) hit_pulses++;
  if (miss_stat) miss_pulses++;

  // a retry blocks the partition from its commit on, as in the crossbar
  if (commit.valid && commit.retry) begin
    part_blocked[commit.pid]  = 1'b1;
    part_retry_at[commit.pid] = cycle;
  end

  // claims of this cycle's K decision
  if (alloc_req.valid && alloc_rsp.ok && !alloc_rsp.no_cluster && !hold_back) begin
    slot = slot_of(alloc_rsp.line);
    if (slot >= 0) begin
      slot_reserved[slot] = 1'b1;
      slot_mshr[slot] = -1;
    end
  end

  // a capacity victim leaves the data store at D3, as its tag does
  if (!hold_back && d3.valid && d3.act == ActAlloc && d3.avictim && slot_of(d3.aline) >= 0) begin
    slot = slot_of(d3.aline);
    if (slot_used[slot]) begin
      res_valid[slot_addr[slot]] = 1'b0;
      slot_used[slot] = 1'b0;
    end
  end

  // the op leaving K
  if (!hold_back && k_q.valid && k_q.op.kind != OpNone) begin
    i   = line_index(k_q.op.line);
    key = int'({k_q.op.port, k_q.op.tag});
    act_count[k_q.act]++;
    if (k_q.act == ActRetry) retry_count[k_q.retry]++;
    if (k_q.act == ActRetry && k_q.retry == RetryNone) begin
      fail($sformatf(
           "retry of %0d (%s, line %0h) names no cause", key, k_q.op.kind.name(), k_q.op.line));
    end
    if (trace)
      $display(
          "%0d K p%0d key %0d %s line %0h act %s gen %0d/%0d",
          cycle,
          k_q.op.pid,
          key,
          k_q.op.kind.name(),
          k_q.op.line,
          k_q.act.name(),
          k_q.op.gen,
          part_gen[k_q.op.pid]
      );
    case (k_q.act)
      ActAlloc: begin
        slot = slot_of(k_q.aline);
        if (slot < 0) begin
          fail("allocation of a line the partition does not own");
        end else begin
          slot_mshr[slot] = int'(k_q.kmshr);
        end
        commit_request(k_q.op.pid, key);
      end
      ActInstall: begin
        slot = slot_of(k_q.op.dline);
        inst_pending[i] = 1'b0;
        if (res_valid[i]) fail($sformatf("install of resident line %0h", k_q.op.line));
        res_valid[i] = 1'b1;
        res_slot[i] = slot;
        res_data[i] = k_q.wdata;
        res_dirty[i] = k_q.op.dirty;
        slot_used[slot] = 1'b1;
        slot_addr[slot] = i;
        slot_reserved[slot] = 1'b0;
      end
      ActDrop: begin
        inst_pending[i] = 1'b0;
      end
      ActReadHit: begin
        hit_data[key] = res_data[i];
        commit_request(k_q.op.pid, key);
      end
      ActWriteHit: begin
        if (k_q.wdata != key_data[key] && k_q.op.mask == AllBytesMask) begin
          fail($sformatf(
               "write hit %0d of line %0h carries %h, expected %h",
               key,
               k_q.op.line,
               k_q.wdata[31:0],
               key_data[key][31:0]
               ));
        end
        res_data[i]  = merge(res_data[i], key_data[key], k_q.op.mask);
        res_dirty[i] = 1'b1;
        commit_request(k_q.op.pid, key);
      end
      ActMerge, ActReadThru: begin
        commit_request(k_q.op.pid, key);
      end
      ActRetry: begin
        if (trace)
          $display(
              "%0d retry p%0d key %0d line %0h cause %s",
              cycle,
              k_q.op.pid,
              key,
              k_q.op.line,
              k_q.retry.name()
          );
        rand_retries++;
      end
      default: begin
      end
    endcase
  end

  // wake-ups resend the partition's uncommitted requests in order
  for (int p = 0; p < NumParts; p++) begin
    if (part_blocked[p] && wake[p] && cycle > part_retry_at[p]) begin
      part_blocked[p] = 1'b0;
      if (trace) $display("%0d wake p%0d resend %0d", cycle, p, part_pending[p].size());
      send_pending(pid_t'(p));
    end
  end

  // responses
  if (rsp_rd_valid)
    check_read(int'({rsp_rd.port, rsp_rd.tag}), rsp_rd.resp, rsp_rd.data);
  if (rsp_wr_valid) check_write(int'({rsp_wr.port, rsp_wr.tag}), rsp_wr.resp);

  // copies for the design's inputs, after this edge's updates
  slot_used_q <= slot_used;
  slot_addr_q <= slot_addr;
  slot_reserved_q <= slot_reserved;
  slot_mshr_q <= slot_mshr;
  res_data_q <= res_data;
  res_dirty_q <= res_dirty;
endtask


task automatic random_request(pid_t p, int unsigned i, op_kind_e kind, strb_t mask);
  rand_req_t req;
  line_t data;
  int key;
  data = data_of(int'($urandom()));
  req.op = request(kind, p, rand_line(i), mask, 1'b0, key);
  req.key = key;
  req.first_version = versions[i].size() - 1;
  if (kind != OpRead) begin
    write_busy[i] = 1'b1;
    write_data[i] = data;
    write_mask[i] = mask;
    wdata_slot[int'({req.op.op.port, req.op.op.wslot})] = data;
    key_data[key] = data;
    if (trace)
      $display(
          "%0d new write key %0d line %0h slot %0d/%0d data %h",
          cycle,
          key,
          req.op.op.line,
          req.op.op.port,
          req.op.op.wslot,
          data[31:0]
      );
  end
  part_pending[p].push_back(req);
  if (!part_blocked[p]) begin
    req.op.op.gen = part_gen[p];
    t3_q.push_back(req.op);
  end
endtask

task automatic test_random();
  int unsigned lookups;
  int unsigned choice;
  int unsigned i;
  pid_t p;
  int unsigned start;
  int unsigned expected;
  test_name = "random";
  $display("TEST %0d %s", cycle, test_name);
  rd_rsps.delete();
  wr_rsps.delete();
  for (int n = 0; n < int'(RandLines); n++) begin
    versions[n].delete();
    versions[n].push_back(mem_value(rand_line(n)));
  end
  res_valid = '0;
  inst_pending = '0;
  slot_used = '0;
  slot_reserved = '0;
  slot_used_q = '0;
  slot_reserved_q = '0;
  write_busy = '0;
  part_blocked = '0;
  rand_answered = 0;
  rand_retries = 0;
  rand_errors = 0;
  hit_pulses = 0;
  miss_pulses = 0;
  expected = 0;
  part_cfg[PidA].mshr_max = 7'd1;
  part_cfg[PidB].mshr_min = 7'd2;
  random_mode = 1'b1;

  for (int n = 0; n < int'(RandOps); n++) begin
    repeat ($urandom_range(0, 2)) @(negedge clk);
    rand_avail[int'(PidB)] = $urandom_range(0, 7) != 0;
    while (t3_q.size() > 4) @(negedge clk);
    choice = $urandom_range(0, 2);
    p = choice == 0 ? PidA : choice == 1 ? PidB : PidNone;
    i = $urandom_range(0, RandLines - 1);
    choice = $urandom_range(0, 9);
    if (choice >= 5 && write_busy[i]) choice = 0;
    expected++;
    case (choice)
      5, 6: random_request(p, i, OpWrite, 64'h0000_0000_ffff_0000);
      7: random_request(p, i, OpWrite, AllBytesMask);
      8: random_request(p, i, OpStash, 64'h00ff_0000_0000_0000);
      9: random_request(p, i, OpStash, AllBytesMask);
      default: random_request(p, i, OpRead, '0);
    endcase
  end

  // drain, then read every line back alone
  rand_avail[int'(PidB)] = 1'b1;
  start = cycle;
  while (rand_answered < expected && cycle - start < 20 * WaitLimit) @(negedge clk);
  for (int n = 0; n < int'(RandLines); n++) begin
    expected++;
    random_request(PidA, n, OpRead, '0);
    start = cycle;
    while (rand_answered < expected && cycle - start < 4 * WaitLimit) @(negedge clk);
    if (rand_answered == expected && outstanding.size() != 0) fail("request left outstanding");
  end
  if (rand_answered != expected)
    fail($sformatf("%0d of %0d random requests answered", rand_answered, expected));
  $display("INFO random: %0d requests, %0d retries, %0d error responses", expected, rand_retries,
           rand_errors);
  for (int c = 0; c < 6; c++) $display("INFO random: retry %s %0d", retry_e'(c), retry_count[c]);
  // A write-around leaves K as a merge with no D work but counts as a miss,
  // so only the sum and the lower bounds are checked.
  lookups = act_count[ActReadHit] + act_count[ActWriteHit] + act_count[ActMerge] +
      act_count[ActAlloc] + act_count[ActReadThru];
  if (hit_pulses + miss_pulses != lookups) begin
    fail($sformatf(
         "%0d hits and %0d misses counted for %0d lookups", hit_pulses, miss_pulses, lookups));
  end
  if (hit_pulses < act_count[ActReadHit] + act_count[ActWriteHit]) fail("hits undercounted");
  if (miss_pulses < act_count[ActAlloc] + act_count[ActReadThru]) fail("misses undercounted");
  for (int a = 0; a < 11; a++) $display("INFO random: %s %0d", k_act_e'(a), act_count[a]);
  repeat (50) @(negedge clk);
  part_cfg[PidA].mshr_max = MshrCountW'(Cfg.NumMshr);
  part_cfg[PidB].mshr_min = '0;
  random_mode = 1'b0;
  rd_rsps.delete();
  wr_rsps.delete();
  k_results.delete();
endtask
