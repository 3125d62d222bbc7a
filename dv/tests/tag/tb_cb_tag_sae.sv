// SAE count of random installs into a full slice, cb_cipher feeding cb_tag.
module tb_cb_tag_sae;
  import cb_pkg::*;

  import "DPI-C" function void cb_aes128_encrypt(
    input  bit [127:0] key,
    input  bit [127:0] plain,
    output bit [127:0] cipher
  );

`ifdef CB_REDUCED
  localparam cb_cfg_t Cfg = CbCfgReduced;
  localparam int unsigned DefaultInstalls = 20_000;
`else
  localparam cb_cfg_t Cfg = CbCfgFull;
  localparam int unsigned DefaultInstalls = 500_000;
`endif

  localparam int unsigned Lines = cfg_lines(Cfg);
  localparam int unsigned Ways = cfg_ways(Cfg);
  localparam int unsigned StallCycles = 5000;  // watchdog: cycles without a placed install
  localparam longint unsigned DefaultSeed = 64'd1;

  // DUT
  logic clk;
  logic rst_n;
  logic issue_valid;
  logic issue_fire;  // an op enters C1 with a credit
  logic credit;
  int credits;
  logic key_loaded;
  logic rand_switch;
  cb_op_t issue_op;
  cb_pipe_t c11;
  cb_pipe_t t3;
  logic key_load;
  key_t index_key;
  logic rand_key_load;
  key_t rand_key;
  cb_rand_pop_t rand_pop;
  logic [NumStreams-1:0] rand_avail;
  rand_t [NumStreams-1:0] rand_head;
  logic sys_pop;
  cb_tinv_req_t tinv_req;
  cb_tinv_rsp_t tinv_rsp;
  logic init_done;
  logic sae;
  cb_err_evt_t err;
  logic ecc_corr;
  logic [WayW-1:0] rsv_ways;

  initial clk = 1'b0;
  always #5 clk = !clk;

  assign rand_pop = '{part_pop: 1'b0, part_pid: '0, sys_pop: sys_pop};

  cb_cipher #(
      .Cfg(Cfg)
  ) u_cipher (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .issue_valid_i  (issue_fire),
      .issue_op_i     (issue_op),
      .refill_slot_i  (1'b0),
      .c11_o          (c11),
      .key_load_i     (key_load),
      .key_i          (index_key),
      .next_load_i    (1'b0),
      .next_key_i     ('0),
      .rekey_mode_i   (1'b0),
      .rand_key_load_i(rand_key_load),
      .rand_key_i     (rand_key),
      .stream_en_i    ('0),
      .rand_pop_i     (rand_pop),
      .rand_avail_o   (rand_avail),
      .rand_head_o    (rand_head),
      .sys_draws_o    (),
      .key_loaded_o   (key_loaded),
      .rand_switch_o  (rand_switch),
      .empty_o        (),
      .key_busy_o     ()
  );

  cb_tag #(
      .Cfg(Cfg)
  ) u_tag (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .issue_valid_i(issue_fire),
      .c11_i       (c11),
      .credit_o    (credit),
      .hold_back_i (1'b0),
      .k_i         ('0),
      .t3_o        (t3),
      .rsv_ways_i  (rsv_ways),
      .epoch_i     (1'b0),
      .rekey_mode_i(1'b0),
      .sys_avail_i (rand_avail[SysStream]),
      .sys_draw_i  (rand_head[SysStream]),
      .sys_pop_o   (sys_pop),
      .rand_switch_i(rand_switch),
      .tinv_req_i  (tinv_req),
      .tinv_rsp_o  (tinv_rsp),
      .init_done_o (init_done),
      .sae_o       (sae),
      .err_o       (err),
      .ecc_corr_o  (ecc_corr),
      .walk_rsp_o  (),
      .empty_o     ()
  );

  assign issue_fire = issue_valid && credits != 0;

  // RANDOM SOURCE
  // A splitmix64 sequence, so both simulators draw the same keys and addresses.
  longint unsigned seed_state;

  function automatic longint unsigned next_random();
    longint unsigned z;
    seed_state += 64'h9e37_79b9_7f4a_7c15;
    z = seed_state;
    z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
    return z ^ (z >> 31);
  endfunction

  // MODEL
  // Every data line index is either free or names one resident line. Placed lines
  // sit in a pool with a position map, so a uniform victim is drawn in one step.
  line_addr_t line_of[Lines];
  cb_tag_loc_t loc_of[Lines];
  int unsigned pool[Lines];
  int pool_position[Lines];
  int unsigned pool_size;
  int unsigned free_lines[$];
  bit resident[line_addr_t];
  line_addr_t issued_lines[$];
  cb_tinv_req_t tinv_wanted[$];
  cb_tinv_req_t tinv_next;

  string test_name;
  int unsigned total_installs;
  int unsigned measured_installs;
  int unsigned issued;
  int unsigned placed;
  int unsigned evicted;
  int unsigned fill_saes;
  int unsigned measured_saes;
  longint unsigned cycle;
  longint unsigned last_progress;
  longint unsigned fill_done_cycle;
  longint unsigned index_checks;
  bit running;
  bit want_sae;  // lowered reserve ways must produce SAEs, which shows they are counted

  function automatic void fail(input string reason);
    $display("FAIL %s: %s (cycle %0d)", test_name, reason, cycle);
    $fatal(1);
  endfunction

  function automatic void pool_add(input int unsigned dline);
    pool[pool_size] = dline;
    pool_position[dline] = int'(pool_size);
    pool_size++;
  endfunction

  function automatic void pool_remove(input int unsigned dline);
    int unsigned position;
    if (pool_position[dline] < 0) fail($sformatf("line %0d is not in the placed pool", dline));
    position = int'(pool_position[dline]);
    pool_size--;
    pool[position] = pool[pool_size];
    pool_position[pool[position]] = int'(position);
    pool_position[dline] = -1;
  endfunction

  function automatic line_addr_t fresh_line();
    line_addr_t line;
    do line = LineAddrW'(next_random()); while (resident.exists(line));
    return line;
  endfunction

  // ISSUE
  // An install takes a free data line, or evicts a uniformly drawn placed line
  // when none is free. The few installs still in the pipeline are not yet
  // candidates. The invalidation is sent in the next cycle because cb_tag
  // decides its front hold from the request of the same cycle.
  function automatic cb_op_t next_install();
    cb_op_t op;
    int unsigned dline;
    op = '0;
    op.kind = OpInstall;
    op.line = fresh_line();
    op.tie = 1'(next_random());
    tinv_next = '0;
    if (free_lines.size() != 0) begin
      dline = free_lines.pop_front();
    end else begin
      if (pool_size == 0) fail("no free line and no placed line to evict");
      dline = pool[int'(next_random()%longint'(pool_size))];
      pool_remove(dline);
      tinv_next = '{
          valid: 1'b1,
          loc: loc_of[dline],
          line: LineIdxW'(dline),
          force_inv: 1'b0,
          check_addr: 1'b1,
          addr: line_of[dline],
          keep: 1'b0
      };
      resident.delete(line_of[dline]);
      evicted++;
    end
    op.dline = LineIdxW'(dline);
    line_of[dline] = op.line;
    resident[op.line] = 1'b1;
    return op;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      tinv_req <= '0;
      credits <= credits + int'(credit) - int'(issue_fire);
      if (issue_fire) begin
        issued_lines.push_back(issue_op.line);
        tinv_req <= tinv_next;
        if (tinv_next.valid) tinv_wanted.push_back(tinv_next);
        issued++;
        if (issued < total_installs) begin
          issue_op <= next_install();
        end else begin
          issue_valid <= 1'b0;
        end
      end
    end
  end

  // INDEX CHECK
  // Every index leaving the cipher is compared with OpenSSL under the same key.
  always @(posedge clk) begin
    if (rst_n && c11.valid) begin
      bit [127:0] cipher;
      line_addr_t line;
      if (issued_lines.size() == 0) fail("op at C11 that was never issued");
      line = issued_lines.pop_front();
      if (c11.op.line !== line) fail($sformatf("C11 line %h, expected %h", c11.op.line, line));
      cb_aes128_encrypt(index_key, {86'b0, line}, cipher);
      for (int skew = 0; skew < NumSkews; skew++) begin
        if (c11.idx[skew] !== (cipher[SetW*skew+:SetW] & SetW'(Cfg.TagSets - 1))) begin
          fail($sformatf(
               "line %h skew %0d index %h, OpenSSL gives %h",
               line,
               skew,
               c11.idx[skew],
               cipher[SetW*skew+:SetW]
               ));
        end
      end
      index_checks++;
    end
  end

  // PLACEMENT
  always @(posedge clk) begin
    if (rst_n && t3.valid) begin
      int unsigned dline;
      if (t3.op.kind != OpInstall || !t3.ins_valid) fail("T3 op is not a placed install");
      dline = int'(t3.op.dline);
      if (line_of[dline] != t3.op.line)
        fail($sformatf("install of line %0d lost its address", dline));
      if (t3.sae) begin
        int unsigned victim;
        victim = int'(t3.sae_dline);
        if (t3.sae_loc != t3.ins_loc) fail("SAE victim is not where the install goes");
        if (pool_position[victim] < 0 || loc_of[victim] != t3.sae_loc ||
            line_of[victim] != t3.sae_line) begin
          fail($sformatf("SAE victim %h at %p is not a placed line", t3.sae_line, t3.sae_loc));
        end
        pool_remove(victim);
        resident.delete(t3.sae_line);
        free_lines.push_back(victim);
        if (placed < Lines) fill_saes++;
        else measured_saes++;
        if (fill_saes + measured_saes <= 4) begin
          $display("SAE at install %0d: line %h evicts line %h at %p", placed, t3.op.line,
                   t3.sae_line, t3.sae_loc);
        end
      end
      loc_of[dline] = t3.ins_loc;
      pool_add(dline);
      placed++;
      last_progress <= cycle;
      if (placed == Lines) fill_done_cycle <= cycle;
    end
  end

  // INVALIDATION ANSWERS
  always @(posedge clk) begin
    if (rst_n && tinv_rsp.valid) begin
      cb_tinv_req_t wanted;
      if (tinv_wanted.size() == 0) fail("invalidation answer with no request");
      wanted = tinv_wanted.pop_front();
      if (tinv_rsp.uncorr || !tinv_rsp.match || tinv_rsp.entry.line != wanted.addr) begin
        fail($sformatf(
             "eviction of line %h at %p: match %0d uncorr %0d entry line %h",
             wanted.addr,
             wanted.loc,
             tinv_rsp.match,
             tinv_rsp.uncorr,
             tinv_rsp.entry.line
             ));
      end
    end
  end

  // CHECKS
  always @(posedge clk) begin
    if (rst_n) begin
      if (err.valid) fail("tag error event without injected errors");
      if (ecc_corr) fail("corrected tag error without injected errors");
      if (running && cycle - last_progress > longint'(StallCycles)) begin
        fail($sformatf("no install placed for %0d cycles", StallCycles));
      end
    end
  end

  // SEQUENCE
  initial begin
    longint unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "cb_tag_sae";
    if (!$value$plusargs("installs=%d", measured_installs)) measured_installs = DefaultInstalls;
    if (!$value$plusargs("sae_seed=%d", seed)) seed = DefaultSeed;
    if (!$value$plusargs("rsv_ways=%d", rsv_ways)) rsv_ways = WayW'(Cfg.ReserveWays);
    want_sae = $test$plusargs("want_sae");
    seed_state = seed;
    total_installs = Lines + measured_installs;
    foreach (pool_position[dline]) pool_position[dline] = -1;
    for (int unsigned dline = 0; dline < Lines; dline++) free_lines.push_back(dline);
    index_key = {next_random(), next_random()};
    rand_key = {next_random(), next_random()};
    issue_valid = 1'b0;
    issue_op = '0;
    key_load = 1'b0;
    rand_key_load = 1'b0;
    tinv_req = '0;
    credits = Cfg.FrontBufDepth;
    cycle = 0;
    // Fall from high, so that the reset stages see an edge whatever the
    // random start value of rst_n
    rst_n = 1'b1;
    #0 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    @(posedge clk);
    key_load <= 1'b1;
    rand_key_load <= 1'b1;
    @(posedge clk);
    key_load <= 1'b0;
    rand_key_load <= 1'b0;
    repeat (12) @(posedge clk);
    wait (init_done && key_loaded);

    $display("cb_tag_sae: %0d sets x %0d skews x %0d ways, %0d in use, %0d lines", Cfg.TagSets,
             NumSkews, Ways, Cfg.BaseWays + 32'(rsv_ways), Lines);
    @(posedge clk);
    last_progress <= cycle;
    running <= 1'b1;
    issue_op <= next_install();
    issue_valid <= 1'b1;
    while (placed != total_installs || tinv_wanted.size() != 0) @(posedge clk);
    running <= 1'b0;
    repeat (4) @(posedge clk);

    if (pool_size + free_lines.size() != Lines || resident.size() != pool_size) begin
      fail("data lines lost or duplicated");
    end
    $display("cb_tag_sae: fill of %0d lines took %0d cycles with %0d SAEs", Lines, fill_done_cycle,
             fill_saes);
    $display("cb_tag_sae: %0d SAEs over %0d installs into a full slice", measured_saes,
             measured_installs);
    $display("cb_tag_sae: %0d capacity evictions, %0d cycles after the fill, %0d indices checked",
             evicted, cycle - fill_done_cycle, index_checks);
    if (want_sae && measured_saes == 0) fail("no SAE with the reserve ways lowered");
    if (!want_sae && measured_saes != 0)
      fail($sformatf("%0d SAEs, the target is zero", measured_saes));
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
