// Unit test of cb_tag: lookups, invalidations and relocations against posted tag writes.
module tb_cb_tag_stage;
  import cb_pkg::*;

  localparam cb_cfg_t Cfg = CbCfgReduced;
  localparam int unsigned Ways = Cfg.BaseWays + Cfg.ReserveWays;
  localparam int unsigned Sets = Cfg.TagSets;
  localparam int unsigned Banks = Cfg.TagBanks;
  localparam int unsigned Rows = Sets / Banks;
  localparam int unsigned Lanes = 4;  // posted-write lanes of cb_tag_post
  localparam int unsigned IssueToHead = CipherStages;  // cycles from issue to the buffer head
  localparam int unsigned LinesPerGroup = 3;
  localparam int unsigned Offsets = 8;  // meeting cycles swept after the base write
  localparam int unsigned WatchdogCycles = 200000;

  // DUT
  logic clk;
  logic rst_n;
  cb_pipe_t cipher_q[CipherStages+1];
  cb_pipe_t c11;
  logic issue_valid;
  logic credit;
  cb_pipe_t t3;
  logic rekey_mode;
  logic epoch;
  cb_tinv_req_t tinv_req;
  cb_tinv_rsp_t tinv_rsp;
  logic init_done;
  logic sae;
  cb_err_evt_t err;
  logic ecc_corr;
  cb_pipe_t k1_stage;  // relocations in K1 and the K register, as cb_mshr holds them
  cb_pipe_t kreg_stage;
  cb_walk_rsp_t walk_rsp;
  rand_t sys_draw;

  initial clk = 1'b0;
  always #5 clk = !clk;

  cb_tag #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .issue_valid_i(issue_valid),
      .c11_i        (c11),
      .credit_o     (credit),
      .hold_back_i  (1'b0),
      .t3_o         (t3),
      .rsv_ways_i   (WayW'(Cfg.ReserveWays)),
      .epoch_i      (epoch),
      .rekey_mode_i (rekey_mode),
      .sys_avail_i  (1'b1),
      .sys_draw_i   (sys_draw),
      .sys_pop_o    (),
      .rand_switch_i(1'b0),
      .tinv_req_i   (tinv_req),
      .tinv_rsp_o   (tinv_rsp),
      .init_done_o  (init_done),
      .sae_o        (sae),
      .err_o        (err),
      .ecc_corr_o   (ecc_corr),
      .k_i          (kreg_stage),
      .walk_rsp_o   (walk_rsp),
      .empty_o      ()
  );

  assign c11 = cipher_q[CipherStages];
  assign issue_valid = cipher_q[0].valid;

  // MODEL
  // The tag store by location, written in the order the tag store posts its
  // writes: invalidations as they are taken, then relocations leaving the K
  // register, then installs leaving T3.
  typedef struct {
    logic        hit;
    cb_tag_loc_t hit_loc;
    line_idx_t   hit_line;
    logic        ins_valid;
    cb_tag_loc_t ins_loc;
  } expect_t;

  typedef struct {
    int unsigned  due;
    cb_tinv_rsp_t rsp;
  } tinv_expect_t;

  cb_tag_entry_t store[int unsigned];
  int unsigned home[line_addr_t];  // last location that held the line
  expect_t expected[$];
  cb_pipe_t issued_ops[$];
  int unsigned issued_at[$];
  int unsigned fastest;  // fewest cycles from issue to T1
  tinv_expect_t tinv_expected[$];
  cb_pipe_t issue_plan[int unsigned];  // by cycle of issue
  cb_tinv_req_t tinv_plan[int unsigned];  // by cycle of the request

  string test_name;
  int unsigned cycle;
  int unsigned credits;
  int unsigned last_output;

  function automatic int unsigned key_of(cb_tag_loc_t loc);
    return (int'(loc.skew) * Sets + int'(loc.set)) * Ways + int'(loc.way);
  endfunction

  function automatic cb_tag_entry_t entry_at(cb_tag_loc_t loc);
    if (store.exists(key_of(loc))) return store[key_of(loc)];
    return '0;
  endfunction

  function automatic void fail(input string reason);
    $display("FAIL %s: %s (cycle %0d)", test_name, reason, cycle);
    $fatal(1);
  endfunction

  function automatic void model_write(cb_tag_loc_t loc, cb_tag_entry_t entry);
    store[key_of(loc)] = entry;
    if (entry.valid) home[entry.line] = key_of(loc);
  endfunction

  function automatic cb_tag_loc_t loc_at(logic skew, set_t set, int unsigned way);
    cb_tag_loc_t loc;
    loc.skew = skew;
    loc.set  = set;
    loc.way  = WayW'(way);
    return loc;
  endfunction

  // Lookups read the current-key sets, and during a rekey the next-key sets
  // too. Installs place by the free ways of their sets, the skew with more
  // free ways first, a tie broken by the op. A relocation moves its line if
  // its old entry still holds it.
  function automatic expect_t evaluate(cb_pipe_t op);
    expect_t result;
    logic en[2][NumSkews];
    set_t group_set[2][NumSkews];
    int unsigned free_count[NumSkews];
    int unsigned valid_count[NumSkews];
    int first_free[NumSkews];
    int place_group;
    logic place;
    logic full;
    logic still;
    cb_tag_entry_t old_entry;
    result = '{default: '0};
    for (int skew = 0; skew < NumSkews; skew++) begin
      group_set[0][skew] = op.idx[skew];
      group_set[1][skew] = op.nidx[skew];
      en[0][skew] = (op.op.kind != OpInstall) || !rekey_mode;
      en[1][skew] = rekey_mode;
      free_count[skew] = 0;
      valid_count[skew] = 0;
      first_free[skew] = -1;
    end
    if (op.op.kind == OpReloc) begin
      en[0] = '{1'b0, 1'b0};
      en[0][op.op.tloc.skew] = 1'b1;
      group_set[0][op.op.tloc.skew] = op.op.tloc.set;
    end
    place_group = (op.op.kind == OpInstall && !rekey_mode) ? 0 : 1;

    for (int group = 0; group < 2; group++) begin
      for (int skew = 0; skew < NumSkews; skew++) begin
        if (!en[group][skew]) continue;
        for (int way = 0; way < Ways; way++) begin
          cb_tag_entry_t entry;
          entry = entry_at(loc_at(1'(skew), group_set[group][skew], way));
          if (entry.valid && entry.epoch == (group == 0 ? epoch : !epoch) &&
              entry.line == op.op.line) begin
            result.hit = 1'b1;
            result.hit_loc = loc_at(1'(skew), group_set[group][skew], way);
            result.hit_line = entry.fwd;
          end
          if (group == place_group) begin
            if (!entry.valid) free_count[skew]++;
            if (!entry.valid && first_free[skew] < 0) first_free[skew] = way;
            if (entry.valid) valid_count[skew]++;
          end
        end
      end
    end
    full = free_count[0] == 0 && free_count[1] == 0;
    if (free_count[0] != free_count[1]) place = free_count[1] > free_count[0];
    else place = op.op.tie;

    case (op.op.kind)
      OpInstall: begin
        if (full) fail("the test drove an install into two full sets");
        result.ins_valid = 1'b1;
        result.ins_loc = loc_at(place, group_set[place_group][place], first_free[place]);
      end
      OpReloc: begin
        old_entry = entry_at(op.op.tloc);
        still = old_entry.valid && old_entry.epoch == epoch && old_entry.line == op.op.line &&
            old_entry.fwd == op.op.dline;
        if (full || (valid_count[0] >= Ways - 2 && valid_count[1] >= Ways - 2))
          fail("the test drove a relocation into crowded sets");
        result.hit = still;
        result.hit_loc = op.op.tloc;
        result.hit_line = op.op.dline;
        result.ins_valid = still;
        result.ins_loc = loc_at(place, group_set[1][place], first_free[place]);
      end
      default: ;
    endcase
    return result;
  endfunction

  // An invalidation is answered from the store as it is taken, and clears a
  // matching or forced entry.
  function automatic void take_tinv(cb_tinv_req_t req);
    tinv_expect_t want;
    cb_tag_entry_t entry;
    entry = entry_at(req.loc);
    want.due = cycle + 2;
    want.rsp = '0;
    want.rsp.valid = 1'b1;
    want.rsp.entry = entry;
    want.rsp.match = entry.valid && entry.fwd == req.line;
    tinv_expected.push_back(want);
    if (want.rsp.match) model_write(req.loc, '0);
  endfunction

  // MEETINGS
  // Counted from inside the tag store: an invalidation as it is taken, and a
  // lookup or relocation at the buffer head with its sets enabled, against a
  // write being posted (phase 0), held in the stage (1) or in the slots (2),
  // to the same location (relation 0) or another way of the same set (1).
  localparam int unsigned KindTinv = 0;
  localparam int unsigned KindLookup = 1;
  localparam int unsigned KindReloc = 2;
  int unsigned meet[3][2][3];
  int unsigned meet_reloc_write;  // invalidations of a relocation's staged write

  task automatic count_meet(input int unsigned kind, input cb_tag_loc_t write_loc,
                            input int unsigned phase);
    cb_tag_loc_t mine;
    logic same_set;
    same_set = 1'b0;
    if (kind == KindTinv) begin
      mine = tinv_req.loc;
      same_set = write_loc.skew == mine.skew && write_loc.set == mine.set;
    end else begin
      cb_pipe_t head;
      head = u_dut.head;
      mine = (kind == KindReloc) ? head.op.tloc : '0;
      if (kind == KindLookup && home.exists(head.op.line)) begin
        mine.skew = 1'(home[head.op.line] / (Sets * Ways));
        mine.set  = SetW'((home[head.op.line] / Ways) % Sets);
        mine.way  = WayW'(home[head.op.line] % Ways);
      end
      for (int group = 0; group < 2; group++) begin
        if (u_dut.probe_en[group][write_loc.skew] &&
            u_dut.probe_set[group][write_loc.skew] == write_loc.set)
          same_set = 1'b1;
      end
    end
    if (!same_set) return;
    if (write_loc == mine) meet[kind][0][phase]++;
    else meet[kind][1][phase]++;
  endtask

  task automatic count_meetings();
    int unsigned kind;
    logic head_reads;
    head_reads = u_dut.head.valid &&
        (u_dut.head.op.kind inside {OpRead, OpWrite, OpStash, OpMaintAddr, OpReloc});
    kind = (u_dut.head.op.kind == OpReloc) ? KindReloc : KindLookup;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (u_dut.u_post.push[lane]) begin
        if (tinv_req.valid) count_meet(KindTinv, u_dut.u_post.push_loc[lane], 0);
        if (head_reads) count_meet(kind, u_dut.u_post.push_loc[lane], 0);
      end
      if (u_dut.u_post.u_wbuf.stage_valid_q[lane]) begin
        if (tinv_req.valid) count_meet(KindTinv, u_dut.u_post.u_wbuf.stage_loc_q[lane], 1);
        if (tinv_req.valid && lane inside {1, 2} &&
            u_dut.u_post.u_wbuf.stage_loc_q[lane] == tinv_req.loc)
          meet_reloc_write++;
        if (head_reads) count_meet(kind, u_dut.u_post.u_wbuf.stage_loc_q[lane], 1);
      end
    end
    for (int slot = 0; slot < int'(u_dut.u_post.u_wbuf.count_q); slot++) begin
      if (tinv_req.valid) count_meet(KindTinv, u_dut.u_post.u_wbuf.loc_q[slot], 2);
      if (head_reads) count_meet(kind, u_dut.u_post.u_wbuf.loc_q[slot], 2);
    end
  endtask

  // CYCLE
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (cycle > WatchdogCycles) fail("watchdog");
      if (expected.size() > 0 && cycle - last_output > 2000) fail("no progress at T3");
      if (sae) fail("SAE in a test that never fills a set");
      if (err.valid || ecc_corr) fail("tag error in a test without faults");
      count_meetings();

      // Relocations post their writes as they leave the K register
      if (kreg_stage.valid && kreg_stage.act == ActReloc) begin
        model_write(kreg_stage.op.tloc, '0);
        model_write(kreg_stage.ins_loc, '{valid: 1'b1, epoch: !epoch, line: kreg_stage.op.line,
                                          fwd: kreg_stage.op.dline});
      end
      kreg_stage <= k1_stage;
      k1_stage <= '0;

      // T3 output
      if (t3.valid) begin
        expect_t want;
        if (expected.size() == 0) fail("T3 output with nothing expected");
        want = expected.pop_front();
        last_output <= cycle;
        if (t3.hit !== want.hit || (want.hit && (t3.hit_loc !== want.hit_loc ||
            t3.hit_line !== want.hit_line)) || t3.ins_valid !== want.ins_valid ||
            (want.ins_valid && t3.ins_loc !== want.ins_loc) || t3.sae !== 1'b0) begin
          $display("  seen: hit %0d at %p line %h, install %0d at %p", t3.hit, t3.hit_loc,
                   t3.hit_line, t3.ins_valid, t3.ins_loc);
          $display("  want: hit %0d at %p line %h, install %0d at %p", want.hit, want.hit_loc,
                   want.hit_line, want.ins_valid, want.ins_loc);
          fail($sformatf("T3 output differs for %s of line %h", t3.op.kind.name(), t3.op.line));
        end
        if (t3.op.kind == OpInstall) begin
          model_write(want.ins_loc, '{valid: 1'b1, epoch: rekey_mode ? !epoch : epoch,
                                      line: t3.op.line, fwd: t3.op.dline});
        end
        if (t3.op.kind == OpReloc) begin
          cb_pipe_t next_k1;
          next_k1 = t3;
          next_k1.act = (want.hit && want.ins_valid) ? ActReloc : ActDrop;
          k1_stage <= next_k1;
        end
      end

      // Invalidation taken this cycle
      if (tinv_req.valid) take_tinv(tinv_req);

      // Op entering T1 this cycle
      if (u_dut.head_go) begin
        cb_pipe_t entering;
        if (issued_ops.size() == 0) fail("op enters T1 that was never issued");
        entering = issued_ops.pop_front();
        if (u_dut.head.op !== entering.op) fail("front buffer changed or reordered an op");
        if (cycle - issued_at[0] < fastest) fastest = cycle - issued_at[0];
        void'(issued_at.pop_front());
        expected.push_back(evaluate(entering));
      end

      // Invalidation answers
      if (tinv_rsp.valid) begin
        if (tinv_expected.size() == 0) fail("invalidation answer with no request");
        if (tinv_expected[0].due != cycle) fail("invalidation answer not two cycles after its request");
        if (tinv_rsp.match !== tinv_expected[0].rsp.match || tinv_rsp.uncorr !== 1'b0 ||
            tinv_rsp.entry !== tinv_expected[0].rsp.entry) begin
          $display("  seen %p", tinv_rsp);
          $display("  want %p", tinv_expected[0].rsp);
          fail("invalidation answer differs");
        end
        void'(tinv_expected.pop_front());
      end else if (tinv_expected.size() > 0 && tinv_expected[0].due <= cycle) begin
        fail("invalidation answer missing");
      end
    end

    // NEXT CYCLE
    // Planned ops are issued in their cycle, and the plan never outruns the
    // issue credits.
    if (credit) credits++;
    for (int stage = CipherStages; stage > 0; stage--) cipher_q[stage] <= cipher_q[stage-1];
    cipher_q[0] <= '0;
    if (issue_plan.exists(cycle + 1)) begin
      if (credits == 0) fail("op planned with no issue credit");
      cipher_q[0] <= issue_plan[cycle+1];
      issued_ops.push_back(issue_plan[cycle+1]);
      issued_at.push_back(cycle + 1);
      credits--;
      issue_plan.delete(cycle + 1);
    end
    tinv_req <= '0;
    if (tinv_plan.exists(cycle + 1)) begin
      tinv_req <= tinv_plan[cycle+1];
      tinv_plan.delete(cycle + 1);
    end
    sys_draw <= $urandom;
  end

  // OPS
  int unsigned groups;
  line_addr_t group_line[int unsigned];  // by group and index
  set_t group_idx[int unsigned];  // by group and skew
  set_t group_nidx[int unsigned];
  line_idx_t fwd_of[line_addr_t];

  function automatic cb_pipe_t make_op(op_kind_e kind, line_addr_t line, int group);
    cb_pipe_t pipe;
    pipe = '0;
    pipe.valid = 1'b1;
    pipe.op.kind = kind;
    pipe.op.line = line;
    pipe.op.dline = fwd_of[line];
    pipe.op.tie = 1'($urandom);
    pipe.op.no_defer = 1'b1;
    for (int skew = 0; skew < NumSkews; skew++) begin
      pipe.idx[skew]  = group_idx[group*NumSkews+skew];
      pipe.nidx[skew] = group_nidx[group*NumSkews+skew];
    end
    return pipe;
  endfunction

  function automatic cb_tag_loc_t home_of(line_addr_t line);
    return loc_at(1'(home[line] / (Sets * Ways)), SetW'((home[line] / Ways) % Sets),
                  home[line] % Ways);
  endfunction

  function automatic void plan_issue(int unsigned at, cb_pipe_t op);
    if (issue_plan.exists(at)) fail("two ops planned for one issue cycle");
    issue_plan[at] = op;
  endfunction

  function automatic void plan_tinv(int unsigned at, cb_tag_loc_t loc, line_idx_t line);
    cb_tinv_req_t req;
    req = '0;
    req.valid = 1'b1;
    req.loc = loc;
    req.line = line;
    if (tinv_plan.exists(at)) fail("two invalidations planned for one cycle");
    tinv_plan[at] = req;
  endfunction

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic drain();
    while (issue_plan.size() > 0 || tinv_plan.size() > 0 || issued_ops.size() > 0 ||
           expected.size() > 0 || tinv_expected.size() > 0 || k1_stage.valid || kreg_stage.valid ||
           u_dut.wbuf_count != 0)
      @(posedge clk);
    wait_cycles(4);
  endtask

  // A group of lines that share both current-key sets and both next-key
  // sets. Next-key sets sit in the other bank, so no lookup takes a split read.
  function automatic int new_group();
    int group;
    group = groups++;
    for (int skew = 0; skew < NumSkews; skew++) begin
      group_idx[group*NumSkews+skew] = SetW'((group * 7 + skew * 13) % Sets);
      group_nidx[group*NumSkews+skew] =
          SetW'((int'(group_idx[group*NumSkews+skew]) + 1 + Banks * $urandom_range(Rows - 1)) % Sets);
    end
    for (int index = 0; index < LinesPerGroup; index++) begin
      line_addr_t line;
      line = line_addr_t'({$urandom, $urandom});
      group_line[group*LinesPerGroup+index] = line;
      fwd_of[line] = LineIdxW'($urandom);
    end
    return group;
  endfunction

  // Every line of a group that the store still holds is invalidated, which
  // keeps the sets of later groups nearly empty.
  task automatic clear_group(int group);
    int unsigned at;
    at = cycle + 2;
    for (int index = 0; index < LinesPerGroup; index++) begin
      line_addr_t line;
      line = group_line[group*LinesPerGroup+index];
      if (home.exists(line) && entry_at(home_of(line)).valid &&
          entry_at(home_of(line)).line == line) begin
        plan_tinv(at, home_of(line), fwd_of[line]);
        at++;
      end
    end
    drain();
  endtask

  // Installs each line of a group, each followed at once by lookups of its
  // line and of the group's first line, which meet the install's write at
  // every step of its way to the RAM.
  task automatic install_group(int group);
    int unsigned at;
    at = cycle + 4;
    for (int index = 0; index < LinesPerGroup; index++) begin
      line_addr_t line;
      line = group_line[group*LinesPerGroup+index];
      plan_issue(at, make_op(OpInstall, line, group));
      plan_issue(at + 1, make_op(OpRead, line, group));
      plan_issue(at + 2, make_op(OpRead, group_line[group*LinesPerGroup], group));
      at += 3;
    end
    drain();
  endtask

  // Two lines of the group that share a set, the first and a second
  function automatic void pick_pair(int group, output line_addr_t first, output line_addr_t second);
    for (int one = 0; one < LinesPerGroup; one++) begin
      for (int two = 0; two < LinesPerGroup; two++) begin
        cb_tag_loc_t a;
        cb_tag_loc_t b;
        if (one == two) continue;
        a = home_of(group_line[group*LinesPerGroup+one]);
        b = home_of(group_line[group*LinesPerGroup+two]);
        if (a.skew == b.skew && a.set == b.set) begin
          first  = group_line[group*LinesPerGroup+one];
          second = group_line[group*LinesPerGroup+two];
          return;
        end
      end
    end
    fail("no two lines of a group share a set");
  endfunction

  // One meeting: an invalidation clears the first line at cycle base, so its
  // write is posted at base + 1 and is in the stage at base + 2. An op of kind
  // reaches the buffer head and a second invalidation is taken at base +
  // offset, against the same location or the second line's.
  task automatic meet_once(int group, op_kind_e kind, int unsigned offset, bit same_location);
    line_addr_t first;
    line_addr_t second;
    line_addr_t target;
    int unsigned base;
    cb_pipe_t op;
    pick_pair(group, first, second);
    target = same_location ? first : second;
    base = cycle + IssueToHead + 4;
    op = make_op(kind, target, group);
    op.op.tloc = home_of(target);
    plan_tinv(base, home_of(first), fwd_of[first]);
    if (offset > 0) plan_tinv(base + offset, home_of(target), fwd_of[target]);
    plan_issue(base + offset - IssueToHead, op);
    if (kind == OpReloc) plan_issue(base + offset - IssueToHead + 1, make_op(OpRead, target, group));
    drain();
  endtask

  // A relocation followed by an invalidation of its old location and one of
  // the location it is expected to move to, a growing number of cycles after it
  // reads its sets.
  task automatic reloc_then_tinv(int group, int unsigned offset);
    line_addr_t first;
    line_addr_t second;
    cb_pipe_t op;
    int unsigned head_at;
    int unsigned old_at;
    int unsigned new_at;
    expect_t move;
    pick_pair(group, first, second);
    op = make_op(OpReloc, first, group);
    op.op.tloc = home_of(first);
    move = evaluate(op);
    head_at = cycle + IssueToHead + 4;
    plan_issue(head_at - IssueToHead, op);
    plan_issue(head_at - IssueToHead + 1, make_op(OpRead, first, group));
    old_at = head_at + 3 + offset % 5;
    new_at = head_at + 4 + (offset / 4) % 4;
    if (new_at == old_at) new_at += 4;
    plan_tinv(old_at, home_of(first), fwd_of[first]);
    plan_tinv(new_at, move.ins_loc, fwd_of[first]);
    drain();
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "cb_tag_stage";
    // Fall from high, so that the reset stages see an edge whatever the
    // random start value of rst_n
    rst_n = 1'b1;
    #0 rst_n = 1'b0;
    for (int stage = 0; stage <= CipherStages; stage++) cipher_q[stage] = '0;
    credits = Cfg.FrontBufDepth;
    tinv_req = '0;
    k1_stage = '0;
    kreg_stage = '0;
    rekey_mode = 1'b0;
    epoch = 1'b0;
    sys_draw = '0;
    cycle = 0;
    last_output = 0;
    fastest = WatchdogCycles;
    meet_reloc_write = 0;
    groups = 0;
    for (int kind = 0; kind < 3; kind++) begin
      for (int relation = 0; relation < 2; relation++) begin
        for (int phase = 0; phase < 3; phase++) meet[kind][relation][phase] = 0;
      end
    end
    wait_cycles(3);
    @(negedge clk);
    rst_n = 1'b1;
    while (!init_done) @(posedge clk);
    wait_cycles(2);

    // Lookups and invalidations against an invalidation's write
    for (int unsigned offset = 0; offset < Offsets; offset++) begin
      for (int same = 0; same < 2; same++) begin
        int group;
        group = new_group();
        install_group(group);
        meet_once(group, OpRead, offset, same[0]);
        clear_group(group);
      end
    end

    // Relocations against an invalidation's write, and invalidations against
    // a relocation's writes
    for (int unsigned offset = 0; offset < Offsets; offset++) begin
      for (int same = 0; same < 2; same++) begin
        int group;
        group = new_group();
        install_group(group);
        rekey_mode = 1'b1;
        meet_once(group, OpReloc, offset, same[0]);
        rekey_mode = 1'b0;
        clear_group(group);
        group = new_group();
        install_group(group);
        rekey_mode = 1'b1;
        reloc_then_tinv(group, 2 * offset + same);
        rekey_mode = 1'b0;
        clear_group(group);
      end
    end

    // TOTALS
    if (fastest != IssueToHead) fail($sformatf("ops took %0d cycles from issue to T1", fastest));
    $display("invalidations of a staged relocation write: %0d", meet_reloc_write);
    if (meet_reloc_write == 0) fail("no invalidation met a staged relocation write");
    // TOTALS
    for (int kind = 0; kind < 3; kind++) begin
      $display("%s meets: same location %0d/%0d/%0d, same set %0d/%0d/%0d (posted/staged/slots)",
               kind == KindTinv ? "invalidation" : kind == KindLookup ? "lookup" : "relocation",
               meet[kind][0][0], meet[kind][0][1], meet[kind][0][2], meet[kind][1][0],
               meet[kind][1][1], meet[kind][1][2]);
      for (int relation = 0; relation < 2; relation++) begin
        for (int phase = 0; phase < 3; phase++) begin
          if (meet[kind][relation][phase] == 0)
            fail($sformatf("meeting case %0d/%0d/%0d not reached", kind, relation, phase));
        end
      end
    end
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
