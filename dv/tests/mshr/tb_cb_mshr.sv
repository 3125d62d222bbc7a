// Unit testbench of cb_mshr: commit decisions, merges, quotas, victims and memory errors.
module tb_cb_mshr;
  import cb_pkg::*;

  localparam cb_cfg_t Cfg = CbCfgReduced;
  localparam int unsigned Watchdog = 40_000;
  localparam int unsigned WaitLimit = 400;
  localparam int unsigned MemLatency = 12;
  localparam int unsigned DLatency = 3;

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned errors;
  string test_name;
  logic random_mode;
  bit trace = $test$plusargs("trace");  // print every op, memory transfer and wake

  // DUT SIGNALS
  cb_pipe_t t3;
  logic hold_back;
  logic rsp_hold;
  cb_pipe_t k_q;
  gen_t [NumParts-1:0] part_gen;
  cb_part_cfg_t [NumParts-1:0] part_cfg;
  cb_commit_t commit;
  logic [NumParts-1:0] wake;
  cb_inst_offer_t [NumParts-1:0] inst_offer;
  logic [NumParts-1:0] inst_take;
  cb_wd_rd_t wd_rd;
  line_t wd_rd_data;
  logic wd_rd_uncorr;
  logic [NumStreams-1:0] rand_avail;
  rand_t [NumStreams-1:0] rand_head;
  logic part_pop;
  pid_t part_pop_pid;
  cb_alloc_req_t alloc_req;
  cb_alloc_rsp_t alloc_rsp;
  logic decl_hit;
  logic line_ok;
  logic decl_force;
  logic line_ok_force;
  cb_victim_t victim;
  logic fill_fail;
  mshr_id_t fill_fail_mshr;
  int unsigned fill_fails[mshr_id_t];
  logic rd_pending;
  logic wr_pending;
  logic d_rd_valid;
  cb_slc_rdrsp_t d_rd;
  logic d_wr_valid;
  cb_slc_wrack_t d_wr;
  logic rsp_rd_valid;
  cb_slc_rdrsp_t rsp_rd;
  logic rsp_rd_ready;
  logic rsp_wr_valid;
  cb_slc_wrack_t rsp_wr;
  logic rsp_wr_ready;
  logic [NumPorts-1:0] rsp_rd_dest;
  logic [NumPorts-1:0] rsp_wr_dest;
  cb_mem_rd_t mem_rd;
  logic mem_rd_ready;
  cb_mem_wr_t mem_wr;
  logic mem_wr_ready;
  cb_mem_rret_t mem_rret;
  cb_mem_bret_t mem_bret;
  logic [NumParts-1:0] rd_token_ok;
  logic [NumParts-1:0] wr_token_ok;
  logic [NumParts-1:0] rd_wait;
  logic [NumParts-1:0] wr_wait;
  logic hit_stat;
  pid_t hit_pid;
  logic miss_stat;
  pid_t miss_pid;
  logic wback_stat;
  pid_t wback_pid;
  logic [NumParts-1:0] stall_quota;
  logic [NumParts-1:0] stall_hazard;
  logic [NumParts-1:0] stall_rand;
  logic [1:0] mem_err;
  logic ecc_corr;
  logic ecc_uncorr;
  cb_err_evt_t err;

  cb_mshr #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .t3_i            (t3),
      .hold_back_i     (hold_back),
      .rsp_hold_o      (rsp_hold),
      .k_o             (k_q),
      .part_gen_i      (part_gen),
      .part_cfg_i      (part_cfg),
      .commit_o        (commit),
      .wake_o          (wake),
      .inst_offer_o    (inst_offer),
      .inst_take_i     (inst_take),
      .wd_rd_o         (wd_rd),
      .wd_rd_data_i    (wd_rd_data),
      .wd_rd_uncorr_i  (wd_rd_uncorr),
      .rand_avail_i    (rand_avail),
      .rand_head_i     (rand_head),
      .part_pop_o      (part_pop),
      .part_pop_pid_o  (part_pop_pid),
      .alloc_req_o     (alloc_req),
      .alloc_rsp_i     (alloc_rsp),
      .decl_hit_i      (decl_hit),
      .line_ok_i       (line_ok),
      .victim_i        (victim),
      .fill_fail_o     (fill_fail),
      .fill_fail_mshr_o(fill_fail_mshr),
      .rd_pending_i    (rd_pending),
      .wr_pending_i    (wr_pending),
      .d_rd_valid_i    (d_rd_valid),
      .d_rd_i          (d_rd),
      .d_wr_valid_i    (d_wr_valid),
      .d_wr_i          (d_wr),
      .rsp_rd_valid_o  (rsp_rd_valid),
      .rsp_rd_o        (rsp_rd),
      .rsp_rd_ready_i  (rsp_rd_ready),
      .rsp_rd_dest_o   (rsp_rd_dest),
      .rsp_wr_valid_o  (rsp_wr_valid),
      .rsp_wr_o        (rsp_wr),
      .rsp_wr_ready_i  (rsp_wr_ready),
      .rsp_wr_dest_o   (rsp_wr_dest),
      .mem_rd_o        (mem_rd),
      .mem_rd_ready_i  (mem_rd_ready),
      .mem_wr_o        (mem_wr),
      .mem_wr_ready_i  (mem_wr_ready),
      .mem_rret_i      (mem_rret),
      .mem_bret_i      (mem_bret),
      .rd_token_ok_i   (rd_token_ok),
      .wr_token_ok_i   (wr_token_ok),
      .rd_wait_o       (rd_wait),
      .wr_wait_o       (wr_wait),
      .hit_o           (hit_stat),
      .hit_pid_o       (hit_pid),
      .miss_o          (miss_stat),
      .miss_pid_o      (miss_pid),
      .wback_o         (wback_stat),
      .wback_pid_o     (wback_pid),
      .stall_quota_o   (stall_quota),
      .stall_hazard_o  (stall_hazard),
      .stall_rand_o    (stall_rand),
      .mem_err_o       (mem_err),
      .ecc_corr_o      (ecc_corr),
      .ecc_uncorr_o    (ecc_uncorr),
      .err_o           (err),
      .wb_free_any_o (),
      .wb_free_id_o  (),
      .maint_wb_take_i(1'b0),
      .reloc_wb_take_i(1'b0),
      .maint_wb_idle_o(),
      .mshr_valid_o  ()
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("FAIL tb_cb_mshr: cycle watchdog in %s", test_name);
      $fatal(1);
    end
  end

  function automatic void fail(string what);
    errors++;
    $display("ERROR %0d %s: %s", cycle, test_name, what);
  endfunction

  // REFERENCE MEMORY
  // Lines start with a pattern made from their address. Writes land when
  // their B is sent, with the strobes they carry.
  line_t memory[line_addr_t];

  function automatic line_t pattern(line_addr_t line);
    line_t value;
    for (int i = 0; i < DataW / 32; i++)
    value[i*32+:32] = 32'(line) * 32'h9e37 + 32'(i) * 32'h0101_0101;
    return value;
  endfunction

  function automatic line_t mem_value(line_addr_t line);
    if (memory.exists(line)) return memory[line];
    return pattern(line);
  endfunction

  function automatic line_t merge(line_t old, line_t new_data, strb_t mask);
    line_t value;
    value = old;
    for (int b = 0; b < StrbW; b++) if (mask[b]) value[b*8+:8] = new_data[b*8+:8];
    return value;
  endfunction

  // MEMORY MODEL
  typedef struct {
    logic [MemIdW-1:0] id;
    line_addr_t line;
    int unsigned due;
    logic write;
    line_t data;
    strb_t strb;
    logic err;
  } mem_txn_t;

  mem_txn_t mem_q[$];
  line_addr_t error_lines[$];  // reads and writes of these lines get SLVERR
  line_addr_t held_b_lines[$];  // writes of these lines wait for release
  int unsigned mem_reads;
  int unsigned mem_writes;
  mem_txn_t last_rd;
  mem_txn_t last_wr;
  logic last_wr_regulated;
  logic last_rd_regulated;
  pid_t last_rd_pid;

  // Random traffic gets errors only on the partition without a cluster, whose
  // reads and writes go straight to memory and reserve no data line.
  function automatic logic inject(line_addr_t line, pid_t pid);
    if (random_mode) return pid == 4'd14 && $urandom_range(0, 7) == 0;
    return in_list(error_lines, line);
  endfunction

  function automatic int unsigned latency();
    return random_mode ? $urandom_range(4, 40) : MemLatency;
  endfunction

  function automatic bit in_list(line_addr_t list[$], line_addr_t line);
    foreach (list[i]) if (list[i] == line) return 1'b1;
    return 1'b0;
  endfunction

  // Random mode adds backpressure on every channel and varies memory latency.
  logic [3:0] noise;
  always @(posedge clk) noise <= 4'($urandom());
  assign mem_rd_ready = !random_mode || noise[0] || noise[1];
  logic wr_block;  // holds memory writes while a test damages a buffered line
  assign mem_wr_ready = (!random_mode || noise[1] || noise[2]) && !wr_block;
  logic [NumParts-1:0] token_block;
  assign rd_token_ok = ~token_block;
  assign wr_token_ok = '1;

  always @(posedge clk) begin
    mem_txn_t txn;
    int pick;
    mem_rret <= '0;
    mem_bret <= '0;
    if (rst_n && mem_rd.valid && mem_rd_ready) begin
      foreach (mem_q[i])
      if (mem_q[i].line == mem_rd.line)
        fail($sformatf("read of line %0h with a transaction in flight", mem_rd.line));
      if (trace) $display("%0d AR id %0d line %0h", cycle, mem_rd.id, mem_rd.line);
      txn = '{
          mem_rd.id,
          mem_rd.line,
          cycle + latency(),
          1'b0,
          '0,
          '0,
          inject(mem_rd.line, mem_rd.pid)
      };
      mem_q.push_back(txn);
      last_rd = txn;
      last_rd_regulated = mem_rd.regulated;
      last_rd_pid = mem_rd.pid;
      mem_reads++;
    end
    if (rst_n && mem_wr.valid && mem_wr_ready) begin
      foreach (mem_q[i])
      if (mem_q[i].line == mem_wr.line)
        fail($sformatf("write of line %0h with a transaction in flight", mem_wr.line));
      if (trace)
        $display("%0d AW id %0d line %0h strb %h", cycle, mem_wr.id, mem_wr.line, mem_wr.strb);
      txn = '{
          mem_wr.id,
          mem_wr.line,
          cycle + latency(),
          1'b1,
          mem_wr.data,
          mem_wr.strb,
          inject(mem_wr.line, mem_wr.pid)
      };
      mem_q.push_back(txn);
      last_wr = txn;
      last_wr_regulated = mem_wr.regulated;
      mem_writes++;
    end

    // one response per channel per cycle, youngest first to reorder across IDs
    pick = -1;
    foreach (mem_q[i]) if (!mem_q[i].write && mem_q[i].due <= cycle) pick = i;
    if (pick >= 0) begin
      txn = mem_q[pick];
      mem_q.delete(pick);
      if (trace) $display("%0d R id %0d line %0h", cycle, txn.id, txn.line);
      mem_rret.valid <= 1'b1;
      mem_rret.id <= txn.id;
      mem_rret.resp <= txn.err ? RespSlvErr : RespOkay;
      mem_rret.data <= txn.err ? '0 : mem_value(txn.line);
    end
    pick = -1;
    foreach (mem_q[i]) begin
      if (mem_q[i].write && mem_q[i].due <= cycle && !in_list(held_b_lines, mem_q[i].line))
        pick = i;
    end
    if (pick >= 0) begin
      txn = mem_q[pick];
      mem_q.delete(pick);
      if (trace) $display("%0d B id %0d line %0h", cycle, txn.id, txn.line);
      mem_bret.valid <= 1'b1;
      mem_bret.id <= txn.id;
      mem_bret.resp <= txn.err ? RespSlvErr : RespOkay;
      if (!txn.err) memory[txn.line] = merge(mem_value(txn.line), txn.data, txn.strb);
    end
  end

  // PIPELINE FEED
  cb_pipe_t t3_q[$];
  // The data stages' own holds, at random in the random test
  logic force_hold;  // a test holds the back of the pipeline
  assign hold_back = rsp_hold || force_hold || (random_mode && noise[0] && noise[3]);

  always @(posedge clk or negedge rst_n) begin
    cb_pipe_t next;
    if (!rst_n) begin
      t3 <= '0;
    end else begin
      if (random_mode) random_step();
      if (!hold_back) begin
        next = t3_q.size() != 0 ? t3_q.pop_front() : '0;
        if (random_mode && next.valid) prepare(next);
        t3 <= next;
      end
    end
  end

  // Generations advance on every retry, as the crossbar does.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) part_gen <= '0;
    else if (commit.valid && commit.retry) part_gen[commit.pid] <= part_gen[commit.pid] + 1'b1;
  end

  // Lines given back by failed fills, by MSHR
  always @(posedge clk) begin
    if (rst_n && fill_fail) begin
      if (!fill_fails.exists(fill_fail_mshr)) fill_fails[fill_fail_mshr] = 0;
      fill_fails[fill_fail_mshr]++;
    end
  end

  // K RESULTS AND THE D STAGES
  typedef struct {
    k_act_e act;
    retry_e retry;
    mshr_id_t mshr;
    line_idx_t aline;
    logic avictim;
    line_t wdata;
    line_words_t poison;
  } k_result_t;

  k_result_t k_results[int];  // by request key, installs by 1000 + MSHR
  cb_pipe_t  d_stage  [DLatency];

  function automatic int key_of(cb_op_t op);
    if (op.kind == OpInstall) return 1000 + int'(op.mshr);
    return int'({op.port, op.tag});
  endfunction

  // Victims the testbench's data store will report, by claimed line
  typedef struct {
    line_addr_t line;
    logic dirty;
    line_t data;
  } victim_plan_t;
  victim_plan_t victim_plan                                   [line_idx_t];
  line_t        hit_data                                      [int];
  logic         sae_dirty;
  line_t        sae_data;
  logic         sae_next;  // the next install op takes an SAE
  line_addr_t   sae_line;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < DLatency; i++) d_stage[i] <= '0;
    end else if (!hold_back) begin
      if (k_q.valid) begin
        k_results[key_of(k_q.op)] = '{k_q.act, k_q.retry, k_q.kmshr, k_q.aline, k_q.avictim,
                                      k_q.wdata, k_q.poison};
      end
      d_stage[0] <= k_q;
      for (int i = 1; i < DLatency; i++) d_stage[i] <= d_stage[i-1];
    end
  end

  cb_pipe_t d3;
  assign d3 = d_stage[DLatency-1];
  // Refused requests are answered SLVERR at D3, as the data unit does, and a
  // write hit whose data came back lost too.
  logic d3_tag_err;
  assign d3_tag_err = d3.valid && d3.act == ActTagErr;
  assign rd_pending = (d3.valid && d3.act == ActReadHit) || (d3_tag_err && d3.op.kind == OpRead);
  assign wr_pending = (d3.valid && d3.act == ActWriteHit) || (d3_tag_err && d3.op.kind != OpRead);
  assign d_wr_valid = wr_pending && !hold_back;

  always_comb begin
    d_wr = '0;
    d_wr.port = d3.op.port;
    d_wr.tag = d3.op.tag;
    d_wr.resp = (d3_tag_err || d3.wd_lost) ? RespSlvErr : RespOkay;
  end

  always_comb begin
    d_rd_valid = rd_pending && !hold_back;
    d_rd = '0;
    d_rd.port = d3.op.port;
    d_rd.tag = d3.op.tag;
    d_rd.resp = d3_tag_err ? RespSlvErr : RespOkay;
    d_rd.data = hit_data.exists(key_of(d3.op)) ? hit_data[key_of(d3.op)] : '0;
  end

  always_comb begin
    victim = '0;
    if (d3.valid && d3.act == ActInstall && d3.sae && !hold_back) begin
      victim.valid = 1'b1;
      victim.kind = VictimSae;
      victim.wb = d3.op.wb;
      victim.dirty = sae_dirty;
      victim.line = d3.sae_line;
      victim.data = sae_data;
    end
    if (d3.valid && d3.act == ActAlloc && d3.avictim && !hold_back) begin
      victim.valid = 1'b1;
      victim.kind  = VictimMiss;
      victim.mshr  = d3.kmshr;
      if (random_mode) begin
        victim = random_victim(victim, d3.aline);
      end else if (victim_plan.exists(d3.aline)) begin
        victim.dirty = victim_plan[d3.aline].dirty;
        victim.line  = victim_plan[d3.aline].line;
        victim.data  = victim_plan[d3.aline].data;
      end
    end
  end

  // PLACEMENT
  logic alloc_victim;
  logic alloc_no_cluster;
  line_idx_t alloc_line;
  int unsigned pops[NumParts];

  always_comb begin
    if (random_mode) begin
      alloc_rsp = random_alloc(alloc_req);
    end else begin
      alloc_rsp = '0;
      alloc_rsp.ok = !alloc_no_cluster;
      alloc_rsp.no_cluster = alloc_no_cluster;
      alloc_rsp.victim = alloc_victim;
      alloc_rsp.line = alloc_line;
    end
  end

  always @(posedge clk) begin
    if (rst_n && part_pop) pops[part_pop_pid]++;
  end

  for (genvar s = 0; s < NumStreams; s++) begin : g_rand
    assign rand_head[s] = 32'h1234_5670 + 32'(s);
  end

  // WRITE DATA SLOTS
  line_t wdata_slot[int];
  bit wdata_lost[int];  // slots whose data comes back uncorrectable

  always @(posedge clk) begin
    if (wd_rd.valid && trace)
      $display("%0d wd_rd %0d/%0d hold %0d", cycle, wd_rd.port, wd_rd.slot, hold_back);
    if (wd_rd.valid) begin
      wd_rd_data <= wdata_slot.exists(int'({wd_rd.port, wd_rd.slot})) ?
          wdata_slot[int'({wd_rd.port, wd_rd.slot})] : '0;
      wd_rd_uncorr <= wdata_lost.exists(int'({wd_rd.port, wd_rd.slot}));
    end
  end

  // INSTALLS
  // Offers are taken at once and come back as install ops a few cycles later.
  logic auto_install;
  logic [MaxMshr-1:0] install_sent;  // install op queued, not yet past K

  // One install per cycle is taken, in the same cycle as its offer.
  always_comb begin
    logic taken;
    inst_take = '0;
    taken = 1'b0;
    if (auto_install && !hold_back) begin
      for (int p = 0; p < NumParts; p++) begin
        if (inst_offer[p].valid && !install_sent[inst_offer[p].mshr] && !taken) begin
          inst_take[p] = 1'b1;
          taken = 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    cb_pipe_t op;
    if (!rst_n) begin
      install_sent <= '0;
    end else begin
      if (!hold_back && k_q.valid && k_q.op.kind == OpInstall) install_sent[k_q.op.mshr] <= 1'b0;
      for (int p = 0; p < NumParts; p++) begin
        if (inst_take[p]) begin
          install_sent[inst_offer[p].mshr] <= 1'b1;
          op = '0;
          op.valid = 1'b1;
          op.op.kind = OpInstall;
          op.op.pid = pid_t'(p);
          op.op.line = inst_offer[p].line;
          op.op.mshr = inst_offer[p].mshr;
          op.op.dline = inst_offer[p].dline;
          op.op.tie = inst_offer[p].tie;
          op.op.dirty = inst_offer[p].dirty;
          op.op.wb = inst_offer[p].wb;
          op.op.wb_valid = 1'b1;
          op.ins_valid = 1'b1;
          if (sae_next) begin
            op.sae = 1'b1;
            op.sae_line = sae_line;
            op.sae_dline = inst_offer[p].dline;
            sae_next = 1'b0;
          end
          t3_q.push_back(op);
        end
      end
    end
  end

  // RESPONSES
  typedef struct {
    logic [1:0] resp;
    line_t data;
    int unsigned at;
  } rsp_t;

  rsp_t rd_rsps[int];
  rsp_t wr_rsps[int];
  int unsigned extra_rsps;

  // RETURN QUEUES
  // One queue per port and response type, as in the crossbar. Ready says that
  // every queue of its type has a place in the next cycle, counting this
  // cycle's pop and a push into each queue the slice names, whether one comes
  // or not. A push into a full queue is an error.
  localparam int unsigned RetDepth = Cfg.RetQueueDepth;
  int unsigned rd_count[NumPorts];
  int unsigned wr_count[NumPorts];
  logic ret_stall;  // a test stops the ports from taking responses
  logic [NumPorts-1:0] rd_pop;
  logic [NumPorts-1:0] wr_pop;
  int unsigned rd_pushes;
  int unsigned ret_held_cycles;  // response hold raised with a queue at its last place

  always_comb begin
    logic [NumPorts-1:0] rd_push;
    logic [NumPorts-1:0] wr_push;
    logic rd_room;
    logic wr_room;
    rd_pop = '0;
    wr_pop = '0;
    // one read pop per cycle, from a rotating first port
    if (!ret_stall && (!random_mode || noise[2])) begin
      for (int n = 0; n < int'(NumPorts); n++) begin
        int port;
        port = (n + int'(cycle)) % int'(NumPorts);
        if (rd_pop == '0 && rd_count[port] != 0) rd_pop[port] = 1'b1;
      end
    end
    for (int port = 0; port < int'(NumPorts); port++) begin
      wr_pop[port] = !ret_stall && (!random_mode || noise[port%4]) && wr_count[port] != 0;
    end
    rd_push = rsp_rd_dest;
    wr_push = rsp_wr_dest;
    rd_room = 1'b1;
    wr_room = 1'b1;
    for (int port = 0; port < int'(NumPorts); port++) begin
      if (rd_count[port] + int'(rd_push[port]) - int'(rd_pop[port]) >= RetDepth) rd_room = 1'b0;
      if (wr_count[port] + int'(wr_push[port]) - int'(wr_pop[port]) >= RetDepth) wr_room = 1'b0;
    end
    rsp_rd_ready = rst_n && rd_room;
    rsp_wr_ready = rst_n && wr_room;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int port = 0; port < int'(NumPorts); port++) begin
        rd_count[port] <= 0;
        wr_count[port] <= 0;
      end
    end else begin
      if (rsp_rd_valid && rd_count[rsp_rd.port] >= RetDepth)
        fail($sformatf("read response pushed into the full queue of port %0d", rsp_rd.port));
      if (rsp_wr_valid && wr_count[rsp_wr.port] >= RetDepth)
        fail($sformatf("acknowledge pushed into the full queue of port %0d", rsp_wr.port));
      if (rsp_rd_valid) rd_pushes++;
      for (int port = 0; port < int'(NumPorts); port++) begin
        if (rsp_hold && rd_count[port] + 1 >= RetDepth) ret_held_cycles++;
        rd_count[port] <= rd_count[port] + int'(rsp_rd_valid && rsp_rd.port == port_id_t'(port)) -
            int'(rd_pop[port]);
        wr_count[port] <= wr_count[port] + int'(rsp_wr_valid && rsp_wr.port == port_id_t'(port)) -
            int'(wr_pop[port]);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && !random_mode && rsp_rd_valid) begin
      if (rd_rsps.exists(int'({rsp_rd.port, rsp_rd.tag}))) extra_rsps++;
      rd_rsps[int'({rsp_rd.port, rsp_rd.tag})] = '{rsp_rd.resp, rsp_rd.data, cycle};
    end
    if (rst_n && !random_mode && rsp_wr_valid) begin
      if (wr_rsps.exists(int'({rsp_wr.port, rsp_wr.tag}))) extra_rsps++;
      wr_rsps[int'({rsp_wr.port, rsp_wr.tag})] = '{rsp_wr.resp, '0, cycle};
    end
  end

  // Wake-ups, commits, memory errors and check-bit events seen since the last clear
  logic [NumParts-1:0] woken;
  int unsigned part_commits[NumParts];
  int unsigned mem_errs;
  int unsigned ecc_corrs;
  int unsigned ecc_uncorrs;
  cb_err_evt_t errs[$];
  always @(posedge clk) begin
    if (rst_n) begin
      woken <= woken | wake;
      if (commit.valid) part_commits[commit.pid]++;
      mem_errs += $countones(mem_err);
      if (ecc_corr) ecc_corrs++;
      if (ecc_uncorr) ecc_uncorrs++;
      if (err.valid) errs.push_back(err);
    end
  end

  // STIMULUS HELPERS
  // Test code runs on the falling edge, so every input it changes is stable
  // at the rising edge where the design samples it.
  int unsigned next_tag;
  rob_tag_t port_tag[NumPorts];
  logic [NumPorts*8-1:0] slot_busy;  // write-data slots of writes not yet answered
  int slot_owner[NumPorts*8];

  always @(posedge clk) begin
    if (rsp_wr_valid) begin
      for (int n = 0; n < int'(NumPorts * Cfg.WdataSlots); n++) begin
        if (slot_owner[n] == int'({rsp_wr.port, rsp_wr.tag})) slot_busy[n] = 1'b0;
      end
    end
  end

  function automatic cb_pipe_t request(op_kind_e kind, pid_t pid, line_addr_t line, strb_t mask,
                                       logic hit, output int key);
    cb_pipe_t op;
    op = '0;
    op.valid = 1'b1;
    op.op.kind = kind;
    op.op.pid = pid;
    op.op.line = line;
    op.op.mask = mask;
    op.op.port = port_id_t'(next_tag % NumPorts);
    if (kind == OpWrite || kind == OpStash) begin
      for (int n = 0; n < int'(NumPorts * Cfg.WdataSlots); n++) begin
        if (!slot_busy[n]) begin
          slot_busy[n] = 1'b1;
          slot_owner[n] = int'({port_id_t'(n / Cfg.WdataSlots), port_tag[n/Cfg.WdataSlots]});
          op.op.port = port_id_t'(n / Cfg.WdataSlots);
          op.op.wslot = wslot_t'(n % Cfg.WdataSlots);
          break;
        end
      end
    end
    op.op.tag = port_tag[op.op.port];
    port_tag[op.op.port] = port_tag[op.op.port] + 1'b1;
    op.op.gen = part_gen[pid];
    op.hit = hit;
    op.hit_line = line_idx_t'(line);
    next_tag = (next_tag + 1) % (NumPorts << RobTagW);
    key = int'({op.op.port, op.op.tag});
    return op;
  endfunction

  task automatic send(cb_pipe_t op);
    t3_q.push_back(op);
  endtask

  task automatic send_read(pid_t pid, line_addr_t line, output int key);
    send(request(OpRead, pid, line, '0, 1'b0, key));
  endtask

  task automatic send_write(op_kind_e kind, pid_t pid, line_addr_t line, strb_t mask, line_t data,
                            output int key);
    cb_pipe_t op;
    op = request(kind, pid, line, mask, 1'b0, key);
    wdata_slot[int'({op.op.port, op.op.wslot})] = data;
    send(op);
  endtask

  task automatic wait_k(int key, output k_result_t result);
    int unsigned start;
    start = cycle;
    while (!k_results.exists(key) && cycle - start < WaitLimit) @(negedge clk);
    if (!k_results.exists(key)) begin
      fail($sformatf("op %0d never left K", key));
      result = '{ActNone, RetryNone, '0, '0, 1'b0, '0, '0};
    end else begin
      result = k_results[key];
      k_results.delete(key);
    end
  endtask

  task automatic expect_act(int key, k_act_e act, output k_result_t result);
    wait_k(key, result);
    if (result.act != act) begin
      fail($sformatf(
           "op %0d: act %s (%s), expected %s",
           key,
           result.act.name(),
           result.retry.name(),
           act.name()
           ));
    end
  endtask

  task automatic expect_retry(int key, retry_e cause);
    k_result_t result;
    wait_k(key, result);
    if (result.act != ActRetry)
      fail($sformatf("op %0d: act %s, expected a retry", key, result.act.name()));
    else if (result.retry != cause)
      fail($sformatf("op %0d: retry cause %s, expected %s", key, result.retry.name(), cause.name()
           ));
  endtask

  task automatic expect_read(int key, logic [1:0] resp, line_t data);
    int unsigned start;
    start = cycle;
    while (!rd_rsps.exists(key) && cycle - start < WaitLimit) @(negedge clk);
    if (!rd_rsps.exists(key)) begin
      fail($sformatf("read %0d never answered", key));
    end else begin
      if (rd_rsps[key].resp != resp)
        fail($sformatf("read %0d: resp %0d, expected %0d", key, rd_rsps[key].resp, resp));
      else if (resp == RespOkay && rd_rsps[key].data != data)
        fail($sformatf("read %0d: wrong data", key));
      rd_rsps.delete(key);
    end
  endtask

  task automatic expect_write(int key, logic [1:0] resp, output int unsigned at);
    int unsigned start;
    start = cycle;
    at = 0;
    while (!wr_rsps.exists(key) && cycle - start < WaitLimit) @(negedge clk);
    if (!wr_rsps.exists(key)) begin
      fail($sformatf("write %0d never acknowledged", key));
    end else begin
      if (wr_rsps[key].resp != resp)
        fail($sformatf("write %0d: resp %0d, expected %0d", key, wr_rsps[key].resp, resp));
      at = wr_rsps[key].at;
      wr_rsps.delete(key);
    end
  endtask

  task automatic expect_silent(int key, int unsigned cycles);
    repeat (cycles) @(negedge clk);
    if (rd_rsps.exists(key) || wr_rsps.exists(key))
      fail($sformatf("request %0d answered too early", key));
  endtask

  // Resend a retried request after its partition's wake, as the crossbar does.
  int unsigned resends;
  task automatic resend_until_done(cb_pipe_t op, int key, output k_result_t result);
    int unsigned start;
    wait_k(key, result);
    start = cycle;
    if (result.act == ActRetry) resends++;
    while (result.act == ActRetry && cycle - start < 4 * WaitLimit) begin
      woken[op.op.pid] = 1'b0;
      while (!wake[op.op.pid] && cycle - start < 4 * WaitLimit) @(negedge clk);
      @(negedge clk);
      op.op.gen = part_gen[op.op.pid];
      send(op);
      wait_k(key, result);
    end
  endtask

  task automatic wait_install(mshr_id_t mshr, output k_result_t result);
    wait_k(1000 + int'(mshr), result);
  endtask

  function automatic bit offers_valid();
    for (int p = 0; p < NumParts; p++) if (inst_offer[p].valid) return 1'b1;
    return 1'b0;
  endfunction

  // Every MSHR has retired when the partition can take its maximum again.
  task automatic settle();
    int unsigned start;
    start = cycle;
    while ((mem_q.size() != 0 || t3_q.size() != 0 || offers_valid()) && cycle - start < 2 * WaitLimit) begin
      @(negedge clk);
    end
    repeat (20) @(negedge clk);
    if (mem_q.size() != 0) fail("memory still busy at the end of the test");
    if (rd_rsps.size() != 0 || wr_rsps.size() != 0) fail("unexpected responses");
    rd_rsps.delete();
    wr_rsps.delete();
    k_results.delete();
  endtask

  function automatic void config_parts();
    part_cfg = '0;
    for (int p = 0; p < NumParts; p++) begin
      part_cfg[p].clusters = 64'h1;
      part_cfg[p].weight   = 8'd1;
      part_cfg[p].mshr_min = '0;
      part_cfg[p].mshr_max = MshrCountW'(Cfg.NumMshr);
    end
  endfunction

  `include "tb_cb_mshr_random.svh"
  `include "tb_cb_mshr_tests.svh"
  `include "tb_cb_mshr_wb_tests.svh"
  `include "tb_cb_mshr_ecc_tests.svh"
  `include "tb_cb_mshr_flow_tests.svh"

  initial begin
    // Fall from high, so that the reset stages see an edge whatever the
    // random start value of rst_n
    rst_n = 1'b1;
    #0 rst_n = 1'b0;
    cycle = 0;
    errors = 0;
    test_name = "reset";
    config_parts();
    rand_avail = '1;
    decl_force = 1'b0;
    line_ok_force = 1'b1;
    random_mode = 1'b0;
    alloc_victim = 1'b0;
    alloc_no_cluster = 1'b0;
    alloc_line = '0;
    auto_install = 1'b1;
    woken = '0;
    next_tag = 0;
    slot_busy = '0;
    token_block = '0;
    wr_block = 1'b0;
    sae_next = 1'b0;
    sae_dirty = 1'b0;
    ret_stall = 1'b0;
    force_hold = 1'b0;
    for (int n = 0; n < int'(NumPorts); n++) port_tag[n] = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);
    run_tests();
    if (extra_rsps != 0) fail($sformatf("%0d requests answered twice", extra_rsps));
    if (errors != 0) begin
      $display("FAIL tb_cb_mshr: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS tb_cb_mshr");
    $finish;
  end

endmodule
