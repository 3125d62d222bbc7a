// Unit test of cb_tag against an associative-array model of both skews.
module tb_cb_tag;
  import cb_pkg::*;

`ifdef CB_TAG_FULL
  localparam cb_cfg_t Cfg = CbCfgFull;
  localparam int unsigned LinePool = 600;
  localparam int unsigned SetPool = 8;  // sets per skew that lines map to, to force collisions
  localparam int unsigned RandomOps = 6000;
`else
  localparam cb_cfg_t Cfg = CbCfgReduced;
  localparam int unsigned LinePool = 500;
  localparam int unsigned SetPool = 0;  // every set
  localparam int unsigned RandomOps = 12000;
`endif

  localparam int unsigned Ways = Cfg.BaseWays + Cfg.ReserveWays;
  localparam int unsigned Sets = Cfg.TagSets;
  localparam int unsigned Banks = Cfg.TagBanks;
  localparam int unsigned Rows = Sets / Banks;
  localparam int unsigned EntryWidth = $bits(cb_tag_entry_t);
  localparam int unsigned CodeWidth = EntryWidth + secded_check_width(EntryWidth);
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned TinvBacklog = 4;  // invalidations the data stage may hold back
  localparam int unsigned ProgressCycles = 3000;

  // DUT
  logic clk;
  logic rst_n;
  cb_pipe_t c11;
  cb_pipe_t cipher_q[CipherStages+1];  // issue register, then an ideal C1 to C11
  logic issue_valid;
  logic credit;
  int credits;  // issue credits held by the testbench
  cb_pipe_t issued_ops[$];  // issued and not yet in T1, in order
  logic hold_back;
  logic hold_front;  // the head stays where it is
  cb_pipe_t t3;
  logic [WayW-1:0] rsv_ways;
  logic epoch;
  logic sys_avail;
  rand_t sys_draw;
  logic sys_pop;
  cb_tinv_req_t tinv_req;
  cb_tinv_rsp_t tinv_rsp;
  logic init_done;
  logic sae;
  cb_err_evt_t err;
  logic ecc_corr;
  logic rekey_mode;
  cb_pipe_t k1_stage;  // relocations in K1 and the K register, as cb_mshr holds them
  cb_pipe_t kreg_stage;
  cb_walk_rsp_t walk_rsp;

  initial clk = 1'b0;
  always #5 clk = !clk;

  cb_tag #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .issue_valid_i(issue_valid),
      .c11_i       (c11),
      .credit_o    (credit),
      .hold_back_i (hold_back),
      .t3_o        (t3),
      .rsv_ways_i  (rsv_ways),
      .epoch_i     (epoch),
      .rekey_mode_i(rekey_mode),
      .sys_avail_i (sys_avail),
      .sys_draw_i  (sys_draw),
      .sys_pop_o   (sys_pop),
      .rand_switch_i(1'b0),
      .tinv_req_i  (tinv_req),
      .tinv_rsp_o  (tinv_rsp),
      .init_done_o (init_done),
      .sae_o       (sae),
      .err_o       (err),
      .ecc_corr_o  (ecc_corr),
      .k_i         (kreg_stage),
      .walk_rsp_o  (walk_rsp),
      .empty_o     ()
  );

  assign hold_front = u_dut.head.valid && !u_dut.head_go;
  assign c11 = cipher_q[CipherStages];
  assign issue_valid = cipher_q[0].valid;

  // BACKDOOR
  // Flips stored code bits in one way RAM, only while no access is in flight.
  logic poke;
  logic poke_skew;
  int unsigned poke_bank;
  int unsigned poke_way;
  int unsigned poke_row;
  logic [CodeWidth-1:0] poke_mask;

  for (genvar skew = 0; skew < NumSkews; skew++) begin : g_poke_skew
    for (genvar bank = 0; bank < Banks; bank++) begin : g_poke_bank
      for (genvar way = 0; way < Ways; way++) begin : g_poke_way
        always @(negedge clk) begin
          if (poke && poke_skew == 1'(skew) && poke_bank == bank && poke_way == way) begin
            u_dut.g_skew[skew].g_bank[bank].u_bank.g_way[way].u_ram.g_model.memory_q[poke_row] ^=
                poke_mask;
          end
        end
      end
    end
  end

  // MODEL
  typedef struct {
    cb_tag_entry_t entry;
    int unsigned   flips;
  } slot_t;

  typedef struct {
    cb_pipe_t    pipe;    // expected T3 output
    logic        corr;
    logic        uncorr;
    logic [31:0] where;
  } expect_t;

  typedef struct {
    int unsigned  due;
    cb_tinv_rsp_t rsp;
  } tinv_expect_t;

  slot_t model[int unsigned];  // key: location
  set_t line_set[line_addr_t][NumSkews];
  set_t line_nset[line_addr_t][NumSkews];  // sets under the next key
  int unsigned line_loc[line_addr_t];  // lines whose tag is stored, by location key
  bit in_flight[line_addr_t];  // installs between issue and T3
  line_addr_t pool[LinePool];
  rand_t draws[$];
  expect_t expected[$];
  tinv_expect_t tinv_expected[$];
  logic [31:0] err_seen[$];
  logic [31:0] err_wanted[$];
  cb_pipe_t pending_ops[$];
  cb_pipe_t installs_ahead[$];  // installs between T1 and leaving T3
  cb_pipe_t relocs_ahead[$];  // relocations between T1 and leaving the K register
  cb_walk_rsp_t walk_expected[$];
  cb_pipe_t walker_ops[$];  // relocations made from walk answers
  int unsigned walk_next;  // next set of the testbench's walk, skew in the top bit
  slot_t split_snapshot[NumSkews][Ways];  // old sets as read by a split read

  string test_name;
  int unsigned cycle;
  int unsigned last_output;
  int unsigned corr_seen;
  int unsigned corr_wanted;
  int unsigned tinv_rate;  // percent of cycles
  int unsigned hold_rate;  // percent of cycles
  int unsigned avail_rate;  // percent of cycles
  bit sys_dry;  // system stream kept empty
  bit traffic_on;
  line_addr_t last_install;
  bit have_last_install;
  bit burst_mode;  // invalidate each placed install at once, four times in a row
  bit storm_mode;  // an invalidation every cycle into one bank, to fill the write buffer
  // Invalidations stand for ops in K to D3 or held back by the data stage, at
  // most one each, as the data stage sends them.
  bit token_stage[4];
  int unsigned token_backlog;
  cb_tinv_req_t tinv_script[$];
  line_addr_t injected[$];
  int unsigned injected_keys[$];  // locations given a double flip

  // Coverage of the cases this test is for
  int unsigned n_hit;
  int unsigned n_miss;
  int unsigned n_install;
  int unsigned n_tie;
  int unsigned n_sae;
  int unsigned n_sae_rsv[int unsigned];
  int unsigned n_tinv_match;
  int unsigned n_tinv_force;
  int unsigned n_tinv_miss;
  int unsigned n_tinv_addr;  // pointer agrees, address does not
  int unsigned n_tinv_uncorr;
  int unsigned n_tinv_forward;
  int unsigned n_corr_op;
  int unsigned n_uncorr_op;
  int unsigned n_stall_bank;
  int unsigned n_stall_declared;
  int unsigned n_stall_pending;
  int unsigned n_stall_draw;
  int unsigned n_stall_tinv;
  int unsigned n_reset_mid;
  int unsigned n_stall_wbuf;
  int unsigned n_tinv_stacked;  // an invalidation found two or more writes to its location pending
  int unsigned n_split;
  int unsigned n_walk;
  int unsigned n_reloc_moved;
  int unsigned n_reloc_deferred;
  int unsigned n_reloc_stale;
  int unsigned n_reloc_in_place;
  int unsigned n_reloc_sae;  // relocations that evicted their own line at K
  int unsigned sae_owed;  // SAE events not yet signalled on sae_o
  int unsigned sae_new;  // SAE events of this cycle, signalled from the next
  bit err_due;  // a lookup error must show on err_o this cycle
  logic [31:0] err_due_where;
  int unsigned n_new_hit;  // hits on a next-epoch tag during a rekey

  function automatic int unsigned key_of(logic skew, set_t set, int unsigned way);
    return (int'(skew) * Sets + int'(set)) * Ways + way;
  endfunction

  function automatic cb_tag_loc_t loc_of(int unsigned key);
    cb_tag_loc_t loc;
    loc.way  = WayW'(key % Ways);
    loc.set  = SetW'((key / Ways) % Sets);
    loc.skew = 1'(key / (Ways * Sets));
    return loc;
  endfunction

  function automatic logic [31:0] where_of(cb_tag_loc_t loc);
    return {15'b0, loc.skew, loc.set, loc.way};
  endfunction

  function automatic logic reads_tags(op_kind_e kind);
    return kind inside {OpRead, OpWrite, OpStash, OpInstall, OpMaintAddr, OpWalk, OpReloc};
  endfunction

  function automatic slot_t slot_at(int unsigned key);
    slot_t empty;
    empty.entry = '0;
    empty.flips = 0;
    if (model.exists(key)) return model[key];
    return empty;
  endfunction

  function automatic void fail(input string reason);
    $display("FAIL %s: %s (cycle %0d)", test_name, reason, cycle);
    $fatal(1);
  endfunction

  function automatic void show(input string label, input cb_pipe_t pipe);
    $display("  %s: valid %0d kind %s line %h idx %h/%h hit %0d at %p line %h uncorr %0d", label,
             pipe.valid, pipe.op.kind.name(), pipe.op.line, pipe.idx[0], pipe.idx[1], pipe.hit,
             pipe.hit_loc, pipe.hit_line, pipe.tag_uncorr);
    $display("  %s: install %0d at %p sae %0d at %p line %h dline %h", label, pipe.ins_valid,
             pipe.ins_loc, pipe.sae, pipe.sae_loc, pipe.sae_line, pipe.sae_dline);
  endfunction

  // A model write drops the line that was there from the line map.
  task automatic model_write(input int unsigned key, input cb_tag_entry_t entry);
    slot_t old;
    old = slot_at(key);
    if (old.entry.valid && line_loc.exists(old.entry.line) && line_loc[old.entry.line] == key) begin
      line_loc.delete(old.entry.line);
    end
    model[key].entry = entry;
    model[key].flips = 0;
    if (entry.valid) line_loc[entry.line] = key;
  endtask

  task automatic model_clear();
    model.delete();
    sae_owed = 0;
    sae_new = 0;
    err_due = 0;
    line_loc.delete();
    in_flight.delete();
    draws.delete();
    expected.delete();
    tinv_expected.delete();
    pending_ops.delete();
    installs_ahead.delete();
    relocs_ahead.delete();
    walk_expected.delete();
    walker_ops.delete();
    tinv_script.delete();
    injected.delete();
    injected_keys.delete();
    token_stage = '{default: 1'b0};
    token_backlog = 0;
    have_last_install = 1'b0;
  endtask

  // INDEXING
  // The testbench stands in for the cipher: each line gets fixed random sets.
  function automatic set_t random_set(int skew);
    if (SetPool == 0) return SetW'($urandom_range(Sets - 1));
    return SetW'(($urandom_range(SetPool - 1) * 37 + skew * 11) % Sets);
  endfunction

  // A next-key set is often in the bank of an old pool set, so that lookups
  // during a rekey take split reads at full size too.
  function automatic set_t random_next_set(int skew);
    return SetW'((int'(random_set(skew)) + Banks * $urandom_range(1)) % Sets);
  endfunction

  task automatic map_line(input line_addr_t line);
    if (line_set.exists(line)) return;
    for (int skew = 0; skew < NumSkews; skew++) begin
      line_set[line][skew]  = random_set(skew);
      line_nset[line][skew] = random_next_set(skew);
    end
  endtask

  // EXPECTED RESULT
  // Evaluated in the cycle the op reads its sets, which is when it enters T1. A
  // split read takes its old sets from the snapshot made when they were read.
  // Group 0 holds the old-key sets and group 1, during a rekey, the next-key sets.
  function automatic expect_t evaluate(input cb_pipe_t op_pipe, input int unsigned rsv,
                                       input bit split);
    expect_t result;
    cb_pipe_t pipe;
    int unsigned usable;
    int unsigned free_count[NumSkews];
    int unsigned valid_count[NumSkews];
    int first_free[NumSkews];
    logic place;
    int unsigned hits;
    bit en[2][NumSkews];
    set_t group_set[2][NumSkews];
    int place_group;
    slot_t old_slot;
    logic full;
    logic still;
    logic defer;
    logic in_place;
    cb_tag_loc_t placed;
    pipe = op_pipe;
    pipe.hit = 1'b0;
    pipe.hit_loc = '0;
    pipe.hit_line = '0;
    pipe.tag_uncorr = 1'b0;
    pipe.ins_valid = 1'b0;
    pipe.ins_loc = '0;
    pipe.sae = 1'b0;
    pipe.sae_loc = '0;
    pipe.sae_line = '0;
    pipe.sae_dline = '0;
    result.corr = 1'b0;
    result.uncorr = 1'b0;
    result.where = '0;
    if (!reads_tags(pipe.op.kind)) begin
      result.pipe = pipe;
      return result;
    end

    for (int skew = 0; skew < NumSkews; skew++) begin
      group_set[0][skew] = pipe.idx[skew];
      group_set[1][skew] = pipe.nidx[skew];
      en[0][skew] = 1'b0;
      en[1][skew] = 1'b0;
    end
    case (pipe.op.kind)
      OpWalk, OpReloc: begin
        en[0][pipe.op.tloc.skew] = 1'b1;
        group_set[0][pipe.op.tloc.skew] = pipe.op.tloc.set;
        if (pipe.op.kind == OpReloc) en[1] = '{1'b1, 1'b1};
      end
      OpInstall: begin
        if (rekey_mode) en[1] = '{1'b1, 1'b1};
        else en[0] = '{1'b1, 1'b1};
      end
      default: begin
        en[0] = '{1'b1, 1'b1};
        if (rekey_mode) en[1] = '{1'b1, 1'b1};
      end
    endcase
    place_group = (pipe.op.kind == OpInstall && !rekey_mode) ? 0 : 1;

    // A set that an older install or relocation will write must not be read before the write.
    for (int group = 0; group < 2; group++) begin
      for (int skew = 0; skew < NumSkews; skew++) begin
        if (!en[group][skew]) continue;
        foreach (installs_ahead[index]) begin
          if ((rekey_mode ? installs_ahead[index].nidx[skew] : installs_ahead[index].idx[skew]) ==
              group_set[group][skew])
            fail("read passed an install to its set");
        end
        foreach (relocs_ahead[index]) begin
          if (relocs_ahead[index].nidx[skew] == group_set[group][skew] ||
              (relocs_ahead[index].op.tloc.skew == 1'(skew) &&
               relocs_ahead[index].op.tloc.set == group_set[group][skew]))
            fail("read passed a relocation to its set");
        end
      end
    end

    usable = Cfg.BaseWays + ((rsv < Cfg.ReserveWays) ? rsv : Cfg.ReserveWays);
    hits   = 0;
    for (int skew = 0; skew < NumSkews; skew++) begin
      free_count[skew] = 0;
      valid_count[skew] = 0;
      first_free[skew] = -1;
    end
    for (int group = 0; group < 2; group++) begin
      for (int skew = 0; skew < NumSkews; skew++) begin
        if (!en[group][skew]) continue;
        for (int way = 0; way < Ways; way++) begin
          slot_t slot;
          if (group == 0 && split) slot = split_snapshot[skew][way];
          else slot = slot_at(key_of(1'(skew), group_set[group][skew], way));
          if (slot.flips == 1) result.corr = 1'b1;
          if (slot.flips >= 2 && !result.uncorr) begin
            result.uncorr = 1'b1;
            result.where  = where_of('{skew: 1'(skew), set: group_set[group][skew], way: WayW'(way)});
          end
          if (slot.flips < 2 && slot.entry.valid &&
              slot.entry.epoch == (group == 0 ? epoch : !epoch) &&
              slot.entry.line == pipe.op.line) begin
            hits++;
            pipe.hit = 1'b1;
            pipe.hit_loc = '{skew: 1'(skew), set: group_set[group][skew], way: WayW'(way)};
            pipe.hit_line = slot.entry.fwd;
            if (group == 1) n_new_hit++;
          end
          if (group == place_group) begin
            if (way < usable && (!slot.entry.valid || slot.flips >= 2)) begin
              free_count[skew]++;
              if (first_free[skew] < 0) first_free[skew] = way;
            end
            if (slot.entry.valid && slot.flips < 2) valid_count[skew]++;
          end
        end
      end
    end
    if (hits > 1) fail("model holds a line twice");
    pipe.tag_uncorr = result.uncorr;
    full = free_count[0] == 0 && free_count[1] == 0;
    if (free_count[0] > free_count[1]) place = 1'b0;
    else if (free_count[1] > free_count[0]) place = 1'b1;
    else place = pipe.op.tie;
    placed = '{skew: place, set: group_set[place_group][place], way: WayW'(first_free[place])};

    if (pipe.op.kind == OpWalk) begin
      cb_walk_rsp_t answer;
      answer = '0;
      answer.valid = 1'b1;
      answer.skew = pipe.op.tloc.skew;
      answer.set = pipe.op.tloc.set;
      for (int way = 0; way < Ways; way++) begin
        slot_t slot;
        if (split) fail("a walk-read took a split read");
        slot = slot_at(key_of(pipe.op.tloc.skew, pipe.op.tloc.set, way));
        answer.ways[way] = slot.entry.valid && slot.entry.epoch == epoch && slot.flips < 2;
        answer.line[way] = slot.entry.line;
        answer.fwd[way] = slot.entry.fwd;
      end
      walk_expected.push_back(answer);
      pipe.hit = 1'b0;
      pipe.hit_loc = '0;
      pipe.hit_line = '0;
    end else if (pipe.op.kind == OpReloc) begin
      if (split) old_slot = split_snapshot[pipe.op.tloc.skew][pipe.op.tloc.way];
      else old_slot = slot_at(key_of(pipe.op.tloc.skew, pipe.op.tloc.set, pipe.op.tloc.way));
      still = old_slot.flips < 2 && old_slot.entry.valid && old_slot.entry.epoch == epoch &&
          old_slot.entry.line == pipe.op.line && old_slot.entry.fwd == pipe.op.dline;
      in_place = pipe.nidx[pipe.op.tloc.skew] == pipe.op.tloc.set;
      defer = !pipe.op.no_defer &&
          ((full && !in_place) || (valid_count[0] >= Ways - 2 && valid_count[1] >= Ways - 2));
      pipe.hit = still;
      pipe.hit_loc = pipe.op.tloc;
      pipe.hit_line = pipe.op.dline;
      pipe.ins_valid = still && !defer;
      pipe.ins_loc = full ? pipe.op.tloc : placed;
      if (still && !defer && full && !in_place) begin
        pipe.sae = 1'b1;
        pipe.sae_loc = pipe.op.tloc;
        pipe.sae_line = pipe.op.line;
        pipe.sae_dline = pipe.op.dline;
      end
      if (!still) n_reloc_stale++;
      else if (defer) n_reloc_deferred++;
      else if (full && in_place) n_reloc_in_place++;
    end else if (pipe.op.kind == OpInstall) begin
      pipe.ins_valid = 1'b1;
      if (full) begin
        rand_t draw;
        int unsigned victim;
        int unsigned key;
        if (draws.size() == 0) fail("SAE with no system draw popped");
        draw = draws.pop_front();
        victim = int'((longint'(draw) * longint'(2 * usable)) >> 32);
        pipe.sae = 1'b1;
        pipe.ins_loc.skew = 1'(victim >= usable);
        pipe.ins_loc.way = WayW'(victim >= usable ? victim - usable : victim);
        pipe.ins_loc.set = group_set[place_group][pipe.ins_loc.skew];
        key = key_of(pipe.ins_loc.skew, pipe.ins_loc.set, pipe.ins_loc.way);
        pipe.sae_loc = pipe.ins_loc;
        pipe.sae_line = slot_at(key).entry.line;
        pipe.sae_dline = slot_at(key).entry.fwd;
      end else begin
        if (free_count[0] == free_count[1]) n_tie++;
        pipe.ins_loc = placed;
      end
    end
    result.pipe = pipe;
    return result;
  endfunction

  // OP BUILDERS
  function automatic cb_pipe_t make_op(input op_kind_e kind, input line_addr_t line);
    cb_pipe_t pipe;
    pipe = '0;
    pipe.valid = 1'b1;
    pipe.op.kind = kind;
    pipe.op.line = line;
    pipe.op.pid = PidW'($urandom);
    pipe.op.mask = {2{$urandom}};
    pipe.op.port = PortW'($urandom);
    pipe.op.tag = RobTagW'($urandom);
    pipe.op.gen = GenW'($urandom);
    pipe.op.mshr = MshrW'($urandom);
    pipe.op.dline = LineIdxW'($urandom);
    pipe.op.tie = 1'($urandom);
    pipe.wdata = {16{$urandom}};
    pipe.key_sel = 1'($urandom);
    pipe.nidx[0] = SetW'($urandom);
    pipe.nidx[1] = SetW'($urandom);
    if (line_set.exists(line)) begin
      pipe.idx[0] = line_set[line][0];
      pipe.idx[1] = line_set[line][1];
      pipe.nidx[0] = line_nset[line][0];
      pipe.nidx[1] = line_nset[line][1];
    end
    return pipe;
  endfunction

  task automatic queue_lookup(input line_addr_t line);
    op_kind_e kinds[4] = '{OpRead, OpWrite, OpStash, OpMaintAddr};
    map_line(line);
    pending_ops.push_back(make_op(kinds[$urandom_range(3)], line));
  endtask

  task automatic queue_install(input line_addr_t line);
    map_line(line);
    in_flight[line] = 1'b1;
    last_install = line;
    have_last_install = 1'b1;
    pending_ops.push_back(make_op(OpInstall, line));
  endtask

  // A line that no tag holds and no install carries
  function automatic bit absent(input line_addr_t line);
    return !line_loc.exists(line) && !in_flight.exists(line);
  endfunction

  // The testbench walks the old sets in order and relocates what the answers hold
  task automatic queue_walker_op();
    cb_pipe_t op;
    if (walker_ops.size() > 0 && (walk_next >= 2 * Sets || $urandom_range(3) != 0)) begin
      pending_ops.push_back(walker_ops.pop_front());
    end else if (walk_next < 2 * Sets) begin
      op = make_op(OpWalk, {$urandom, $urandom});
      op.op.tloc = '{skew: 1'(walk_next / Sets), set: SetW'(walk_next % Sets), way: '0};
      walk_next++;
      pending_ops.push_back(op);
    end
  endtask

  task automatic queue_random_op();
    int unsigned pick;
    line_addr_t  line;
    pick = $urandom_range(99);
    line = pool[$urandom_range(LinePool-1)];
    if (rekey_mode && pick < 30) begin
      queue_walker_op();
    end else if (pick < 40) begin
      map_line(line);
      if (absent(line)) queue_install(line);
      else queue_lookup(line);
    end else if (pick < 48 && have_last_install) begin
      queue_lookup(last_install);
    end else if (pick < 52) begin
      pending_ops.push_back(make_op(OpMaintLine, line));
    end else if (pick < 55) begin
      pending_ops.push_back(make_op(OpNone, line));
    end else begin
      queue_lookup(line);
    end
  endtask

  // INVALIDATIONS
  function automatic bit take_token();
    if (token_backlog > 0) begin
      token_backlog--;
      return 1'b1;
    end
    for (int stage = 3; stage >= 0; stage--) begin
      if (token_stage[stage]) begin
        token_stage[stage] = 1'b0;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A resident tag in the bank of the oldest posted write, invalidated with its
  // own line. Reading that bank every cycle keeps the write from retiring.
  function automatic cb_tinv_req_t pick_storm_tinv();
    cb_tinv_req_t req;
    logic skew;
    int unsigned bank;
    int unsigned keys[$];
    skew = u_dut.wbuf_head_valid ? u_dut.wbuf_head_loc.skew : 1'b0;
    bank = u_dut.wbuf_head_valid ? int'(u_dut.wbuf_head_loc.set) % Banks : 0;
    foreach (line_loc[line]) begin
      cb_tag_loc_t loc;
      loc = loc_of(line_loc[line]);
      if (loc.skew == skew && int'(loc.set) % Banks == bank) keys.push_back(line_loc[line]);
    end
    req = '0;
    req.valid = 1'b1;
    if (keys.size() == 0) begin
      req.loc.skew = skew;
      req.loc.set  = SetW'(($urandom_range(Sets - 1) & ~(Banks - 1)) + bank);
      return req;
    end
    req.loc  = loc_of(keys[$urandom_range(keys.size()-1)]);
    req.line = slot_at(key_of(req.loc.skew, req.loc.set, req.loc.way)).entry.fwd;
    return req;
  endfunction

  function automatic cb_tinv_req_t pick_tinv();
    cb_tinv_req_t req;
    int unsigned  pick;
    req = '0;
    req.valid = 1'b1;
    pick = $urandom_range(99);
    if (pick < 60 && line_loc.size() > 0) begin
      line_addr_t  line;
      int unsigned skip;
      skip = $urandom_range(line_loc.size() - 1);
      void'(line_loc.first(line));
      repeat (skip) void'(line_loc.next(line));
      req.loc  = loc_of(line_loc[line]);
      req.line = slot_at(line_loc[line]).entry.fwd;
      if (pick < 30) begin
        req.check_addr = 1'b1;
        req.addr = (pick < 20) ? line : ~line;
      end
      if (pick >= 45) begin
        req.line = ~req.line;
        req.force_inv = 1'($urandom);
      end
    end else begin
      req.loc.skew = 1'($urandom);
      req.loc.set = SetW'($urandom_range(Sets - 1));
      req.loc.way = WayW'($urandom_range(Ways - 1));
      req.line = LineIdxW'($urandom);
      req.force_inv = 1'($urandom);
    end
    return req;
  endfunction

  task automatic apply_tinv(input cb_tinv_req_t req);
    int unsigned key;
    slot_t slot;
    tinv_expect_t want;
    logic uncorr;
    logic match;
    key = key_of(req.loc.skew, req.loc.set, req.loc.way);
    slot = slot_at(key);
    uncorr = (slot.flips >= 2);
    match = !uncorr && slot.entry.valid && slot.entry.fwd == req.line &&
        (!req.check_addr || slot.entry.line == req.addr);
    want.due = cycle + 2;
    want.rsp = '0;
    want.rsp.valid = 1'b1;
    want.rsp.entry = slot.entry;
    want.rsp.uncorr = uncorr;
    want.rsp.match = match;
    tinv_expected.push_back(want);
    if (slot.flips == 1) corr_wanted++;
    if (uncorr) n_tinv_uncorr++;
    if (match) n_tinv_match++;
    if (!uncorr && slot.entry.valid && slot.entry.fwd == req.line && req.check_addr &&
        slot.entry.line != req.addr) n_tinv_addr++;
    else if (slot.entry.valid && req.force_inv && !uncorr) n_tinv_force++;
    else n_tinv_miss++;
    if (uncorr || (slot.entry.valid && (match || req.force_inv))) begin
      model_write(key, '0);
    end
  endtask

  // CYCLE
  bit   quiet_hold;  // no new ops, tinvs or back holds
  logic next_hold;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= cycle + 1;
    end else begin
      cycle <= cycle + 1;
      if (cycle > WatchdogCycles) begin
        fail($sformatf(
             "watchdog: %0d ops queued, %0d expected, %0d posted writes, front held %0d, last %0d",
             pending_ops.size(),
             expected.size(),
             u_dut.wbuf_count,
             hold_front,
             last_output
             ));
      end
      if (expected.size() > 0 && cycle - last_output > ProgressCycles) fail("no progress at T3");

      // Stall coverage, read from inside the tag store
      if (u_dut.head.valid && u_dut.u_probe.read_stall && !hold_back) begin
        if (|u_dut.u_probe.bank_busy) n_stall_bank++;
        if (|u_dut.u_probe.declared) n_stall_declared++;
        if (|u_dut.wbuf_probe_hit) n_stall_pending++;
        if (u_dut.draw_short) n_stall_draw++;
        if (|u_dut.u_probe.tinv_pending) n_stall_tinv++;
      end
      if (u_dut.u_inv.tinv_q.valid && u_dut.wbuf_find_hit) n_tinv_forward++;
      if (u_dut.wbuf_count >= u_dut.u_probe.WbufHoldLevel) n_stall_wbuf++;
      if (u_dut.u_inv.tinv_q.valid) begin
        int unsigned same;
        same = 0;
        for (int unsigned slot = 0; slot < u_dut.wbuf_count; slot++) begin
          if (u_dut.u_post.u_wbuf.loc_q[slot] == u_dut.u_inv.tinv_q.loc) same++;
        end
        if (same >= 2) n_tinv_stacked++;
      end

      // System draws
      if (sys_pop) begin
        if (!sys_avail) fail("system draw popped while none available");
        draws.push_back(sys_draw);
      end

      // Relocations post their writes as they leave the K register
      if (kreg_stage.valid && !hold_back) begin
        void'(relocs_ahead.pop_front());
        if (kreg_stage.act == ActReloc) begin
          model_write(key_of(kreg_stage.op.tloc.skew, kreg_stage.op.tloc.set, kreg_stage.op.tloc.way),
                      '0);
          if (kreg_stage.sae) begin
            n_reloc_sae++;
            sae_new++;
          end else begin
            n_reloc_moved++;
            model_write(key_of(kreg_stage.ins_loc.skew, kreg_stage.ins_loc.set,
                               kreg_stage.ins_loc.way),
                        '{valid: 1'b1, epoch: !epoch, line: kreg_stage.op.line,
                          fwd: kreg_stage.op.dline});
          end
        end
      end
      if (!hold_back) begin
        cb_pipe_t next_k1;
        next_k1 = '0;
        if (t3.valid && t3.op.kind == OpReloc) begin
          next_k1 = t3;
          next_k1.act = (t3.hit && t3.ins_valid && $urandom_range(99) < 85) ? ActReloc : ActDrop;
        end
        kreg_stage <= k1_stage;
        k1_stage <= next_k1;
      end

      // Walk answers as the walk-read leaves T2
      if (walk_rsp.valid) begin
        cb_walk_rsp_t want;
        if (walk_expected.size() == 0) fail("walk answer with no walk-read");
        want = walk_expected.pop_front();
        if (walk_rsp.ways != want.ways || walk_rsp.skew != want.skew || walk_rsp.set != want.set)
          fail($sformatf("walk answer ways %b, expected %b", walk_rsp.ways, want.ways));
        n_walk++;
        for (int way = 0; way < Ways; way++) begin
          if (want.ways[way]) begin
            cb_pipe_t op;
            if (walk_rsp.line[way] != want.line[way] || walk_rsp.fwd[way] != want.fwd[way])
              fail("walk answer names another tag");
            op = make_op(OpReloc, want.line[way]);
            op.op.dline = want.fwd[way];
            op.op.tloc = '{skew: want.skew, set: want.set, way: WayW'(way)};
            op.op.no_defer = 1'($urandom);
            walker_ops.push_back(op);
          end
        end
      end

      // Old sets of a split read, as the RAM holds them now
      if (u_dut.early_read) begin
        n_split++;
        for (int skew = 0; skew < NumSkews; skew++) begin
          for (int way = 0; way < Ways; way++) begin
            split_snapshot[skew][way] = slot_at(key_of(1'(skew), u_dut.probe_set[0][skew], way));
          end
        end
      end

      // T3 output
      // Tag events leave from registers. An install's SAE is signalled in the
      // cycle after it leaves T3 and a relocation's in the cycle after it
      // leaves K. One of two in the same cycle follows a cycle later.
      if (t3.valid && !hold_back && t3.sae && t3.op.kind == OpInstall) sae_new++;
      if (sae) begin
        if (sae_owed == 0) fail("sae_o without an SAE");
        sae_owed--;
      end else if (sae_owed != 0) begin
        fail("SAE not signalled on sae_o");
      end
      sae_owed += sae_new;
      sae_new = 0;
      if (err.valid) err_seen.push_back(err.where);
      if (err_due && !(err.valid && err.where == err_due_where))
        fail("lookup error not reported in the cycle after its op");
      err_due = 0;
      if (ecc_corr) corr_seen++;
      if (t3.valid && !hold_back) begin
        expect_t want;
        if (expected.size() == 0) fail("T3 output with nothing expected");
        want = expected.pop_front();
        last_output <= cycle;
        if (t3 !== want.pipe) begin
          show("seen", t3);
          show("want", want.pipe);
          for (int bit_index = 0; bit_index < $bits(cb_pipe_t); bit_index++) begin
            if (t3[bit_index] !== want.pipe[bit_index]) $display("  bit %0d differs", bit_index);
          end
          fail($sformatf("T3 output differs for %s of line %h", t3.op.kind.name(), t3.op.line));
        end
        if (want.uncorr) begin
          err_due = 1;
          err_due_where = want.where;
        end
        if (want.corr) corr_wanted++;
        if (want.uncorr) begin
          err_wanted.push_back(want.where);
          n_uncorr_op++;
        end
        if (want.corr) n_corr_op++;
        if (reads_tags(t3.op.kind) && t3.op.kind != OpInstall) begin
          if (t3.hit) n_hit++;
          else n_miss++;
        end
        if (t3.ins_valid && t3.op.kind == OpInstall) begin
          n_install++;
          if (t3.sae) begin
            n_sae++;
            n_sae_rsv[rsv_ways]++;
          end
          in_flight.delete(t3.op.line);
          void'(installs_ahead.pop_front());
          if (burst_mode && tinv_script.size() == 0) begin
            repeat (4)
            tinv_script.push_back('{valid: 1'b1, loc: t3.ins_loc, line: t3.op.dline,
                                  force_inv: 1'b0, check_addr: 1'b0, addr: '0, keep: 1'b0});
          end
          model_write(key_of(t3.ins_loc.skew, t3.ins_loc.set, t3.ins_loc.way),
                      '{valid: 1'b1, epoch: rekey_mode ? !epoch : epoch, line: t3.op.line,
                        fwd: t3.op.dline});
        end
      end

      // Invalidation taken this cycle
      if (tinv_req.valid) apply_tinv(tinv_req);

      // Op entering T1 this cycle
      if (u_dut.head_go) begin
        cb_pipe_t entering;
        if (issued_ops.size() == 0) fail("op enters T1 that was never issued");
        entering = issued_ops.pop_front();
        if (u_dut.head.op !== entering.op || u_dut.head.idx !== entering.idx ||
            u_dut.head.nidx !== entering.nidx)
          fail("front buffer changed or reordered an op");
        expected.push_back(evaluate(entering, rsv_ways, u_dut.split));
        if (entering.op.kind == OpInstall) installs_ahead.push_back(entering);
        if (entering.op.kind == OpReloc) relocs_ahead.push_back(entering);
      end

      // Invalidation answers
      if (tinv_rsp.valid) begin
        if (tinv_expected.size() == 0) fail("invalidation answer with no request");
        if (tinv_expected[0].due != cycle)
          fail("invalidation answer not two cycles after its request");
        if (tinv_rsp.uncorr != tinv_expected[0].rsp.uncorr ||
            tinv_rsp.match != tinv_expected[0].rsp.match ||
            (!tinv_rsp.uncorr && tinv_rsp.entry != tinv_expected[0].rsp.entry)) begin
          $display("  seen %p", tinv_rsp);
          $display("  want %p", tinv_expected[0].rsp);
          fail("invalidation answer differs");
        end
        void'(tinv_expected.pop_front());
      end else if (tinv_expected.size() > 0 && tinv_expected[0].due <= cycle) begin
        fail("invalidation answer missing");
      end

      // Invalidation sources move with the back hold
      if (!hold_back) begin
        if (token_stage[3] && token_backlog < TinvBacklog) token_backlog++;
        for (int stage = 3; stage > 0; stage--) token_stage[stage] = token_stage[stage-1];
        token_stage[0] = t3.valid && t3.op.kind != OpInstall;
      end

      // NEXT CYCLE
      // An op is issued only with a credit in hand, and reaches C11 eleven
      // cycles later whatever the tag stage does.
      if (credit) credits++;
      for (int stage = CipherStages; stage > 0; stage--) cipher_q[stage] <= cipher_q[stage-1];
      cipher_q[0] <= '0;
      if (traffic_on && !quiet_hold && pending_ops.size() == 0 && $urandom_range(99) < 85) begin
        queue_random_op();
      end
      if (credits > 0 && pending_ops.size() > 0 && !quiet_hold &&
          (storm_mode || $urandom_range(99) < 90)) begin
        cb_pipe_t issued;
        issued = '0;
        issued.valid = 1'b1;
        issued.op = pending_ops[0].op;
        issued.idx = pending_ops[0].idx;
        issued.nidx = pending_ops[0].nidx;
        issued.key_sel = pending_ops[0].key_sel;
        void'(pending_ops.pop_front());
        cipher_q[0] <= issued;
        issued_ops.push_back(issued);
        credits--;
      end
      next_hold = !quiet_hold && ($urandom_range(99) < hold_rate);
      hold_back <= next_hold;
      if (!quiet_hold && traffic_on && tinv_script.size() > 0 && take_token()) begin
        tinv_req <= tinv_script.pop_front();
      end else if (!quiet_hold && storm_mode && take_token()) begin
        tinv_req <= pick_storm_tinv();
      end else if (!quiet_hold && traffic_on && $urandom_range(
              99
          ) < tinv_rate && take_token()) begin
        tinv_req <= pick_tinv();
      end else begin
        tinv_req <= '0;
      end
      sys_avail <= !sys_dry && ($urandom_range(99) < avail_rate);
      sys_draw  <= $urandom;
    end
  end

  // PHASES
  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Stop new work and wait until nothing is in flight in the tag store.
  task automatic drain();
    traffic_on = 1'b0;
    while (pending_ops.size() > 0) @(posedge clk);
    quiet_hold = 1'b1;
    wait_cycles(8);
    while (issued_ops.size() > 0 || expected.size() > 0 || tinv_expected.size() > 0 ||
           k1_stage.valid || kreg_stage.valid || u_dut.wbuf_count != 0) @(posedge clk);
    wait_cycles(4);
  endtask

  task automatic resume();
    quiet_hold = 1'b0;
    traffic_on = 1'b1;
  endtask

  // The first ops are queued during the walk and must enter T1 in the first
  // cycle after it.
  task automatic reset_dut(input int unsigned hold_cycles, input line_addr_t first_line);
    int unsigned saved_hold_rate;
    rst_n = 1'b0;
    for (int stage = 0; stage <= CipherStages; stage++) cipher_q[stage] = '0;
    issued_ops.delete();
    credits = Cfg.FrontBufDepth;
    k1_stage = '0;
    kreg_stage = '0;
    tinv_req = '0;
    hold_back = 1'b0;
    wait_cycles(hold_cycles);
    model_clear();
    saved_hold_rate = hold_rate;
    hold_rate = 0;
    traffic_on = 1'b0;
    quiet_hold = 1'b0;
    queue_install(first_line);
    queue_lookup(first_line);
    @(negedge clk);
    rst_n = 1'b1;
    // Every way reads invalid after the walk, and the front is held until then.
    // The unit's reset stage takes the first edge, and each row one more.
    for (int unsigned count = 0; count < 1 + Rows; count++) begin
      @(posedge clk);
      if (!u_dut.stop) fail("front buffer not stopped during the init walk");
      if (init_done) fail("init done before the walk ended");
    end
    @(posedge clk);
    if (!init_done) fail("init walk longer than one cycle per row");
    if (u_dut.head.valid && !u_dut.head_go) fail("op not taken in the first cycle after the walk");
    drain();
    hold_rate = saved_hold_rate;
  endtask

  // Flip one or two stored bits of random locations, recorded in the model.
  task automatic inject(input int unsigned count, input int unsigned bits);
    for (int unsigned index = 0; index < count; index++) begin
      int unsigned key;
      int unsigned first_bit;
      int unsigned second_bit;
      cb_tag_loc_t loc;
      if (line_loc.size() > 0 && $urandom_range(3) != 0) begin
        line_addr_t  line;
        int unsigned skip;
        skip = $urandom_range(line_loc.size() - 1);
        void'(line_loc.first(line));
        repeat (skip) void'(line_loc.next(line));
        key = line_loc[line];
      end else begin
        key = $urandom_range(NumSkews * Sets * Ways - 1);
      end
      if (slot_at(key).flips != 0) continue;
      loc = loc_of(key);
      first_bit = $urandom_range(CodeWidth - 1);
      second_bit = (first_bit + 1 + $urandom_range(CodeWidth - 2)) % CodeWidth;
      // Half of the double flips hit check bits only, so the data still names the line.
      if (bits == 2 && $urandom_range(1) == 0) begin
        first_bit  = EntryWidth + $urandom_range(CodeWidth - EntryWidth - 2);
        second_bit = first_bit + 1;
      end
      if (slot_at(key).entry.valid) injected.push_back(slot_at(key).entry.line);
      if (bits == 2) injected_keys.push_back(key);
      @(posedge clk);
      poke_skew = loc.skew;
      poke_bank = int'(loc.set) % Banks;
      poke_way = loc.way;
      poke_row = int'(loc.set) / Banks;
      poke_mask = '0;
      poke_mask[first_bit] = 1'b1;
      if (bits == 2) poke_mask[second_bit] = 1'b1;
      poke = 1'b1;
      @(posedge clk);
      poke = 1'b0;
      if (!model.exists(key)) model[key] = slot_at(key);
      model[key].flips = bits;
    end
  endtask

  // Back-to-back lookups while invalidations keep the bank of the oldest posted
  // write busy, so posted writes pile up behind it.
  task automatic run_storm();
    line_addr_t lines[$];
    int unsigned saved_hold_rate;
    foreach (line_loc[line]) if (int'(line_set[line][0]) % Banks != 0) lines.push_back(line);
    if (lines.size() == 0) fail("no line for the write storm");
    saved_hold_rate = hold_rate;
    hold_rate = 0;
    for (int unsigned round = 0; round < 4; round++) begin
      // Fresh tags in skew 0 bank 0 give the invalidations something to write.
      quiet_hold = 1'b0;
      traffic_on = 1'b0;
      repeat (3 * Ways) begin
        line_addr_t line;
        line = {$urandom, $urandom};
        line_set[line][0] = SetW'($urandom_range(3) * Banks);
        line_set[line][1] = SetW'($urandom_range(Sets - 1));
        line_nset[line][0] = random_next_set(0);
        line_nset[line][1] = random_next_set(1);
        queue_install(line);
      end
      drain();
      quiet_hold = 1'b0;
      storm_mode = 1'b1;
      repeat (80) pending_ops.push_back(make_op(OpRead, lines[$urandom_range(lines.size()-1)]));
      while (pending_ops.size() > 0) @(posedge clk);
      storm_mode = 1'b0;
      drain();
      run_random(RandomOps / 64);
    end
    hold_rate = saved_hold_rate;
  endtask

  // Send an invalidation to every location given a double flip.
  task automatic invalidate_injected();
    while (injected_keys.size() > 0) begin
      int unsigned key;
      key = injected_keys.pop_front();
      tinv_script.push_back('{valid: 1'b1, loc: loc_of(key), line: slot_at(key).entry.fwd,
                            force_inv: 1'b0, check_addr: 1'b0, addr: '0, keep: 1'b0});
    end
  endtask

  // Look up every line whose tag was just corrupted.
  task automatic lookup_injected();
    quiet_hold = 1'b0;
    while (injected.size() > 0) queue_lookup(injected.pop_front());
    drain();
  endtask

  task automatic run_random(input int unsigned ops);
    int unsigned start;
    start = n_hit + n_miss + n_install;
    resume();
    while (n_hit + n_miss + n_install - start < ops) @(posedge clk);
    drain();
  endtask

  // One rekey: lookups probe both epochs, installs go to the new one, and the
  // testbench walks every old set. The epoch then flips and the next-key sets
  // become the current ones.
  task automatic run_rekey();
    int unsigned start;
    drain();
    rekey_mode = 1'b1;
    walk_next = 0;
    start = n_walk;
    resume();
    while (walk_next < 2 * Sets || walker_ops.size() > 0 || n_walk - start < 2 * Sets) begin
      @(posedge clk);
    end
    drain();
    rekey_mode = 1'b0;
    epoch = !epoch;
    foreach (line_set[line]) begin
      line_set[line] = line_nset[line];
      for (int skew = 0; skew < NumSkews; skew++) line_nset[line][skew] = random_next_set(skew);
    end
  endtask

  // Back-to-back lookups of resident lines: no stall may be added by the tag store.
  task automatic run_all_hit(input int unsigned ops);
    int unsigned issued;
    int unsigned start_cycle;
    int unsigned held;
    line_addr_t resident[$];
    int unsigned saved_hold_rate;
    int unsigned saved_tinv_rate;
    saved_hold_rate = hold_rate;
    saved_tinv_rate = tinv_rate;
    foreach (line_loc[line]) if (slot_at(line_loc[line]).flips == 0) resident.push_back(line);
    if (resident.size() == 0) fail("no resident line for the all-hit run");
    quiet_hold = 1'b0;
    traffic_on = 1'b0;
    hold_rate  = 0;
    tinv_rate  = 0;
    for (issued = 0; issued < ops; issued++) begin
      pending_ops.push_back(make_op(OpRead, resident[$urandom_range(resident.size()-1)]));
    end
    start_cycle = cycle;
    held = 0;
    while (pending_ops.size() > 0) begin
      @(posedge clk);
      if (hold_front) held++;
    end
    drain();
    hold_rate = saved_hold_rate;
    tinv_rate = saved_tinv_rate;
    if (held != 0) fail($sformatf("all-hit stream held for %0d cycles", held));
    $display("all-hit stream: %0d lookups in %0d cycles", ops, cycle - start_cycle);
  endtask

  // An install followed at once by lookups and an install to the same sets
  task automatic run_same_set();
    line_addr_t first;
    line_addr_t second;
    for (int unsigned round = 0; round < 40; round++) begin
      first  = {$urandom, $urandom};
      second = {$urandom, $urandom};
      map_line(first);
      line_set[second] = line_set[first];
      line_nset[second] = line_nset[first];
      quiet_hold = 1'b0;
      queue_install(first);
      queue_lookup(first);
      queue_install(second);
      queue_lookup(second);
      queue_lookup(first);
      drain();
      if (!line_loc.exists(first) || !line_loc.exists(second)) fail("same-set install lost");
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "cb_tag";
    // Fall from high, so that the reset stages see an edge whatever the
    // random start value of rst_n
    rst_n = 1'b1;
    #0 rst_n = 1'b0;
    for (int stage = 0; stage <= CipherStages; stage++) cipher_q[stage] = '0;
    credits = Cfg.FrontBufDepth;
    hold_back = 1'b0;
    tinv_req = '0;
    rsv_ways = WayW'(Cfg.ReserveWays);
    epoch = 1'b0;
    rekey_mode = 1'b0;
    k1_stage = '0;
    kreg_stage = '0;
    walk_next = 0;
    sys_avail = 1'b0;
    sys_draw = '0;
    poke = 1'b0;
    poke_skew = 1'b0;
    poke_bank = 0;
    poke_way = 0;
    poke_row = 0;
    poke_mask = '0;
    cycle = 0;
    last_output = 0;
    corr_seen = 0;
    corr_wanted = 0;
    tinv_rate = 10;
    hold_rate = 8;
    avail_rate = 80;
    sys_dry = 1'b0;
    burst_mode = 1'b0;
    storm_mode = 1'b0;
    traffic_on = 1'b0;
    quiet_hold = 1'b1;
    for (int unsigned index = 0; index < LinePool; index++) pool[index] = {$urandom, $urandom};

    reset_dut(3, pool[0]);

    run_same_set();
    run_random(RandomOps / 4);
    run_all_hit(400);

    // Error injection on a filled store
    inject(12, 1);
    inject(6, 2);
    lookup_injected();
    run_random(RandomOps / 8);
    inject(10, 2);
    lookup_injected();
    invalidate_injected();
    tinv_rate = 30;
    run_random(RandomOps / 8);
    tinv_rate  = 10;

    // Invalidations stacked on a fresh install, and a write storm that fills the buffer
    burst_mode = 1'b1;
    run_random(RandomOps / 16);
    burst_mode = 1'b0;
    run_storm();
    run_random(RandomOps / 16);

    // Reserve ways cut down to force SAEs
    for (int rsv = int'(Cfg.ReserveWays) - 1; rsv >= 0; rsv--) begin
      rsv_ways  = WayW'(rsv);
      tinv_rate = 3;
      run_random(RandomOps / 8);
    end

    // Entries of the other epoch never match
    epoch = 1'b1;
    run_random(RandomOps / 16);
    epoch = 1'b0;
    run_random(RandomOps / 16);

    // Rekeys under traffic, with and without SAEs
    run_rekey();
    run_random(RandomOps / 16);
    rsv_ways = '0;
    run_rekey();
    rsv_ways = WayW'(Cfg.ReserveWays);
    run_rekey();
    run_random(RandomOps / 16);

    // A dry system stream holds installs at the front until it refills
    sys_dry = 1'b1;
    resume();
    wait_cycles(300);
    sys_dry = 1'b0;
    run_random(RandomOps / 16);

    // Reset in mid-traffic, then an op in the first cycle after the walk
    resume();
    wait_cycles(200);
    traffic_on = 1'b0;
    quiet_hold = 1'b1;
    n_reset_mid++;
    rsv_ways = WayW'(Cfg.ReserveWays);
    reset_dut(2, pool[1]);
    tinv_rate = 20;
    hold_rate = 20;
    run_random(RandomOps / 8);
    drain();

    // TOTALS
    if (corr_seen != corr_wanted)
      fail($sformatf("%0d corrected events, %0d expected", corr_seen, corr_wanted));
    err_seen.sort();
    err_wanted.sort();
    if (err_seen != err_wanted)
      fail($sformatf("%0d tag error events, %0d expected", err_seen.size(), err_wanted.size()));

    $display("hits %0d misses %0d installs %0d ties %0d SAEs %0d", n_hit, n_miss, n_install, n_tie,
             n_sae);
    $display("invalidations: match %0d forced %0d no-op %0d uncorrectable %0d forwarded %0d",
             n_tinv_match, n_tinv_force, n_tinv_miss, n_tinv_uncorr, n_tinv_forward);
    $display("invalidations refused on the address: %0d", n_tinv_addr);
    $display("ECC ops: corrected %0d uncorrectable %0d", n_corr_op, n_uncorr_op);
    $display("stalls: bank %0d declared %0d pending %0d invalidation %0d draw %0d buffer %0d",
             n_stall_bank, n_stall_declared, n_stall_pending, n_stall_tinv, n_stall_draw,
             n_stall_wbuf);
    $display("invalidations meeting stacked writes: %0d", n_tinv_stacked);
    $display("rekey: walk-reads %0d split reads %0d next-epoch hits %0d", n_walk, n_split,
             n_new_hit);
    $display("relocations: moved %0d deferred %0d stale %0d in place %0d SAE %0d", n_reloc_moved,
             n_reloc_deferred, n_reloc_stale, n_reloc_in_place, n_reloc_sae);
    foreach (n_sae_rsv[rsv]) $display("SAEs at %0d reserve ways: %0d", rsv, n_sae_rsv[rsv]);

    if (n_hit == 0 || n_miss == 0 || n_install == 0 || n_tie == 0)
      fail("lookup or install case not reached");
    if (!n_sae_rsv.exists(0) || n_sae_rsv[0] == 0) fail("no SAE at zero reserve ways");
    if (n_tinv_match == 0 || n_tinv_force == 0 || n_tinv_miss == 0 || n_tinv_uncorr == 0 ||
        n_tinv_addr == 0)
      fail("invalidation case not reached");
    if (n_corr_op == 0 || n_uncorr_op == 0) fail("ECC case not reached");
    if (n_stall_bank == 0) fail("no stall on a busy bank");
    if (n_stall_declared == 0) fail("no stall on a declared set");
    if (n_stall_pending == 0) fail("no stall on a pending write");
    if (n_stall_draw == 0) fail("no stall for system draws");
    if (n_stall_wbuf == 0) fail("write buffer never reached its hold level");
    if (n_tinv_stacked == 0) fail("no invalidation met two pending writes to its location");
    if (n_reset_mid == 0) fail("no reset under traffic");
    if (n_walk == 0 || n_split == 0 || n_new_hit == 0 || n_reloc_moved == 0 ||
        n_reloc_deferred == 0 || n_reloc_sae == 0)
      fail("rekey case not reached");
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
